Pilot tracker
=============

The pilot tracker (``ck_pilot_track``) measures the common phase and the
phase slope of every data symbol from its 16 pilots, filters both over the
packet, and hands the filtered values to the equalizer before its pass over
the symbol. The frequency part of the filter drives corrections of the
derotator's phase increment, and the slope part drives one-sample slips of
the FFT window.

Per symbol the tracker works in four steps:

#. Every pilot is combined over the antennas and compared with its known
   value, and its angle is taken by a vectoring CORDIC.
#. Each angle is compared with the phase that the filters predict for the
   pilot's bin, and a least-squares line through the residuals gives a phase
   and a slope innovation.
#. Two tracking filters (phase and frequency, slope and rate) take the
   innovations. Their result for the symbol goes to the equalizer.
#. The frequency state may issue an NCO correction and the slope state may
   request a window slip.

Only symbols whose tag has kind ``CK_KIND_DATA`` are tracked. Pilots of LS1
and LS2 are not measured, but they start a new estimate set (see Waiting for
the estimates).

Notation
--------

``k`` is the signed bin (-256 to 255) and ``n = k mod 512`` the FFT bin.
``floor(v / 2^s)`` is an arithmetic shift right by ``s``, ``rnd(v, s)`` is
round half up, ``(v + 2^(s-1)) >>> s``, ``sat(v, w)`` clips to the signed
``w``-bit range, and ``wrap(v, w)`` keeps the low ``w`` bits as a signed
value. Phases are in turns. A quantity "in 2^-b" is an integer that counts
units of 2^-b turns (phases), turns per symbol (frequency), turns per bin
(slope), or turns per bin per symbol (rate).

Waiting for the estimates
-------------------------

The channel estimator sends the 16 pilot estimates of a packet during its LS2
pass, while the bin store already sends the first data symbol's pilots. At
CP 64 the pilot at bin +190 of data symbol 0 leaves the bin store 160 cycles
after LS2's ``sym_ready``, and its estimate follows 220 cycles after it. The
tracker therefore holds data pilots back, so that every pilot of every data
symbol is measured with the final estimate of its own packet.

The tracker keeps the last ``pilh_data`` of every table entry. A pilot of a
long symbol (``pil_valid`` with kind ``CK_KIND_LS1`` or ``CK_KIND_LS2``)
starts a new estimate set. The set is complete from the cycle after the one
in which the last of these has arrived since the start of the set:

* a ``pilh_valid`` for each of the 16 table entries, and
* a ``chest_corr_valid`` (of either packet bit).

The correction is waited for because the first data symbol reads it at the
start of the packet's track.

Every data pilot is written into a 16-entry hold queue in the cycle in which
it arrives. In every cycle in which the set is complete, the oldest pilot
written in an earlier cycle is released, and it enters the angle
measurement in the next cycle. With ``a(n)`` the arrival cycle of the
``n``-th data pilot of a set and ``c`` the first cycle in which the set is
complete, the pilot enters in cycle

.. code-block:: text

   r(n) = max(a(n) + 1, r(n-1) + 1, c)       release
   e(n) = r(n) + 1                           entry into the angle measurement

A pilot that finds the set complete and nothing older in the queue enters
two cycles after it arrives. A pilot of a long symbol drops the data pilots
still held, which happens only when a packet's estimate set never completed.
The tracker produces no result for such a symbol. The queue never holds more
than one symbol's pilots, and an assertion reports an overflow. Another
assertion reports a pilot estimate that arrives while pilots are released.

Pilot measurement
-----------------

