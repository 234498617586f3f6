Packet detector and coarse sync
===============================

``ck_detect`` watches the raw ``smp_*`` stream for the repeated short
sequence. It correlates the stream with itself at lag 64 and compares the
correlation with the energy of the two windows that take part. When the
ratio stays high for long enough it freezes the front end's gain, sums the
correlation over the next ``acc_len`` samples, checks with a short-sequence
correlator that the repetition is really the preamble, and turns the angle of
the sum into the derotator's phase step. It then waits for the ratio to fall,
which marks the end of the short section.

All arithmetic is on integers. "Round" means round half up: add 2^(s-1),
then shift right arithmetically by s. A "floor shift" is the arithmetic shift
alone. ``bitlen(v)`` of a non-negative integer is the number of bits up to
and including its highest one (``bitlen(0) = 0``).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Port
     - Dir
     - Meaning
   * - ``smp_valid``, ``smp_pidx``, ``smp_data[a]``
     - in
     - Sample stream from the input stage.
   * - ``arm``
     - in
     - Level. Low empties the detector and holds it idle.
   * - ``rearm``
     - in
     - Strobe. Returns the detector from done to search.
   * - ``rearm_pidx``
     - in
     - Resume pair of the re-arm, valid with ``rearm``.
   * - ``par``
     - in
     - ``ck_det_par_t``, read live.
   * - ``short_coef``
     - in
     - ``ck_short_coef_t``. Entry ``[k][0]`` is the real code and ``[k][1]``
       the imaginary code of coefficient ``k``.
   * - ``agc_freeze``
     - out
     - Strobe at a trigger.
   * - ``trig_sidx``
     - out
     - Sample index of the trigger sample, valid with ``agc_freeze``.
   * - ``false_trig``
     - out
     - Strobe when a trigger is abandoned.
   * - ``acq_valid``
     - out
     - Strobe when the coarse estimate is ready.
   * - ``acq_angle``
     - out
     - Signed 16-bit lag-64 angle in turns (2^16 is one turn).
   * - ``acq_incr``
     - out
     - Signed 32-bit derotation step per sample (2^32 is one turn).
   * - ``fall_valid``, ``fall_sidx``
     - out
     - Strobe at the plateau fall and the 16-bit sample index of the fall.

Sample numbering
----------------

The detector works on samples ``x_a(n)``, where ``n`` counts sample cycles
times two since reset, so pair ``m`` holds ``x_a(2m)`` and ``x_a(2m+1)``. Its
sample index is ``sidx(n) = n mod 2^16``. Before the first sample after reset
every ``x_a(n)`` is zero: all delay lines and running sums are reset. The sums
below run over every built antenna. A masked antenna arrives as zeros and so
adds nothing.

Delay-and-correlate
-------------------

For every sample the lag product and the energy are exact, then rounded by 4
bits after summing over antennas:

.. code-block:: text

   c(n) = round( sum_a x_a(n) conj(x_a(n-64)), 4 )      each component
   e(n) = round( sum_a |x_a(n)|^2, 4 )
   P(n) = c(n) + c(n-1) + ... + c(n-63)
   Rw(n) = e(n) + e(n-1) + ... + e(n-63)
   R(n) = Rw(n) + Rw(n-64)

The exact sums fit 27 bits (``c``) and 26 bits (``e``) before rounding. The
running sums are kept exactly: ``P`` is 29 bits signed per component, ``Rw``
is 28 bits and ``R`` is 29 bits unsigned.

``R`` counts the energy of both windows that ``P`` correlates, so
``|P(n)| <= R(n)/2`` apart from rounding. A window energy of the newer half
alone would let the ratio below exceed one after the end of a packet, when a
strong older half meets a window of noise.

Plateau decision
----------------

``P`` and ``R`` share one block shift chosen from ``R``, which keeps the
squares at 11-bit size at any input level:

.. code-block:: text

   s(n)    = max(0, bitlen(R(n)) - 11)
   Rn(n)   = R(n) >> s(n)                    11 bits unsigned
   Pn(n)   = P(n) >> s(n)                    floor shift, 12 bits signed
   plat(n) = Pn.re^2 + Pn.im^2  >  (plateau_frac * Rn^2) >> 10

Because the left side is an integer, the comparison equals
``1024 |Pn|^2 > plateau_frac * Rn^2``, that is
``|P|^2 > (plateau_frac/256) (R/2)^2``. The register value 128 asks for half
the power of a perfectly periodic signal.

Short-sequence confirm
----------------------

Each antenna has a 64-tap correlator on raw samples. Coefficient ``k`` is
``q_k = coef_value(short_coef[k][0]) + j coef_value(short_coef[k][1])``, and
coefficient 0 meets the oldest sample of the window:

.. code-block:: text

   F_a,0(n) = sum_{k=0..31}  conj(q_k) x_a(n-63+k)          exact, 20 bits
   F_a,1(n) = sum_{k=32..63} conj(q_k) x_a(n-63+k)

