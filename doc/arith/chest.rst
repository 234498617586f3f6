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
FIR of up to 17 taps. Its response is a low-pass window in the delay domain,
so it passes a channel whose energy sits near delay zero and removes the
noise at larger delays. Because a long channel needs a wider passband than a
short one, the estimator holds three window sets of increasing passband and
chooses one per packet from the LS1 estimate (see Set selection).

Because the channel's phase turns quickly across the band when its energy
sits away from the window start, the measured slope ``alpha`` (the channel's
centre) is removed before the FIR and restored after it. The rotation of bin
``k`` is the phase

.. code-block:: text

   psi[k] = (-alpha * k) mod 2^16                  (unsigned turns)

and ``cos psi`` and ``sin psi`` come from ``ck_sincos`` (16-bit signed, full
scale 2^14), the same table the derotator uses. The estimator steps the phase
by ``-alpha`` from bin to bin, starting at ``psi[-200] = 200 alpha mod 2^16``.
Per antenna and used bin, with the taps ``c(h, j)`` of the chosen set:

.. code-block:: text

   X[k] = rnd(A[k] (cos psi[k] + j sin psi[k]), 14)          (17 bits)
   F[k] = c(h,0) X[k]
          + sum over j = 1..h     of c(h,j) (X[k-j] + X[k+j])
          + sum over j = h+1..8   of c(h,j) X[k + d j]
   S[k] = sat(rnd(F[k], 10), 17)
   H[k] = sat(rnd(S[k] (cos psi[k] - j sin psi[k]), 14), 16)

``X`` cannot exceed 17 bits because the rotation keeps the magnitude within
2^15.5 plus rounding. Each folded pair ``X[k-j] + X[k+j]`` is exact in 18
bits and each product with a 12-bit tap in 30 bits. ``F`` is exact in 32 bits
for any tap values, because nine products of at most 92,684 times 2,048 stay
below 2^31. The rounding of ``S`` and ``H`` is round half up, as everywhere
in this section, and neither the products of the rotations nor ``F`` ever
wrap.

Window shape at the edges
~~~~~~~~~~~~~~~~~~~~~~~~~

The window never crosses DC or a band edge. The half-width ``h`` of bin
``k`` is the largest symmetric half-width that stays inside its own half
band, ``h = min(8, k + 200, -1 - k)`` for negative ``k`` and
``h = min(8, k - 1, 200 - k)`` for positive ``k``. For ``h = 8`` the window
is symmetric and the last sum of ``F`` is empty.

A bin with ``h < 8`` sits within 8 bins of DC or of a band edge. Its window
is symmetric out to ``h`` and continues on the open side alone out to 8, so
every such bin still averages 9 + ``h`` bins. The direction ``d`` of that
one-sided part points away from the nearer cut:

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Bins
     - ``d``
     - Nearer cut
   * - -200 to -193, +1 to +8
     - +1
     - Lower band edge, DC
   * - -8 to -1, +193 to +200
     - -1
     - DC, upper band edge

Bins -200 and +1 (``h = 0``), for example, use their own bin and the eight
above it. The tap ``c(h, j)`` thus weighs both bins ``k - j`` and ``k + j``
when ``j <= h`` and bin ``k + d j`` alone when ``j > h``. A window set
therefore holds 9 times 9 taps, and every tap is in use.

Set selection
~~~~~~~~~~~~~

The LS1 pass measures how far the channel spreads in delay by comparing the
correlation of the raw estimate at a distance of two bins with the one at a
distance of one bin. Over every antenna, ``C1`` runs over the adjacent pairs
of ``T`` (``k`` and ``k+1`` used and in one half band, 199 pairs per half
band) and ``C2`` over the pairs two bins apart in one half band (``k`` =
-200 to -3 and +1 to +198, 198 pairs per half band):

.. code-block:: text

   C1 = sum R[k+1] conj(R[k])
   C2 = sum R[k+2] conj(R[k])

Both sums are exact. Each product is at most 2^31 in each part, and ``C1``
and ``C2`` (at most 1,592 terms) are held in 48 bits without overflow. An
antenna that the mask removes carries zero bins and adds nothing.

