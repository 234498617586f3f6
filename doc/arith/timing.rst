Fine timing
===========

``ck_timing`` finds the start of the LS1 FFT window. Each antenna correlates
its derotated samples against the quantized long sequence, the squared
correlations are summed over antennas into the path metric lambda, and a
forward moving sum of lambda over Nc positions gives the energy metric S. The
LS1 search takes the last position where S comes near its maximum (theta1)
and the argmax of lambda (the strongest path p1). The LS2 search takes the
last position near the maximum of S around theta1 + P (theta2). The
correlation one symbol period after the strongest path must have the opposite
sign and enough power, which marks the frame boundary. The window starts at
the mean of theta1 and theta2 - P, backed off into the prefix.

All arithmetic is on integers. Where this section says "round", it means
round half up: add 2^(s-1), then shift right arithmetically by s. A "floor
shift" is the arithmetic shift alone.

Positions
---------

A position is a 16-bit sample index in the space described in the
microarchitecture's section on sample indices. Pair ``m`` of the ``rot_*``
stream holds samples ``2m`` (element 0) and ``2m+1`` (element 1). Position
theta names the correlation window whose first sample is theta, so
F(theta) needs samples theta to theta + 511. Positions are produced in pairs
``(2j, 2j+1)``, called position pair ``j``, and both are computed once pair
``m = j + 256`` has entered. All position arithmetic below is modulo 2^16,
and a difference ``d = a - b`` is read as a signed 16-bit number when the text
says "a is at or after b" (``d >= 0``).

Only sample cycles (``rot_valid`` high) advance the correlators and the
searches, so gaps in ``rot_valid`` change when results appear, never their
values. Consecutive valid pairs must carry consecutive pair indices.

Correlator
----------

Input quantization
~~~~~~~~~~~~~~~~~~

Each 12-bit component x of a derotated sample becomes a 6-bit component

``q = clamp((x + 16) >> 5, -32, 31)``

so bits 10 down to 5 are kept and rounded half up. Inputs of 1,008 and above
saturate to +31, inputs of -1,041 and below to -32. At the packet's nominal
level (component RMS 362) q has an RMS near 11.3 and about one component in
200 saturates.

Coefficients
~~~~~~~~~~~~

``long_coef[n][0]`` and ``long_coef[n][1]`` are the 2-bit codes of the real and
imaginary parts of coefficient c(n), n = 0 to 511, in the order of the long
sequence's samples. A code's value is given by ``coef_value`` in the package
(bit 1 the sign, bit 0 selects magnitude 3), so each part is -3, -1, +1 or +3.
The unit registers the coefficients once for all antennas and reads them in
every cycle, so they must not change during a search.

Correlation
~~~~~~~~~~~

For each antenna a,

``F_a(theta) = sum over n = 0..511 of conj(c(n)) * q_a(theta + n)``

computed exactly. With ``c = cr + j ci`` and ``q = qr + j qi`` the tap term is
``(cr qr + ci qi) + j (cr qi - ci qr)``, at most 192 in size (9 bits). F has
18 bits per part and never overflows (at most 98,304 in size).

F is then rounded to 12 bits per part, ``Fr = (F + 32) >> 6`` for each part.
The result lies between -1,536 and +1,536, so no saturation is needed.

Path and energy metrics
-----------------------

The path metric is

``lambda(theta) = sum over antennas of (Fr.re^2 + Fr.im^2)``

at most 18,874,368 with four antennas (25 bits, unsigned). An antenna that the
mask removes has zero samples from the input stage, so it adds nothing.

The energy metric is the forward sum

``S(theta) = lambda(theta) + lambda(theta + 1) + ... + lambda(theta + Nc - 1)``

with Nc from 1 to 64 (31 bits, unsigned, exact). It is kept by one running sum
and a delay line of lambda values. Both are cleared when the search opens, and
from then on every lambda at a position at or after theta_s enters the sum, and
leaves it Nc positions later, through both searches. S(theta) is therefore
exact for every theta at or after theta_s. Lambda values of positions before
theta_s never enter.

Searches
--------

Opening
~~~~~~~

The search opens on ``fall_valid`` while the unit is idle. In that cycle the
unit copies the settings from ``ctx_slots[pkt]`` (the ``timing`` fields and
``cp_long``) and sets

``theta_s = fall_sidx + search_offset``

with the 12-bit offset sign-extended. P is 576 when ``cp_long`` is 0 and 640
when it is 1. A ``fall_valid`` while a search is running is ignored.

The unit is idle again in the cycle in which it strobes ``dec_valid``. A
``fall_valid`` in that cycle, or in the cycle after ``search_abort``, opens a
new search. A search that opens in time (see the opening deadline) is decided
from its own windows only.

LS1 search
~~~~~~~~~~

The LS1 window is the ``search_len`` positions theta_s to
theta_s + search_len - 1. Over it the unit finds