Pilot ``j`` of the pilot table sits at bin ``k_j`` (``pilot_table[j].bin``,
read as signed) and has the QPSK code ``q = pilot_table[j].qpsk``, with
``sI = -1`` if ``q[0]`` is set, else +1, and ``sQ = -1`` if ``q[1]`` is set,
else +1. This is the code convention of the long sequence. ``Y_a`` is the
pilot's 16-bit bin of antenna ``a`` (``pil_data[a]``) and ``H_a`` its 16-bit
channel estimate (``pilh_data[a]`` of the packet's estimate set).

.. code-block:: text

   Z   = sum over enabled a of floor(Y_a conj(H_a) / 2^4)     (31 bits)
   U_re = sI Z_re + sQ Z_im                                   (32 bits)
   U_im = sI Z_im - sQ Z_re

The products are exact (33 bits) before the truncation. ``U`` is
normalized like the channel estimator's sums: the largest ``s`` from 0 to 31
for which both parts shifted left by ``s`` still fit in 32 signed bits is
found, both parts are shifted left by ``s``, and bits 31 to 14 are kept. The
18-bit pair goes to ``ck_cordic_vec`` (``IN_W`` = 18, ``ITER`` = 16) as
(x, y) = (real, imaginary), and its 16-bit signed angle is ``theta_j``.

Residuals and fit
-----------------

The prediction of a symbol (see Tracking filters) is quantized to a phase
``phq`` (16 bits unsigned, in 2^-16) and a slope ``slq`` (16 bits signed, in
2^-24). The predicted phase of pilot ``j`` is formed as the equalizer forms
its rotation:

.. code-block:: text

   pred_j = floor(((phq * 2^8 + 2^7 + slq * k_j) mod 2^24) / 2^8)
   e_j    = min(8191, max(-8192, wrap(theta_j - pred_j, 16)))

The clip at an eighth of a turn keeps a pilot in a deep fade from pulling the
fit. The fit uses the centred bin ``K_j = 16 k_j - SK`` with ``SK = sum of
k_j`` over the 16 pilots, so ``K_j`` is 16 times the distance from the mean
bin and exact in 14 bits. Per symbol:

.. code-block:: text

   SE  = sum of e_j                                    (18 bits)
   SKE = sum of K_j e_j                                (31 bits)

The slope innovation ``ds`` (in 2^-24) and the phase innovation ``dp`` (in
2^-16, at bin 0) are the least-squares line through the points
``(k_j, e_j)``:

.. code-block:: text

   P7  = floor(SKE / 2^7)                              (24 bits)
   ds  = sat(rnd(P7 * INV, X - 2), 16)
   dp  = sat(rnd(SE * 2^8 - ds * SK, 12), 16)

``INV`` and ``X`` come from the normalizer. Ideally ``ds = 2^12 SKE / SKK``
and ``dp = (SE - ds SK / 2^8) / 16``.

Normalizer
~~~~~~~~~~

The normalizer depends on the pilot positions only. It is computed by a short
sequence of about 80 cycles that starts whenever ``pilot_table`` differs from
the copy the tracker holds, which happens only while the receiver is
disabled and not draining, because software may write the table only then.

.. code-block:: text

   SKK = sum of K_j^2                                  (30 bits)
   X   = floor(log2 SKK)                               (16 to 29)
   INV = floor(2^46 / (SKK * 2^(29 - X)))              (2^16 < INV <= 2^17)

16 distinct pilots inside the used band give ``SKK`` of at least 87,040, so
``X`` is at least 16. Any other table, such as the cleared table after reset,
still gives a normalizer, but one without meaning. The division is a restoring division of 18 steps, one
per two cycles. ``norm_ready`` is low from a table change until ``INV`` is
written. A data pilot that enters the angle measurement while it is low is
an error, which an assertion reports.

Tracking filters
----------------

The filter state is four 32-bit registers:

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - State
     - Unit
     - Meaning
   * - ``ph``
     - 2^-32, unsigned
     - Common phase of the last tracked symbol, wraps at one turn
   * - ``fr``
     - 2^-32, signed
     - Phase advance per symbol
   * - ``sl``
     - 2^-38, signed
     - Phase slope of the last tracked symbol (2^29 is one sample of timing
       drift), held within plus or minus 2^30
   * - ``rt``
     - 2^-38, signed
     - Slope change per symbol, held within plus or minus 2^28

The tracker reads ``ctx_slots[tag.pkt].track`` (``ck_track_par_t``),
``cp_long`` and ``ant_mask`` of the packet of the symbol it works on. The
four gains are right shifts.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Field
     - Bits
     - Meaning
   * - ``phase_gain``
     - 4
     - ``gp``, phase gain ``2^-gp``
   * - ``freq_gain``
     - 4
     - ``gf``, frequency gain ``2^-gf``
   * - ``slope_gain``
     - 4
     - ``gs``, slope gain ``2^-gs``
   * - ``rate_gain``
     - 4
     - ``gr``, rate gain ``2^-gr``
   * - ``nco_en``
     - 1
     - Send NCO corrections to the derotator
   * - ``slip_en``
     - 1
     - Request window slips from the framer

With ``gp`` = 1, ``gf`` = 3, ``gs`` = 1 and ``gr`` = 4, the setting of the
unit tests, a phase step of a tenth of a turn settles to within 0.003 turn in
about ten symbols. Larger shifts filter more noise and settle more slowly.

Start of a packet
~~~~~~~~~~~~~~~~~

A data symbol with index 0 starts the packet's track. Let ``d0`` be the delta
of the last correction the channel estimator sent for this packet (port 0,
seen on ``chest_corr_valid``), saturated to 22 bits, or 0 if none was seen
since the previous packet that used the same packet bit. With ``P`` the symbol
period in samples (576 at CP 64, 640 at CP 128):

.. code-block:: text

   fr = d0 * P
   ph = floor(fr / 2) mod 2^32
   sl = 0,  rt = 0

The first data symbol's pilots wait for the correction (see Waiting for the
estimates), so ``d0`` is this packet's correction whenever the correction
that completed the estimate set carried the packet's own bit.