Noise adds to neither sum on average, because it is independent from bin to
bin. The coherence ``rho = |C2| / |C1|`` therefore depends on the channel
and not on the SNR. It is 198/199 for a channel of one path without noise,
from the pair counts, and falls as the channel spreads.

Once both sums are complete, the estimator compares ``rho`` with two
thresholds ``t1`` and ``t2`` (16-bit fractions of 2^16) by multiplications
alone:

.. code-block:: text

   s    = largest of 0..47 for which both parts of C1 * 2^s
          fit in 48 signed bits                  (47 when both are 0 or -1)
   N1re = (C1_re * 2^s) >>> 31                   (17 bits)
   N1im = (C1_im * 2^s) >>> 31
   N2re = sat((C2_re * 2^s) >>> 31, 18)
   N2im = sat((C2_im * 2^s) >>> 31, 18)
   M1   = N1re^2 + N1im^2                        (34 bits, unsigned)
   M2   = N2re^2 + N2im^2                        (36 bits, unsigned)
   Li   = (ti^2 >> 16) * (M1 >> 16)              (34 bits, i = 1, 2)
   set  = [M2 < L1] + [M2 < L2]

The shifts are exact on integers of sufficient width (``C * 2^s`` needs 95
bits), ``>>`` and ``>>>`` truncate toward minus infinity, and ``[x]`` is 1
when ``x`` holds, else 0. The parts of ``N1`` lie within plus or minus
2^16, so ``N1`` is at most 2^16.5 in magnitude at any angle, and ``N2`` fits 18 bits whenever
``|C2|`` is below 1.41 ``|C1|``. Only a coherence far above 1 saturates
``N2``, which still counts no threshold. A coherence equal to a threshold
(``M2 = Li``) does not count, so a tie keeps the narrower set. For any
nonzero ``C1`` the larger part of ``N1`` is at least 2^15, so ``M2`` and
``Li`` resolve the coherence to about 2^-14. ``C1 = 0``
gives ``Li = 0`` and set 0. The set is the number of thresholds that the
coherence falls below. You normally program ``t1 >= t2``, so that set 1
starts below ``t1`` and set 2 below ``t2``. Both thresholds at zero keep set
0 for every packet.

The choice is made at the end of the LS1 pass, from the thresholds of the
LS1 symbol's packet context, and the LS2 pass of the same packet smooths
with that set's taps from the same context. A packet whose LS1 pass is
abandoned makes no choice. The chosen set is reported with ``chest_done``
and in the ``RES_SMOOTH`` register, also when smoothing is disabled.

``H`` is written over the raw estimate of the same pair 22 cycles after that
pair was read, so a word is always read before it is rewritten. With
smoothing disabled (``smooth_en`` clear) the final estimate is ``A`` itself.
The estimator then uses ``alpha = 0`` (phase 0 gives exactly 2^14 and 0) and
the single tap ``c(h,0) = 1024`` with all other taps zero, which reproduce
``A`` bit for bit. The slope and the set are measured in either case.

Default windows
~~~~~~~~~~~~~~~

The reset value of every window is a least-squares low-pass design of its
shape, which weighs the noise gain (the sum of the squared taps, counting a
folded tap twice) against the gain error over a range of delays about the
centre: plus or minus 8 samples for set 0, 16 for set 1 and 32 for set 2.
The tap of the centre takes the rounding remainder, so every window sums to
exactly 1024, with a folded tap counted twice. Taps are in units of 1/1024.

Set 0 suits a flat or short channel:

.. list-table::
   :header-rows: 1
   :widths: 10 10 80

   * - ``h``
     - Noise gain
     - ``c(h,0)`` to ``c(h,8)``
   * - 0
     - 0.650
     - 680, 385, 159, 2, -91, -122, -94, -13, 118
   * - 1
     - 0.302
     - 309, 319, 109, 39, -9, -35, -38, -17, 28
   * - 2
     - 0.185
     - 204, 198, 177, 88, 45, 8, -19, -30, -22
   * - 3
     - 0.165
     - 201, 186, 137, 55, 108, 54, 4, -37, -62
   * - 4
     - 0.188
     - 212, 198, 151, 73, -35, 93, 35, -21, -69
   * - 5
     - 0.191
     - 200, 190, 157, 102, 26, -70, 62, 5, -53
   * - 6
     - 0.174
     - 181, 171, 149, 113, 63, 0, -76, 31, -28
   * - 7
     - 0.153
     - 158, 152, 137, 113, 79, 37, -14, -71, 0
   * - 8
     - 0.135
     - 140, 136, 126, 108, 84, 54, 19, -21, -64