The halves are normalized by a shift taken from the window energy ``Rw(n)``,
which covers the same 64 samples. The shift is made even so that squares and
energy scale alike:

.. code-block:: text

   v(n)  = max(0, bitlen(Rw(n)) - 11),  raised to the next even number
   E(n)  = Rw(n) >> v(n)                                  11 bits unsigned
   G     = floor shift of each F component by v(n)/2 + 2  12 bits signed
   C(n)  = sum_a sum_h (G_a,h.re^2 + G_a,h.im^2)          25 bits unsigned
   Q     = sum_k (q_k.re^2 + q_k.im^2)                    128 to 1152
   conf(n) = C(n)  >  (confirm_frac * Q * E(n)) >> 9

By Cauchy-Schwarz every ``G`` component stays below 1,100 in magnitude, so
each square fits 21 bits. The comparison equals
``2 C / (Q E) > confirm_frac/256``. For a perfect match
of both halves that ratio is near one, and for white noise it is near 1/32.
``Q`` is formed from the table with a registered population count of the
magnitude bits (``Q = 128 + 8 * count``), so the table must be stable while
the detector is armed, which the register unit guarantees by refusing table
writes while enabled or draining.

Through multipath the peak ratio keeps only about the share of the window
energy that the strongest path carries, because each path adds its own
correlation peak at its own delay. Over the dense 48-sample profile (every tap
Rayleigh) the largest ratio that an accumulation saw at 30 dB was as low as
21/256 in 5,000 packets, and it was below 40/256 in more than a quarter of them.
The reset ``confirm_frac`` is therefore 20. A tone gives a constant ratio that
stays below 24/256 at every frequency with the model's short sequence, and
the reset threshold passes tones at about 1.6% of all frequencies. Such a
tone holds the plateau, so it is abandoned at the fall timeout instead of at
the end of the accumulation. White noise does not hold the plateau and never
reaches the confirm.

Fall timeout
~~~~~~~~~~~~

The reset ``fall_timeout`` is 1,152 samples, the 1,024-sample short section
plus 128. It bounds the time that a tone holds the detector and never cuts
off a real packet. Let the first path's short section begin at sample
``s0``, and let every other path arrive at most ``d`` samples later, where a
delay spread under 48 samples gives ``d`` at most 47. A lag product
``x(m) conj(x(m-64))`` carries the repetition only when both of its samples
hold the short section, which is for ``m`` from ``s0 + 64`` to
``s0 + 1023 + d``. ``P(n)`` sums the products from ``n - 63`` to ``n``, so
every plateau sample of a packet lies between ``s0 + 64`` and
``s0 + 1086 + d``. The trigger ``t`` comes ``hold - 1`` samples after the
first sample of its plateau run, and the fall run is complete at most
``hold`` samples after the last plateau sample. The sample that completes
the fall therefore lies at most ``1023 + d`` samples after ``t``, which is
1,070 samples, for every ``plateau_hold`` and ``acc_len``. The bound assumes
that samples without the repetition fail the plateau test. At the reset
``plateau_frac`` of 128, white noise passes it with a probability near
e^-32 per sample.

A tone that passes the confirm still holds the detector for 1,152 samples
after its trigger, and the search resumes at the next sample. A packet whose
short section starts in that time is lost when fewer than
``hold + len`` of its plateau samples remain after the search resumes. At
10 dB the last plateau sample of a packet lies near ``s0 + 1057`` (between
``s0 + 1036`` and ``s0 + 1078`` in the model), so with the reset
``plateau_hold`` of 32 and ``acc_len`` of 512 a packet whose first path
arrives up to about 640 samples after the tone's trigger is lost. A tone
that lasts triggers again after each timeout, and no packet is received
while it lasts.

Control
-------

The control takes the samples one at a time in order, two per cycle, in the
states idle, search, accumulate, fall and done. Let ``hold`` be
``max(1, plateau_hold)`` and ``len`` be ``max(1, acc_len)``.

Before the samples of a cycle are taken, ``arm`` high in idle enters
search, and ``rearm`` in done enters search. This happens in every cycle,
whether or not it carries a pair. ``rearm`` in any other state is ignored.
Entering search clears the run count.

A cycle with ``arm`` low empties every stage of the detector and returns
the control to idle, which also ends any accumulation, angle or re-arm in
flight. The detector takes no sample while idle, and its search starts
again at the first pair presented with ``arm`` high.

Search
   The run count grows by one for a plateau sample and is cleared by any
   other. When it reaches ``hold`` the sample is the trigger sample ``t``.
   ``agc_freeze`` is strobed with ``trig_sidx = sidx(t)``, the accumulator and
   the confirm flag are cleared, and the accumulation shift
   ``a = max(0, s(t) - 4)`` is kept. This is the shift that brings ``R(t)``
   to 15 bits.

