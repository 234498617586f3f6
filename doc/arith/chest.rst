Channel estimator
=================

The channel estimator (``ck_chest``) forms a least-squares channel estimate
per antenna and used bin from the two long symbols, measures the residual
frequency offset between them, smooths the estimate across frequency, and
keeps it in the channel SRAM for the equalizer. It works in two passes over
the bin store, one when LS1 is complete and one when LS2 is complete. Each
pass reads the used band as natural pairs, one pair of every antenna per
cycle.

Pass order and bin numbering
----------------------------

In this section ``k`` is the signed bin (-256 to 255) and ``n = k mod 512``
the FFT bin. The used band is ``k`` = -200 to -1 and +1 to +200. Both passes
visit 201 pairs with a counter ``c`` = 0 to 200. Pair ``c`` is the natural
pair ``m = (156 + c) mod 256``, with lane 0 at ``k = 2c - 200`` and lane 1 at
``k = 2c - 199``, so the signed bins run from -200 to +201 without a gap.
Lane 0 of ``c = 100`` (DC) and lane 1 of ``c = 200`` (``k = 201``) are not
used. Their channel words are written as zero and they take part in no sum.

QPSK signs
----------

For a used bin the long sequence's QPSK code ``q = long_qpsk[n]`` gives the
signs ``sI = -1`` if ``q[0]`` is set, else +1, and ``sQ = -1`` if ``q[1]``
is set, else +1. The estimator never multiplies by the QPSK value. Removing
it is the product ``Y (sI - j sQ)``, which takes only swaps and negations:

.. code-block:: text

   P_re = sI Y_re + sQ Y_im
   P_im = sI Y_im - sQ Y_re

``Y`` is the 16-bit bin from the bin store and ``P`` is exact in 18 bits. The
stored estimate is the least-squares estimate against the unscaled point
``sI + j sQ``, which is the channel divided by the square root of two. The
estimator applies no correction for this factor. The equalizer's output scale
absorbs it.

In this section ``rnd(v, s)`` is round half up, ``(v + 2^(s-1)) >>> s``, and
``sat(v, w)`` clips to the signed ``w``-bit range. Both act on the real and
imaginary parts separately.

LS1 pass
--------

For every used bin and antenna the raw estimate is

.. code-block:: text

   R[k] = sat(rnd(P1[k], 1), 16)

It is written to the channel SRAM at once. The only value that saturates is
+32768.

The same pass measures the phase slope of the channel across frequency. Over
every pair of adjacent used bins (``k`` and ``k+1`` both used, so the pairs
that touch DC or the band edges are left out, 199 per half band) and every
antenna:

.. code-block:: text

   T = sum rnd(R[k+1] conj(R[k]), 11)

Each product is exact (33 bits), each rounded term fits 22 bits, and ``T``
is held in 32 bits without overflow (at most 1,592 terms of at most 2^20).
The angle ``alpha`` of ``T`` (see Angle measurement) is the phase step from
one bin to the next, in turns with 2^16 to a turn. A pure delay of ``d``
samples gives ``alpha = -d / 512`` turns.

LS2 pass
--------

The LS2 symbol is the negated long sequence, so its product is negated:

