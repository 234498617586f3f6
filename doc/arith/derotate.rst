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
   * - ``rot_valid``, ``rot_pidx``
     - out
     - Valid and pair index of the derotated pair.
   * - ``rot_data[a]``
     - out
     - Derotated pair (``ck_derot_pair_t``).
   * - ``rot_ver[1:0]``
     - out
     - Correction version (``VER_W`` bits) of sample 0 and sample 1.

Phase
-----

Sample ``n`` (``n = 2m + j`` for element ``j`` of pair ``m``) has the 32-bit
phase ``phi(n)`` in turns of 2^32 and the increment ``inc(n)`` in effect for
it. The accumulator obeys

.. code-block:: text

   phi(n) = phi(n-1) + inc(n)        modulo 2^32

where ``n-1`` is the previous sample that the derotator took. After
``acq_valid`` the first sample taken has ``phi = acq_incr``, as if the sample
before it had phase zero, and every later sample follows the rule above.
``inc(n)`` is the increment loaded by ``acq_valid``, changed at grid
boundaries as described below.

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

You give the grid of the packet with ``plan_valid``. Boundary ``k`` is the
sample index ``b_k = plan_start_sidx + k P`` (modulo 2^16) for
``k = 0 .. 2 + num_data``, with ``P`` 640 when ``cp_long`` is set and 576
otherwise. Boundary ``k`` for ``k <= 1 + num_data`` starts a window and
boundary ``2 + num_data`` is the end of the last window. The grid keeps the index ``k`` of the next boundary
that the accumulator has not passed. A boundary is passed when the pair that
holds it is taken.

The plan arrives long after LS1 has passed the derotator, so ``plan_valid``
in cycle ``c`` starts a catch-up. In each cycle ``y`` from ``c + 2`` on, the
grid compares its boundary with the sample that follows the last pair
presented before cycle ``y``. While the boundary lies before that sample
(signed 16-bit difference below zero) it is passed and the grid moves one
boundary on. The first cycle in which it does not lie before it ends the
catch-up, and the grid tracks from then on. Boundaries passed during the
catch-up never carry a correction. The catch-up takes at most eight cycles,
since no position inside an acquisition is more than 4,096 samples from
another. When the grid passes boundary ``2 + num_data`` it ends, any pending
sum is discarded, and the derotator runs on with the last increment until the
next ``acq_valid``. A ``plan_valid`` while a grid runs starts the new grid,
and ``acq_valid`` in the same cycle as ``plan_valid`` wins.

Corrections
-----------

A correction is accepted when the grid is running (catch-up or tracking),
its ``pkt`` equals ``plan_pkt`` of the running grid, and ``acq_valid`` is
presented neither in the same cycle nor in the next. The grid state is the
one set by ``plan_valid`` presented one or more cycles earlier. Any other
correction is discarded without a trace. Both ports can be accepted in one
cycle. A delta is the frequency error that its source measured, in units of
the phase step, so the derotator subtracts it: the negated deltas add to a
pending sum (32 bits, wrapping).

The pending sum is applied at a boundary ``b`` that the grid passes while
tracking, in a pair presented on ``smp_*`` in cycle ``p``, when a correction
accepted from a cycle up to ``p - 5`` is pending and no correction was
accepted in cycles ``p - 4`` to ``p - 1``. Otherwise the boundary passes
unchanged and the pending sum waits for the next one. A correction presented
in cycle ``p`` or later joins the pending sum after the boundary. At the
boundary the increment becomes the old increment plus the pending sum (the
old increment minus the accepted deltas), the
pending sum clears and the version advances by one (modulo 2^VER_W). The
sample at ``b`` is the first with the new increment and the new version. When
``b`` is odd, sample 0 of its pair keeps the old increment and version and
sample 1 takes the new ones. The settling cycles let the new increment and
the sum of old and new increment be formed ahead of the boundary, each as two
16-bit halves with a registered carry.

``acq_valid`` loads ``acq_incr`` as the increment, clears the phase, the
version and the pending sum, and stops the grid. It takes effect for the
first pair presented in a cycle after ``acq_valid``. ``plan_valid`` takes
effect in the cycle after it and never changes the increment, phase or
version.

Assertions check at every pair that ``phi`` of each sample equals the
previous phase plus the increment in effect, that the increment changes only
at a grid boundary, that the catch-up ends within nine cycles, and that the
context slot of the running packet does not change while its grid runs.

Latency
-------

``rot_*`` carries a pair 13 cycles after it was presented on ``smp_*``.
``rot_pidx`` equals the ``smp_pidx`` of the pair.

Reset
-----

Reset clears the valid pipeline, the phase, the increment, the version, the
pending sum and the grid. The data path registers are not reset.