Accumulate
   Samples ``t+1`` to ``t+len``. Every sample must be a plateau sample. The
   first one that is not is a false trigger. Each sample adds
   ``sat18(P(n) >> a)`` (floor shift, then saturation to 18 bits signed) to
   the 29-bit accumulator ``A`` per component, and sets the confirm flag when
   ``conf(n)`` holds. At sample ``t+len`` the accumulation ends. With the
   confirm flag clear it is a false trigger. Otherwise the angle below is
   started and the detector enters the fall state with a cleared run count.

Fall
   Samples after ``t+len``. A non-plateau sample grows the run count and a
   plateau sample clears it. The first sample of a run is remembered. When
   the run count reaches ``hold``, ``fall_valid`` is strobed with
   ``fall_sidx`` equal to the index of the first sample of that run, and the
   detector enters done. Otherwise the first fall-state sample ``n`` with
   ``n - t >= fall_timeout`` is a false trigger.

Done
   Samples are ignored until ``rearm``. A re-arm takes effect at the first
   pair ``m`` on or after the one presented with ``rearm`` for which
   ``m - rearm_pidx``, taken as a signed 15-bit number, is not negative.
   Without input gaps that is the pair presented with ``rearm``, because the
   sequencer sets ``rearm_pidx`` to that pair's index. With gaps the strobe
   can come before the resume pair, and the detector then waits for it, so
   the search resumes at the same pair whatever the gaps.

A false trigger strobes ``false_trig`` and enters search with a cleared run
count, so the next sample is already searched. A pair can hold at most one
trigger and one false trigger. When both fall in the same
pair, ``agc_freeze`` and ``false_trig`` are strobed in the same cycle, and
``trig_sidx`` tells whether the trigger came first (sample 0) or second
(sample 1). With ``plateau_hold`` and ``acc_len`` above one a false trigger
always follows its own trigger. The detector has no gain release of its own,
because the packet sequencer drives both gain strobes from these events, as
the section Packet sequencer describes.

A new ``plateau_hold``, ``acc_len`` or ``fall_timeout`` reaches only counts
that start after it. A search run starts after each sample that is not a
plateau sample, and the accumulation and the timeout start at a trigger. A
run of the fall state starts at the end of the accumulation and after each
plateau sample, and entering search also starts a run. A count takes the
value in force in the cycle in which it starts and keeps it until it ends.
A value presented on ``par`` is in force two cycles later, and the control
takes a pair 20 cycles after it was presented on ``smp_*``. A count that
starts at a sample of a pair therefore takes the value presented on ``par``
18 cycles after that pair was presented.

The other settings are registered once before use, and ``Q`` follows the
table through three registers, so a change of ``plateau_frac``,
``confirm_frac`` or ``short_coef`` reaches the decisions within six cycles.
Change these only while ``arm`` is low if you need an exact cut-over.

Coarse frequency
----------------

At the end of the accumulation the angle of ``A`` is taken with
``ck_cordic_vec`` (``IN_W`` 20, ``ITER`` 16) on the floor shift of each
component by 9. The terms stay near 2^14 at the trigger level, so ``A`` has
about 23 significant bits for the default length and the shifted input keeps
14 of them. The result is ``acq_angle``, the lag-64 angle in turns. The
step is

.. code-block:: text

   acq_incr = -(acq_angle * 2^10)        32 bits signed

which is the angle divided by 64 and moved to the 32-bit phase scale by a
shift, negated so that the derotator removes the offset. The range of
``acq_angle`` is half a turn either way, so offsets up to fs/128
(8.98 MHz) either way are resolved. An offset beyond that, or noise at the
edge, wraps to the other sign, so the step is wrong by fs/64. The detector
still completes the acquisition and the fall as usual.

Latency
-------

Cycles are counted from the cycle in which a pair is presented on
``smp_*``.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Event
     - Cycle
   * - ``arm`` and ``rearm`` take effect for the pair presented in the same
       cycle
     - 0
   * - ``agc_freeze``, ``false_trig``, ``fall_valid`` for a sample of the
       pair
     - 22
   * - ``acq_valid`` for a pair that holds sample ``t+len``
     - 44

``arm`` and ``rearm`` travel down a delay line beside the samples, so the
stated alignment holds whatever the input gaps. An event leaves only when
``arm`` is high in every cycle from the one that presented its pair up to
and including the one in which the event leaves. No event therefore leaves
in a cycle with ``arm`` low, and such a cycle drops the events of every pair
presented before it.

Structure
---------

``ck_detect`` holds the input registers, the 64-sample history (samples and
their triples, for the magnitude-3 taps), the accumulation and the angle.
``ck_detect_plateau`` forms ``P``, ``Rw`` and ``R`` and the plateau decision,
``ck_detect_confirm`` the short-sequence decision, and ``ck_detect_ctrl``
the states. Every running sum (``ck_detect_window_sum``) and the accumulator
add their lower and upper halves in consecutive cycles, which keeps each
carry chain near 15 bits. None of this changes the arithmetic above.