.. code-block:: text

   P2'[k]  = -P2[k]                                (18 bits, exact)
   A[k]    = sat(rnd(2 R[k] + P2'[k], 2), 16)      (average of both)
   U       = sum rnd(P2'[k] conj(R[k]), 12)        (all used bins, antennas)

An antenna that the mask removes carries zero bins, so it adds nothing to
``T`` or ``U``.

``R`` is the raw LS1 estimate read back from the channel SRAM. Each product
in ``U`` is exact (35 bits), each rounded term lies within plus or minus
2^20, and ``U`` (at most 1,600 terms) is held in 32 bits without overflow.
The angle ``theta`` of ``U`` is the rotation of the channel over one symbol
period ``P`` (576 samples at CP 64, 640 at CP 128).

Frequency correction
--------------------

The residual offset becomes a change of the derotator's 32-bit phase
increment, with the sign convention of the coarse estimate (the increment
is the offset that the derotator removes):

.. code-block:: text

   delta = (theta * K + 2^7) >>> 8
   K     = 29127 at CP 64 (round(2^24 / 576)), 26214 at CP 128 (round(2^24 / 640))

``theta * K`` is exact in 32 bits and so is ``delta``. ``corr_valid`` is
asserted for one cycle with ``corr.pkt`` (the packet bit of the LS2 tag) and
``corr.delta``. One correction is sent per packet, also when it is zero.

Angle measurement
-----------------

Both angles (``alpha`` from ``T``, ``theta`` from ``U``) come from the same
normalizer and vectoring CORDIC. The sums have both parts in 32 bits. The
normalizer finds the largest ``s`` from 0 to 31 for which both parts shifted
left by ``s`` still fit in 32 signed bits (so ``s = 31`` when both are 0 or
-1), shifts both left by ``s``, and keeps bits 31 to 14 (an arithmetic shift
right by 14, which truncates). The 18-bit pair goes to ``ck_cordic_vec``
with ``IN_W = 18`` and ``ITER = 16`` as (x, y) = (real, imaginary). Its
16-bit angle output, whose arithmetic is given in the common blocks'
section, is ``alpha`` or ``theta``.

Smoothing
---------

The final estimate is the average ``A`` smoothed across frequency by a real
symmetric FIR of up to 17 taps. Its response is a low-pass window in the
delay domain, so it passes a channel whose energy sits near delay zero and
removes the noise at larger delays.
Because the channel's phase turns quickly across the band when its energy
sits away from the window start, the measured slope ``alpha`` (the channel's
centre) is removed before the FIR and restored after it. The rotation of bin
``k`` is the phase

.. code-block:: text

   psi[k] = (-alpha * k) mod 2^16                  (unsigned turns)

and ``cos psi`` and ``sin psi`` come from ``ck_sincos`` (16-bit signed, full
scale 2^14), the same table the derotator uses. The estimator steps the phase
by ``-alpha`` from bin to bin, starting at ``psi[-200] = 200 alpha mod 2^16``.
Per antenna and used bin:

.. code-block:: text

   X[k] = rnd(A[k] (cos psi[k] + j sin psi[k]), 14)          (17 bits)
   F[k] = c(h,0) X[k] + sum over j = 1..h of c(h,j) (X[k-j] + X[k+j])
   S[k] = sat(rnd(F[k], 10), 17)
   H[k] = sat(rnd(S[k] (cos psi[k] - j sin psi[k]), 14), 16)

``X`` cannot exceed 17 bits because the rotation keeps the magnitude within
2^15.5 plus rounding. Each folded pair ``X[k-j] + X[k+j]`` is exact in 18
bits and each product with a 12-bit tap in 30 bits. ``F`` is exact in 32 bits
for any tap values, because nine products of at most 92,684 times 2,048 stay
below 2^31. The rounding of ``S`` and ``H`` is round half up, as everywhere
in this section, and neither the products of the rotations nor ``F`` ever
wrap.

The half-width ``h`` of bin ``k`` is the largest that keeps the window inside
its own half band, ``h = min(8, k + 200, -1 - k)`` for negative ``k`` and
``h = min(8, k - 1, 200 - k)`` for positive ``k``. The window never crosses
DC. Bins -1, +1, -200 and +200 get ``h = 0``. The taps ``c(h, j)`` are those
of the set for half-width ``h``, so software supplies one window per
half-width, shortened near DC and the band edges.

``H`` is written over the raw estimate of the same pair 22 cycles after that
pair was read, so a word is always read before it is rewritten. With
smoothing disabled (``smooth_en`` clear) the final estimate is ``A`` itself.
The estimator then uses ``alpha = 0`` (phase 0 gives exactly 2^14 and 0) and
the single tap ``c(h,0) = 1024``, which reproduce ``A`` bit for bit. The slope
is measured in either case.

Default windows
~~~~~~~~~~~~~~~

The reset value of every set is a least-squares low-pass design of its
length, which weighs the noise gain (the sum of the squared taps) against
the gain error over delays up to 10 samples either side of the centre. Sets
5 to 8 keep the gain error below -43 dB up to 8 samples, the widest at
-52.6 dB, where a 9-tap boxcar loses 3% (-30 dB). The shorter sets beside
DC and the band edges give up some flatness, down to -38 dB at 8 samples,
for less noise. Taps are in units of 1/1024.

.. list-table::
   :header-rows: 1
   :widths: 10 10 80

   * - ``h``
     - Noise gain
     - ``c(h,0)`` to ``c(h,h)``
   * - 0
     - 1.000
     - 1024
   * - 1
     - 0.333
     - 344, 340
   * - 2
     - 0.202
     - 232, 218, 178
   * - 3
     - 0.169
     - 218, 201, 146, 56
   * - 4
     - 0.178
     - 214, 200, 154, 78, -27
   * - 5
     - 0.177
     - 194, 186, 155, 103, 31, -60
   * - 6
     - 0.163
     - 174, 167, 146, 112, 64, 4, -68
   * - 7
     - 0.148
     - 156, 149, 135, 112, 79, 38, -11, -68
   * - 8
     - 0.132
     - 136, 134, 124, 107, 85, 56, 21, -19, -64

Settings
--------

The estimator reads ``ctx_slots[tag.pkt].chest`` (``ck_chest_par_t``) and
``ctx_slots[tag.pkt].cp_long`` of the packet of the symbol it works on.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Field
     - Bits
     - Meaning
   * - ``smooth_en``
     - 1
     - Smooth the estimate. When clear the final estimate is ``A``.
   * - ``smooth_taps[h][j]``
     - 9 x 9 x 12
     - Tap ``j`` (0 is the centre) of the window for half-width ``h``,
       signed with 10 fraction bits (1024 is 1.0). Taps with ``j > h`` are
       not used and stay zero.

The taps of each half-width should satisfy
``c(h,0) + 2 (c(h,1) + ... + c(h,h)) = 1024``, so that a flat channel passes
unchanged. The estimator does not check this. ``c(0,0)`` is normally 1024.

Pilot estimates
---------------

While the LS2 pass writes the final estimate, every bin ``n`` with
``pilot_mask[n]`` set leaves on ``pilh_valid`` with ``pilh_index`` (the table
entry ``j`` with ``pilot_table[j].bin == n``) and ``pilh_data[a]`` (the final
``H`` of antenna ``a``). Pilots leave in write order, which is ascending
signed bin, one per cycle through a 16-entry queue. A pilot estimate leaves
two cycles after its word is written, or three when both bins of a pair are
pilots, so the last one leaves at most 16 cycles after ``chest_done``. With
the pilots at bins up to +187 the last one leaves before ``corr_valid``.

The pilots of the first data symbol reach the pilot tracker while the LS2
pass is still running (from about cycle 35 on, in bit-reversed order), so
some of them arrive before their pilot estimate.

Channel read port
-----------------

Each antenna has its own channel SRAM (``ck_ram_1r1w``, 256 words of 64
bits). Word ``m`` holds bin ``2m`` in bits 31 to 0 and bin ``2m+1`` in bits
63 to 32, each with I in the low half. Words 101 to 155 hold no used bin and
are never written.

A request on ``ch_rd_en`` with pair ``ch_rd_pair = m`` returns
``ch_rd_data[a][0]`` = bin ``2m`` and ``ch_rd_data[a][1]`` = bin ``2m+1`` of
every antenna two cycles later, the same latency as the bin store. Use the
port only after ``chest_done``. During the LS2 pass the estimator's own reads
win, and an assertion reports a request that meets one of them.

Timing
------

Cycle numbers below count from the cycle in which ``sym_ready`` is seen at
the estimator's input.

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - Event
     - Cycle
   * - Read requests of either pass
     - 1 to 201
   * - LS1: last raw word written
     - 205
   * - LS1: ``alpha`` ready
     - 235
   * - LS2: last final word written
     - 223
   * - LS2: ``chest_done``
     - 224
   * - LS2: ``corr_valid``
     - 238

The equalizer may not read before ``chest_done``. At CP 64 consecutive
symbols are at least 288 cycles apart, so the LS2 pass and smoothing end 64
cycles before the first data symbol's ``sym_ready``, and ``alpha`` is ready
53 cycles before LS2's. Even at the FFT's full rate of one symbol per 256
cycles, LS2 cannot arrive before ``alpha``, and an assertion checks it.

The estimator ignores an LS2 symbol that does not follow an LS1 symbol of the
same packet, and data symbols. An LS1 symbol at any time abandons the current
work and starts a new estimate.

Reset
-----

Reset returns the estimator to idle, clears the pipeline, the sums and the
pilot queue, and drops a pass in progress without a ``chest_done`` or
correction. The channel SRAM keeps what was written. A symbol may be reported
in the first cycle after reset ends.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 25 45

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``ctx_slots``
     - in
     - ``ck_ctx_slots_t``
     - Packet contexts
   * - ``long_qpsk``, ``pilot_mask``, ``pilot_table``
     - in
     - package tables
     - Software tables from the register unit
   * - ``sym_ready``, ``sym_slot``, ``sym_tag``
     - in
     - logic, 1 bit, ``ck_tag_t``
     - Completed symbols from the bin store
   * - ``ce_rd_en``, ``ce_rd_slot``, ``ce_rd_pair``
     - out
     - logic, 1 bit, ``PAIR_IDX_W`` bits
     - Bin store read request
   * - ``ce_rd_data[a]``
     - in
     - ``ck_bin_pair_t``
     - Bin store read data
   * - ``corr_valid``, ``corr``
     - out
     - logic, ``ck_nco_corr_t``
     - Residual frequency correction to derotator port 0
   * - ``chest_done``, ``chest_pkt``
     - out
     - logic, 1 bit
     - The final estimate of that packet is written
   * - ``pilh_valid``, ``pilh_index``, ``pilh_data[a]``
     - out
     - logic, ``PILOT_IDX_W`` bits, ``ck_chan_t``
     - Pilot estimates
   * - ``ch_rd_en``, ``ch_rd_pair``
     - in
     - logic, ``PAIR_IDX_W`` bits
     - Channel read request from the equalizer
   * - ``ch_rd_data[a]``
     - out
     - ``ck_chan_pair_t``
     - Bins ``2m`` and ``2m+1``, two cycles after the request