* theta1, the last position near the maximum of S (see below), and
* p1, the position of the largest lambda, ties keeping the earliest, with
  ``Fr_a(p1)`` kept per antenna and lambda(p1) kept as lambda1.

An empty window (``search_len`` 0) gives theta1 = p1 = theta_s, lambda1 = 0
and ``Fr_a(p1)`` = 0.

Near the maximum
~~~~~~~~~~~~~~~~

Let M be the largest S over a search window. A position t of the window is
near the maximum when

``S(t) + floor(S(t) / 64) >= M``

compared exactly (the left side fits in 31 bits). The search takes the last
position of the window that is near the maximum. Every position where S
equals M is near it, so a non-empty window always has one, and when S is 0
at every position of the window the last position is taken. A scan in
position order that keeps the running maximum, and moves to every position
near it, ends on the same position.

The energy metric is flat within noise over more positions than the
ISI-free range wherever a channel's tail is weak, and its earliest maximum
can then lie well before that range. The last position near the maximum
lies within a few positions of the first path instead, so the back-off
alone places the window.

Check position
~~~~~~~~~~~~~~

Once p1 is final the unit takes ``Fr_a`` and lambda at exactly
``p1 + P`` (kept as ``Fr_a(p1 + P)`` and lambda2). There is no second argmax
of lambda. The tolerance does not affect this position.

LS2 search
~~~~~~~~~~

Once theta1 is final the LS2 window is theta1 + P - tol to theta1 + P + tol
(2 tol + 1 positions). theta2 is the last position of it near the maximum
of S over it, by the rule of the LS1 search.

The settings must satisfy ``search_len <= P - Nc - 2 tol``. The last LS1
position then lies at least Nc + 2 tol + 1 positions before the first LS2
position, and at least Nc + 2 tol + 1 positions before p1 + P, so theta1 and p1
are final before the unit needs them. The register unit's commit check
enforces the bound. The unit does not check it again and its result is not
specified when the bound is broken.

Decision
--------

The checks, in this order of priority, give the reason code of the decision.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Code
     - Name
     - Condition
   * - 0
     - ``OK``
     - Every check below passes.
   * - 1
     - ``LATE``
     - The pair that completes the plateau fall lies after pair
       floor(theta_s / 2) + 256 (see the section on the opening deadline),
       or the LS1 window starts before the acquisition origin (see the
       section on the window start and the origin).
   * - 2
     - ``NO_PATH``
     - lambda1 is 0, or S is 0 at every position of the LS2 window.
   * - 3
     - ``POLARITY``
     - ``R = sum over antennas of (Fr2.re Fr1.re + Fr2.im Fr1.im)`` is 0 or
       positive, where Fr1 = ``Fr_a(p1)`` and Fr2 = ``Fr_a(p1 + P)``. R is the
       real part of the sum of ``Fr_a(p1 + P) conj(Fr_a(p1))`` and has 27 bits.
   * - 4
     - ``WEAK``
     - ``256 lambda2 < ls2_peak_frac lambda1``, compared exactly on 33 bits.

The position outputs are computed for every decision, and carry meaning only
when ``dec_ok`` is 1:

``d = theta2 - theta1 - P`` (a signed number between -tol and +tol)

``dec_estimate = theta1 + (d >> 1)`` (floor shift, modulo 2^16)

``dec_start_sidx = dec_estimate - backoff`` (modulo 2^16)

so ``dec_estimate`` is the floor of (theta1 + theta2 - P) / 2. ``dec_theta1``,
``dec_theta2`` and ``dec_p1`` are theta1, theta2 and p1.

``search_abort`` returns the unit to idle in the next cycle from any state.
The search in progress is dropped without ``dec_valid``, and the next
``fall_valid`` opens a new search. ``search_abort`` takes priority over a
``fall_valid`` in the same cycle.

Reset also drops the search. Pairs presented while ``rst_n`` is low are not
accepted, and the correlators keep the pairs they held before the reset.
Positions whose 513 samples include a pair presented during reset are
therefore not specified, and a search must open at a theta_s after the last
such pair. The pair in the first cycle after reset is accepted.

Settings
--------