Set 1 suits a channel of moderate spread:

.. list-table::
   :header-rows: 1
   :widths: 10 10 80

   * - ``h``
     - Noise gain
     - ``c(h,0)`` to ``c(h,8)``
   * - 0
     - 0.801
     - 848, 304, 6, -105, -91, -16, 56, 65, -43
   * - 1
     - 0.308
     - 324, 306, 139, 49, -19, -55, -54, -18, 46
   * - 2
     - 0.314
     - 348, 270, 32, 178, 40, -65, -107, -60, 86
   * - 3
     - 0.311
     - 324, 278, 143, -80, 80, -7, -55, -43, 43
   * - 4
     - 0.256
     - 266, 241, 169, 56, -89, 33, -19, -30, 20
   * - 5
     - 0.215
     - 235, 216, 162, 85, 0, -69, 12, -22, 11
   * - 6
     - 0.201
     - 231, 211, 158, 83, 8, -39, -24, -5, 4
   * - 7
     - 0.208
     - 230, 210, 160, 88, 13, -43, -51, 20, 0
   * - 8
     - 0.202
     - 214, 199, 159, 100, 34, -25, -57, -43, 38

Set 2 suits the longest channels, up to the 48-sample spread of the timing
target:

.. list-table::
   :header-rows: 1
   :widths: 10 10 80

   * - ``h``
     - Noise gain
     - ``c(h,0)`` to ``c(h,8)``
   * - 0
     - 0.785
     - 840, 302, 2, -104, -83, -6, 58, 56, -41
   * - 1
     - 0.317
     - 350, 301, 142, 28, -43, -60, -32, 11, 26
   * - 2
     - 0.332
     - 386, 290, 9, 135, 4, -68, -68, -14, 51
   * - 3
     - 0.321
     - 336, 285, 139, -85, 62, -15, -46, -26, 35
   * - 4
     - 0.270
     - 284, 251, 163, 40, -86, 40, -30, -39, 33
   * - 5
     - 0.244
     - 274, 243, 157, 49, -34, -41, 19, -42, 25
   * - 6
     - 0.250
     - 274, 243, 161, 54, -36, -63, 16, -8, 8
   * - 7
     - 0.245
     - 258, 231, 165, 75, -12, -65, -54, 43, 0
   * - 8
     - 0.224
     - 234, 214, 163, 92, 17, -41, -63, -35, 48

The reset thresholds are ``t1`` = 64946 and ``t2`` = 64555, 0.4% and 1%
below the coherence of one path (65206.7 in the same units). A flat channel
measures the coherence of one path within about 0.1% at 20 dB SNR and
above, the short 16-sample profile lies mostly within 0.7% of it, and the
dense 48-sample profile 2% to 4% below it. Because the sums run over two
half bands, the coherence does not fall steadily with the spread, and some
channels of two paths a few samples apart measure below ``t1``. Such a
channel then takes set 1 although set 0 would pass it, at the cost of set
1's higher noise gain.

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
   * - ``smooth_taps[s][h][j]``
     - 3 x 9 x 9 x 12
     - Tap ``j`` (0 is the centre) of the window for half-width ``h`` of
       set ``s``, signed with 10 fraction bits (1024 is 1.0).
   * - ``smooth_thr[i]``
     - 2 x 16
     - Coherence thresholds ``t1`` and ``t2``, unsigned fractions of 2^16.

The taps of each window should satisfy
``c(h,0) + 2 (c(h,1) + ... + c(h,h)) + c(h,h+1) + ... + c(h,8) = 1024``, so
that a flat channel passes unchanged. The estimator does not check this.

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
   * - LS1: smoothing set chosen
     - 226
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
   * - ``chest_done``, ``chest_pkt``, ``chest_set``
     - out
     - logic, 1 bit, ``SMOOTH_SET_W`` bits
     - The final estimate of that packet is written, smoothed with that set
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