The channel estimate is the average of LS1 and LS2, so its phase reference
lies half a symbol before LS2, and ``ph`` starts at the phase of LS2. The
correction ``d0`` becomes the correction in flight with version 1 (see
NCO corrections), and no slip is in flight.

Prediction
~~~~~~~~~~

For every data symbol, with the symbol's tag:

.. code-block:: text

   c   = 1 if an NCO correction is in flight and tag.nco_ver equals its version
   l   = 1 if a slip is in flight and tag.slip is set
   php = (ph + fr - c * OFF) mod 2^32
   frp = fr - c * FC
   slp = clamp(sl + rt + l * SS, 2^30)
   phq = rnd(php, 16) mod 2^16
   slq = sat(rnd(slp, 14), 16)

``clamp(v, L)`` limits ``v`` to the range from ``-L`` to ``L``. The sum
before the clamp always fits 32 bits. ``FC``, ``OFF`` and ``SS`` belong to
the correction or slip in flight and are given below. For a symbol with ``c = 1`` the correction is no longer in
flight afterwards, and likewise the slip for ``l = 1``.

Update
~~~~~~

.. code-block:: text

   ph = (php + dp * 2^(16 - gp)) mod 2^32
   fr = wrap(frp + dp * 2^(16 - gf), 32)
   sl = clamp(slp + floor(ds * 2^14 / 2^gs), 2^30)
   rt = clamp(rt + floor(ds * 2^14 / 2^gr), 2^28)

Both loops are second order, so a constant phase offset and a linear phase
drift (a frequency offset), and a constant slope and a linear slope drift (a
sampling offset), are followed without lag. The result for the equalizer is

.. code-block:: text

   trk_phase = rnd(ph, 16) mod 2^16           (2^-16, unsigned)
   trk_slope = sat(rnd(sl, 14), 16)           (2^-24, signed)

