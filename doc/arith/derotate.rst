Derotator
=========

``ck_derotate`` removes the carrier offset from every antenna. One 32-bit
phase accumulator serves all antennas and produces the phases of both
samples of a pair. Sine and cosine come from ``ck_sincos`` and every sample
is multiplied by ``ck_cmul``. The increment is loaded by the detector and
changed by corrections from the channel estimator and the pilot tracker, but
only at window starts of the packet's grid, so no FFT window contains a
frequency step and the phase is never written during a packet.

The pipeline runs every cycle with a valid bit beside the data. Only the
phase accumulator and the grid tracking wait for ``smp_valid``, so the last
samples of a packet leave a fixed latency after they entered, whether or not
more input follows.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - Port
     - Dir
     - Meaning
   * - ``smp_valid``, ``smp_pidx``, ``smp_data[a]``
     - in
     - Sample stream from the input stage.
   * - ``acq_valid``, ``acq_incr``
     - in
     - Strobe and signed 32-bit increment from the detector.
   * - ``plan_valid``, ``plan_start_sidx``, ``plan_pkt``
     - in
     - Strobe, first sample of the LS1 window and the packet bit.
   * - ``ctx_slots``
     - in
     - Packet contexts. ``cp_long`` and ``num_data`` of slot ``plan_pkt`` are
       read with ``plan_valid``.
   * - ``corr_valid[1:0]``, ``corr[1:0]``
     - in
     - Corrections (``ck_nco_corr_t``). Port 0 from the channel estimator,
       port 1 from the pilot tracker.
   * - ``corr_win[1:0]``
     - in
     - Number of the window each correction was measured on (11 bits).
   * - ``slip_valid``, ``slip_pkt``, ``slip_late``, ``slip_win``
     - in
     - Slip accepted by the framer, its packet bit, its direction and the
       number of the first window it moves (11 bits).
   * - ``seq_abort``
     - in
     - Abort strobe from the sequencer, one cycle when ``ENABLE`` is cleared.
   * - ``rot_valid``, ``rot_pidx``
     - out
     - Valid and pair index of the derotated pair.
   * - ``rot_data[a]``
     - out
     - Derotated pair (``ck_derot_pair_t``).
   * - ``rot_ver[1:0]``
     - out
     - Correction version (``VER_W`` bits) of sample 0 and sample 1.
   * - ``acq_origin``
     - out
     - Origin pair ``o`` of the last acquisition (15 bits), for fine timing.

Window numbers count the windows of a packet from 0: window 0 is LS1,
window 1 is LS2 and window ``2 + i`` is data symbol ``i``. At the top level
``corr_win[0]`` is 1, since the channel estimator measures on LS2, and
``corr_win[1]`` is ``2 + index`` for the ``trk_tag`` that the pilot tracker
presented with ``trk_valid`` four cycles before the correction.

Phase
-----

Sample ``n`` (``n = 2m + j`` for element ``j`` of pair ``m``) has the 32-bit
phase ``phi(n)`` in turns of 2^32 and the increment ``inc(n)`` in effect for
it. The accumulator advances only on the pairs it takes, one pair for every
cycle with ``smp_valid`` high, and obeys

.. code-block:: text

   phi(n) = phi(n-1) + inc(n)        modulo 2^32

where ``n-1`` is the previous sample that the derotator took.

Acquisition origin
~~~~~~~~~~~~~~~~~~

``acq_valid`` in cycle ``c`` belongs to the pair ``e`` that was presented on
``smp_*`` in cycle ``c - 44``. That is the pair holding the detector's last
accumulated sample ``t + len``, so ``e = (t + len) >> 1``, and 44 is the
detector's latency for ``acq_valid``. The origin of the acquisition is pair

.. code-block:: text

   o = e + 45                        modulo 2^15

Sample ``2o`` is the first sample turned with the new increment. It has
``phi(2o) = acq_incr``, as if the sample before it had phase zero, and
``inc(n) = acq_incr`` from there on until a correction lands. At pair ``o``
the version becomes 0. Without input gaps pair ``o`` is the pair presented in
the cycle after ``acq_valid``. With gaps it comes later, and the pairs taken
between ``acq_valid`` and pair ``o`` continue with the previous phase,
increment and version. The origin depends only on the sample index of the
accumulation end, so the gaps do not move it.

``acq_origin`` presents ``o`` from two cycles after ``acq_valid`` until the
next acquisition, and is 0 after reset. Fine timing fails a decision whose
LS1 window starts before pair ``o``.

Rotation
--------

The sine and cosine block takes the top 16 bits of the phase,
``phi(n) >> 16`` (truncation), and returns ``cos`` and ``sin`` with full
scale 2^14, as the common blocks section of the arithmetic specification
defines. Each sample is multiplied exactly:

.. code-block:: text

   p = x (cos + j sin)                     29 bits signed per component
   y = sat12( (p + 2^13) >> 14 )           round half up, then saturate

``sat12`` clamps to -2048 to +2047. A masked antenna arrives as zeros and
leaves as zeros.

Window grid
-----------

You give the grid of the packet with ``plan_valid``. Window ``k`` starts at
sample

.. code-block:: text

   b_k = plan_start_sidx + k P + late_k - early_k      modulo 2^16