The settings come from ``ctx_slots[pkt].timing`` (``ck_timing_par_t``) and
``ctx_slots[pkt].cp_long``.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``nc``
     - 7
     - Energy window Nc, 1 to 64.
   * - ``backoff``
     - 8
     - Back-off of the window start into the prefix, in samples.
   * - ``search_offset``
     - 12, signed
     - First LS1 position relative to ``fall_sidx``.
   * - ``search_len``
     - 10
     - Number of LS1 positions, at most P - Nc - 2 tol.
   * - ``tol``
     - 7
     - Half-width of the LS2 search, 0 to 64.
   * - ``ls2_peak_frac``
     - 8
     - Least power at p1 + P, in 1/256 of lambda1.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 22 48

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - logic
     - Clock and active-low asynchronous reset.
   * - ``ctx_slots``
     - in
     - ``ck_ctx_slots_t``
     - Both packet contexts.
   * - ``pkt``
     - in
     - logic
     - Slot of the packet being acquired, read with ``fall_valid``.
   * - ``long_coef``
     - in
     - ``ck_long_coef_t``
     - Long sequence coefficient codes.
   * - ``fall_valid``, ``fall_sidx``
     - in
     - logic, 16 bits
     - Plateau fall from the detector. Opens the search.
   * - ``acq_origin``
     - in
     - 15 bits
     - Acquisition origin pair of the packet, from the derotator.
   * - ``rot_valid``, ``rot_pidx``
     - in
     - logic, 15 bits
     - Derotated pair valid and pair index.
   * - ``rot_data[a]``
     - in
     - ``ck_derot_pair_t``
     - Derotated pair of antenna ``a``.
   * - ``search_abort``
     - in
     - logic
     - Drop the search and return to idle.
   * - ``dec_valid``
     - out
     - logic
     - One-cycle strobe with the decision.
   * - ``dec_ok``
     - out
     - logic
     - The decision passed every check.
   * - ``dec_reason``
     - out
     - 3 bits
     - Reason code from the table above (0 with ``dec_ok``).
   * - ``dec_start_sidx``
     - out
     - 16 bits
     - First sample of the LS1 FFT window.
   * - ``dec_estimate``, ``dec_theta1``, ``dec_theta2``, ``dec_p1``
     - out
     - 16 bits each
     - Timing estimate, the two S maxima and the strongest path.

``search_abort``, ``acq_origin``, ``dec_reason`` and ``dec_p1`` are additions
to the unit list of the microarchitecture. The outputs hold their values until
the next ``dec_valid`` and are 0 after reset.

Latency
-------

The latencies below count cycles with ``rot_valid`` high in every cycle. A gap
adds its length. A position pair ``j`` is complete when pair ``m = j + 256``
enters, in cycle 0.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Result
     - Cycle after pair m enters
   * - F and Fr of position pair j
     - 7 and 8
   * - lambda of position pair j
     - 12
   * - S of position pair j - floor(Nc / 2)
     - 20

The decision needs S up to theta1 + P + tol and lambda at p1 + P. Let
``m_S`` be the pair that completes S(theta1 + P + tol), which is
floor((theta1 + P + tol) / 2) + floor(Nc / 2) + 256, and ``m_C`` the pair that
completes lambda(p1 + P), which is floor((p1 + P) / 2) + 256. ``dec_valid`` is
asserted 32 cycles after ``m_S`` enters or 24 cycles after ``m_C`` enters,
whichever is later.

Opening deadline
~~~~~~~~~~~~~~~~

The running sum must see lambda(theta_s), and the decision says whether it
could by comparing pair indices, so input gaps never change it. Let ``f`` be
the pair that completes the plateau fall, the pair holding sample
``fall_sidx + hold - 1`` with ``hold = max(1, plateau_hold)``. It is the pair
that entered on ``rot_*`` nine cycles before ``fall_valid``, since the
detector strobes ``fall_valid`` 22 cycles and the derotator delivers a pair
13 cycles after the pair is presented on ``smp_*``. Let ``q`` be
floor(theta_s / 2) + 256, the pair that completes position pair
floor(theta_s / 2). The decision has reason ``LATE`` when ``f - q``, taken as
a signed 15-bit number, is above zero.

When ``f`` is ``q`` or earlier, ``fall_valid`` comes at most nine cycles
after pair ``q`` enters, whatever the gaps, and the search opens before
lambda of position pair floor(theta_s / 2) reaches the running sum 12 cycles
after pair ``q`` enters. An assertion checks that the sum then sees
lambda(theta_s). The opening is never late when ``plateau_hold`` minus
``search_offset`` is at most 512, which holds for every hold when the offset
is -257 or more.

Window start and the origin
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The derotator turns the packet with its new increment from the acquisition
origin pair ``o`` on, and the pairs before ``o`` keep the previous increment
(see the derotator's section on the acquisition origin). A trigger late in
the short section can place ``o`` after the first sample of the LS1 window.
Let ``w`` be the window start that the decision reports on
``dec_start_sidx``. The decision has reason ``LATE`` when
floor(w / 2) - o, taken as a signed 15-bit number, is below zero. A window
that starts on either sample of pair ``o`` passes. The check shares the
priority of the opening deadline, and like it compares pair indices, so input
gaps never change it.

The unit takes ``acq_origin`` two cycles before it strobes ``dec_valid``, so
the origin must be there by the end of the searches. At the top level the
derotator presents it two cycles after ``acq_valid``, which comes at most 22
cycles after ``fall_valid``. A search that opened in time decides only after
lambda(p1 + P) is complete, at least 288 pairs after the pair of the fall.