``trk_valid`` is asserted for one cycle with ``trk_tag`` (the symbol's tag),
``trk_phase`` and ``trk_slope``.

NCO corrections
~~~~~~~~~~~~~~~

After the update, a correction is sent when ``nco_en`` is set, no correction
is in flight, the symbol's ``tag.nco_ver`` equals the version of the last
correction (1 after the channel estimator's), and the delta below is not
zero. The first correction therefore comes from the first data symbol that
carries the channel estimator's correction.

.. code-block:: text

   delta = sat(rnd(sat(floor(fr / 2^8), 24) * K, 16), 22)
   K     = 29127 at CP 64, 26214 at CP 128

``K`` is the channel estimator's constant ``round(2^24 / P)``, so ``delta``
is ``fr`` per sample in 2^-32 turn. Every NCO correction follows one sign
convention: ``delta`` carries the measured frequency error in phase-step
units, and the derotator subtracts it from its increment. ``corr_valid`` is
asserted for one cycle with ``corr.pkt = tag.pkt`` and ``corr.delta =
delta`` four cycles after ``trk_valid``. The correction goes in flight with
the next version (``tag.nco_ver + 1`` mod 16) and

.. code-block:: text

   FC  = delta * P                  (2^-32 per symbol)
   OFF = floor(delta * 511 / 2)     (2^-32)

The derotator changes the increment at a window start, so the first symbol
that carries the correction has lost ``delta`` turns times 2^-32 per sample
over its 512 samples, which is ``OFF`` on average, and every later symbol
loses ``FC`` more. The prediction removes both, so the frequency state is
not counted twice while the correction travels to the FFT.

Window slips
~~~~~~~~~~~~

After the update, a slip is requested when ``slip_en`` is set, no slip is in
flight, and ``|sl| > 2^28`` (half a sample). ``slip_valid`` is asserted for
one cycle, together with ``trk_valid``, with ``slip.pkt = tag.pkt`` and ``slip.late = 1`` when ``sl`` is
negative (the window is early and moves one sample later), ``slip.late = 0``
when ``sl`` is positive. The slip goes in flight with

.. code-block:: text

   SS = +2^29 when late, -2^29 when not late

and the first symbol whose tag has ``slip`` set takes it into its
prediction. A window that starts ``d`` samples late shows a slope of
``d / 512`` turns per bin, which is ``d * 2^29`` in 2^-38.

Timing
------

Pilots may arrive one per cycle. A pilot's angle is written to an angle
store 30 cycles after the pilot enters the angle measurement, which is two
cycles after it arrives unless it waits for its estimate set (see Waiting
for the estimates). The store has two banks of 16 entries, so the pilots of
one symbol can enter while the previous symbol is still being fitted. The
tracker works on one symbol at a time. Its prediction is ready 6 cycles after
both the symbol's first pilot has entered and the previous symbol's sequence
has ended (11 cycles at the first symbol of a packet). The residuals are then
taken from the store one per cycle, each as soon as its angle is present.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Event
     - From the entry of the symbol's last pilot
     - From its arrival, when it does not wait
   * - Angle of the last pilot stored
     - 30
     - 32
   * - ``trk_valid`` and ``slip_valid``
     - 53
     - 55
   * - ``corr_valid``
     - 57
     - 59
   * - End of the symbol's sequence
     - 60
     - 62

These figures hold when the previous symbol's sequence has ended before the
symbol's last angle is stored, which is always the case when the symbols'
``sym_ready`` strobes are at least 288 cycles apart. Faster symbols are
tracked in order, one sequence after the other, as long as no more than two
symbols are waiting or in work. An assertion checks this.

The equalizer uses a tracker result that arrives at most ``PASS_DELAY - 1``
cycles after the symbol's ``sym_ready``, which is 79 cycles with the
default ``PASS_DELAY`` of 80. The worst case is CP 64 with back-to-back symbols,
288 cycles apart. Counted from LS2's ``sym_ready``, the channel estimator
sends its last pilot estimate by cycle 238 and its correction in cycle 238,
so the set is complete from cycle 239, 49 cycles before the first data
symbol's ``sym_ready`` in cycle 288. The first symbol's pilots that waited,
16 at most, have all entered by cycle 255, and every later pilot of the
packet enters two cycles after it arrives. The bin store sends the last pilot
of a symbol within 17 cycles after its ``sym_ready``, so ``trk_valid`` comes
at most 17 + 55 = 72 cycles after ``sym_ready`` for every data symbol, the
first one included, which leaves 7 cycles of margin. At CP 128
the symbols are 320 cycles apart and the margin is the same.

Reset
-----

Reset clears the filter state, the corrections and slips in flight, the
symbol sequence, the hold queue and the record of the estimate set, and
restarts the normalizer on the table present. The kept pilot estimates are
not counted afterwards, so data pilots wait for a new set of 16 estimates
and a correction. A pilot may arrive in the first cycle after reset ends.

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
     - Packet contexts (``cp_long``, ``ant_mask``, ``track``)
   * - ``pilot_table``
     - in
     - ``ck_pilot_table_t``
     - Pilot bins and QPSK codes
   * - ``pil_valid``, ``pil_index``, ``pil_data[a]``, ``pil_tag``
     - in
     - logic, ``PILOT_IDX_W`` bits, ``ck_bin_t``, ``ck_tag_t``
     - Pilot bins from the bin store
   * - ``pilh_valid``, ``pilh_index``, ``pilh_data[a]``
     - in
     - logic, ``PILOT_IDX_W`` bits, ``ck_chan_t``
     - Pilot channel estimates
   * - ``chest_corr_valid``, ``chest_corr``
     - in
     - logic, ``ck_nco_corr_t``
     - The channel estimator's correction (derotator port 0)
   * - ``trk_valid``, ``trk_tag``
     - out
     - logic, ``ck_tag_t``
     - Filtered result of a data symbol
   * - ``trk_phase``, ``trk_slope``
     - out
     - ``ANGLE_W`` bits unsigned, 16 bits signed
     - Common phase and phase slope
   * - ``corr_valid``, ``corr``
     - out
     - logic, ``corr_t``
     - NCO correction to derotator port 1
   * - ``slip_valid``, ``slip``
     - out
     - logic, ``slip_t``
     - Window slip request to the framer
   * - ``norm_ready``
     - out
     - logic
     - The fit normalizer matches the pilot table

The type parameters ``corr_t`` and ``slip_t`` default to ``ck_nco_corr_t``
and ``ck_slip_req_t``.