for ``k = 0 .. 2 + num_data``, with ``P`` 640 when ``cp_long`` is set and 576
otherwise, and ``late_k`` and ``early_k`` the numbers of late and early slips
taken for this grid whose ``slip_win`` is ``k`` or less. Boundary ``k`` for
``k <= 1 + num_data`` starts a window and boundary ``2 + num_data`` is the
end of the last window. These are the framer's window starts. The grid keeps
the number ``k`` and the sample ``b_k`` of the next boundary that the
accumulator has not passed. A boundary is passed when the pair that holds it
is taken.

The plan arrives long after LS1 has passed the derotator, so ``plan_valid``
in cycle ``c`` starts a catch-up. In each cycle ``y`` from ``c + 2`` on, the
grid compares its boundary with the sample that follows the last pair
presented before cycle ``y``. While the boundary lies before that sample
(signed 16-bit difference below zero) it is passed and the grid moves one
boundary on. The first cycle in which it does not lie before it ends the
catch-up, and the grid tracks from then on. The catch-up takes at most eight
cycles, since no position inside an acquisition is more than 4,096 samples
from another. When the grid passes boundary ``2 + num_data`` it ends, any
pending correction is discarded, and the derotator runs on with the last
increment until the next origin. A ``plan_valid`` while a grid runs starts
the new grid, and ``acq_valid`` in the same cycle as ``plan_valid`` wins.

Slips
~~~~~

``slip_valid`` with ``slip_pkt``, ``slip_late`` and ``slip_win`` in cycle
``t`` is taken when the grid is running (catch-up or tracking),
``slip_pkt`` equals ``plan_pkt`` of the running grid, ``plan_valid`` is not
presented in cycle ``t``, and ``acq_valid`` is presented neither in cycle
``t`` nor in cycle ``t + 1``. It moves boundary
``slip_win`` and every later boundary one sample later when ``slip_late`` is
1 and one sample earlier when it is 0. Any other slip is ignored. The framer
sends a slip at least five cycles before the pair holding the moved
boundary is presented on ``smp_*`` (see the framer's slip rule), so the grid
has never passed boundary ``slip_win`` when the slip arrives. An assertion
checks this.

Corrections
-----------

A correction on port ``i`` in cycle ``t`` was measured on window
``w = corr_win[i]`` and lands at window ``L = w + 6``. It is accepted when
the grid is running, its ``pkt`` equals ``plan_pkt`` of the running grid,
``L`` is at most ``1 + num_data``, and ``acq_valid`` is presented neither in
cycle ``t`` nor in cycle ``t + 1``. Any other correction is discarded
without a trace. A delta is the frequency error that its source measured, in
units of the phase step, so the derotator subtracts it: the negated deltas
of the corrections accepted for one landing window add to a pending sum (32
bits, wrapping).

When the grid passes boundary ``L`` the increment becomes the old increment
plus the pending sum (the old increment minus the accepted deltas), the
pending sum clears and the version advances by one (modulo 2^VER_W). The
sample ``b_L`` is the first with the new increment and the new version.
When ``b_L`` is odd, sample 0 of its pair keeps the old increment and
version and sample 1 takes the new ones. ``b_L`` includes every slip taken
before the grid passes it, so the step is always at the first sample of the
framer's window ``L`` and no window contains a frequency step.

A correction must arrive at least five cycles before the pair holding
``b_L`` is presented on ``smp_*``. These settling cycles let the new
increment and the sum of old and new increment be formed ahead of the
boundary, each as two 16-bit halves with a registered carry. The distance of
six windows meets this for every pattern of input gaps and every setting the
commit check allows. When window ``w`` is issued, the input has run at most
``P + CP / 2 + 296`` pairs past the first pair of window ``w``, and gaps only
shrink that lead. The correction arrives at most 801 cycles (channel
estimator) or 640 cycles (pilot tracker) after window ``w`` is issued, so
the input has advanced by at most as many pairs, and the pair holding
``b_L`` lies at least 17 pairs beyond what the five settling cycles require.
An assertion checks the margin at every landing.

The pilot tracker sends a new correction only from a symbol that carries the
previous one, which is window ``L`` or later, so at most one landing window
is pending at a time. A correction for another landing window while one is
pending is a contract violation, flagged by an assertion, and its landing
is not specified.

``acq_valid`` loads ``acq_incr`` for the origin, clears the pending sum and
stops the grid. ``plan_valid`` takes effect in the cycle after it and never
changes the increment, phase or version.

``seq_abort`` in cycle ``t`` drops every correction and slip of the aborted
packets. In cycle ``t + 1`` it clears the pending sum and the waiting slip and
stops the grid, so no correction or slip presented in cycle ``t`` or later is
taken and no correction lands at a pair presented in cycle ``t`` or later until
the next ``plan_valid``. The increment, phase, version and a held acquisition
keep their values.

Assertions check at every pair that ``phi`` of each sample equals the
previous phase plus the increment in effect, that the phase restarts only at
an acquisition origin and never while a grid runs, that the increment
changes only at the start of the pending correction's landing window, that
the correction has settled when its window starts, that a slip never moves a
boundary the grid has passed, that the catch-up ends within nine cycles,
that the context slot of the running packet does not change while its grid
runs, and that nothing is accepted or applied after an abort until the next
plan.

Latency
-------

``rot_*`` carries a pair 13 cycles after it was presented on ``smp_*``.
``rot_pidx`` equals the ``smp_pidx`` of the pair.

Reset
-----

Reset clears the valid pipeline, the phase, the increment, the version, the
pending sum, the acquisition origin, the gap count and the grid. The data path registers are not reset.
