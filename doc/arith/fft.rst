FFT
===

Each antenna has one streaming 512-point FFT (``ck_fft``). It takes the two
time samples of a window pair per cycle and splits them into two lanes: lane 0
carries the even samples ``x[2m]`` and lane 1 the odd samples ``x[2m+1]``.
Every lane is a 256-point radix-2\ :sup:`2` pipeline of eight single-path
delay-feedback stages, which turns its 256 samples into their 256-point
spectrum in bit-reversed order. A ninth radix-2 stage then combines the two
lane spectra by decimation in time, so the two bins that leave together in a
cycle are ``k`` and ``k+256``.

The FFT runs in every cycle and never stalls. A window leaves a fixed number
of cycles after its first input, whether or not another window follows, so
the last symbol of a packet needs no flush input.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 8 24 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - logic
     - Clock and active-low asynchronous reset
   * - ``in_valid``
     - in
     - logic
     - A window pair is present
   * - ``in_first``
     - in
     - logic
     - First pair of a window, with ``in_valid``
   * - ``in_data``
     - in
     - ``ck_derot_pair_t``
     - Samples ``2m`` (element 0) and ``2m+1`` (element 1) of the window
   * - ``in_tag``
     - in
     - ``ck_tag_t``
     - Window tag, sampled with ``in_first``
   * - ``ctx_slots``
     - in
     - ``ck_ctx_slots_t``
     - Packet contexts, ``fft_shift`` of slot ``in_tag.pkt`` sampled with
       ``in_first``
   * - ``fft_valid``
     - out
     - logic
     - A bin pair is present
   * - ``fft_first``, ``fft_last``
     - out
     - logic
     - First and last pair of a symbol
   * - ``fft_k``
     - out
     - ``PAIR_IDX_W`` bits
     - Bin number ``k`` of element 0
   * - ``fft_data``
     - out
     - ``ck_bin_pair_t``
     - Bin ``k`` (element 0) and bin ``k+256`` (element 1)
   * - ``fft_tag``
     - out
     - ``ck_tag_t``
     - Tag of the window, held from ``fft_first`` to the next ``fft_first``
   * - ``fft_exp``
     - out
     - ``EXP_W`` bits
     - Block exponent, held like ``fft_tag``
   * - ``fft_ovf``
     - out
     - logic
     - Saturation anywhere in the symbol, valid with ``fft_last``

The module takes the build configuration ``CFG`` and the types of its input
pair, output pair and tag as parameters, with the package types as defaults.

Windows and timing
------------------

A window is 256 consecutive cycles of ``in_valid`` with ``in_first`` on the
first. Windows may follow each other with no gap or with a gap of any length,
but a new ``in_first`` may arrive only after the 256th pair of the previous
window. The tag and the scaling schedule are sampled in the cycle of
``in_first`` and travel with the window.

The symbol leaves exactly 302 cycles after its first input. When ``in_first``
is high in cycle ``t``, ``fft_first`` is high in cycle ``t + 302`` and
``fft_valid`` is high for the 256 cycles ``t + 302`` to ``t + 557``, with
``fft_last`` in the last of them. Output cycle ``j`` (0 to 255) of a symbol
carries the pair number ``k = bitrev8(j)``, where ``bitrev8`` reverses the
order of 8 bits, so ``fft_k`` runs 0, 128, 64, 192, 32 and so on. The output
is never stretched by input gaps, and two windows with no gap between them
give two symbols with no gap between them.

Number formats
--------------

All internal words are two's complement complex values with the widths below.
A complex value is saturated component by component.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Quantity
     - Bits per component
     - Scale
   * - Input sample ``x``
     - 12
     - integer
   * - Lane word (input and output of stages 0 to 7)
     - 18
     - ``x`` shifted left by 6, so the input fills the word
   * - Twiddle factor
     - 18
     - 1.0 is 65536 (``2^16``)
   * - Butterfly sum or difference before rounding
     - 19
     - as the lane word
   * - Twiddle product before rounding
     - 37
     - lane word times ``2^16``
   * - Output bin
     - 16
     - lane word divided by 4

Rounding and saturation
-----------------------

Every place that drops bits uses the same rule. To shift a value ``v`` right
by ``n > 0`` bits, add ``2^(n-1)`` and shift right arithmetically, which is
round half up. A shift of 0 leaves ``v`` unchanged. The result is then
saturated to the target width ``W``: a value above ``2^(W-1) - 1`` becomes
``2^(W-1) - 1`` and a value below ``-2^(W-1)`` becomes ``-2^(W-1)``. Nothing
ever wraps. Every saturation that changes a value sets the overflow flag of
the symbol. Saturations in either lane and in any stage count.

Algorithm
---------

In this section ``sh[s]`` is bit ``s`` of the schedule ``fft_shift`` (0 or 1),
and ``R(v, n, W)`` is the rounding and saturation rule above.

Lane input
   Pair ``m`` (0 to 255) of the window gives lane 0 the value ``x[2m] * 64``
   and lane 1 the value ``x[2m+1] * 64``, in stream position ``p = m``.

Lane stages
   Stages 0 to 7 act on the 256 stream positions of each lane. Stage ``s``
   has the span ``D = 2^(7-s)`` (128, 64, 32, 16, 8, 4, 2, 1). For every
   position ``p`` whose bit ``7-s`` is 0, the stage takes ``a = v[p]`` and
   ``b = v[p+D]`` and writes

   * ``v'[p] = R(a + b, sh[s], 18)``
   * ``v'[p+D] = R(a - b, sh[s], 18)``

   In the odd stages (1, 3, 5, 7), ``b`` is first multiplied by ``-j`` when
   bit ``8-s`` of ``p`` is 1. This is exact: the real part of ``-j b`` is the
   imaginary part of ``b`` and its imaginary part is minus the real part of
   ``b``, held in the 19-bit sum.

Rotations
   After stages 1, 3 and 5 every position of both lanes is multiplied by the
   twiddle factor ``W(e) = exp(-2 pi j e / 512)`` from the table below. With
   ``h = 8 - s`` (7, 5 or 3 for stage 1, 3 or 5), the exponent of position
   ``p`` is

   ``e = (p mod 2^(h-1)) * (p[h] + 2 p[h-1]) * 2^(8-h)``

   where ``p[i]`` is bit ``i`` of ``p``. So stage 1 uses ``W(2 n q)``,
   stage 3 uses ``W(8 n q)`` and stage 5 uses ``W(32 n q)``, with ``n`` the
   low bits of ``p`` and ``q`` the two bits above them read in reverse. The
   product ``z * W`` is formed exactly (real part ``z_re w_re - z_im w_im``,
   imaginary part ``z_re w_im + z_im w_re``) and rounded with
   ``R(product, 16, 18)``.

Lane output
   After stage 7, position ``j`` of lane 0 holds bin ``bitrev8(j)`` of the
   256-point spectrum ``E`` of the even samples, and the same position of
   lane 1 holds bin ``bitrev8(j)`` of the spectrum ``O`` of the odd samples.

Final stage
   Lane 1 is multiplied by ``W(k)`` with ``k = bitrev8(j)`` and rounded with
   ``R(product, 16, 18)`` to give ``O'``. Stage 8 then forms the output

   * ``bin k = R(E + O', 2 + sh[8], 16)``
   * ``bin k+256 = R(E - O', 2 + sh[8], 16)``

   The two extra bits of shift return the lane word to the 16-bit output
   scale.

Twiddle table
   Entry ``e`` (0 to 511) holds ``round(65536 cos(2 pi e / 512))`` as the
   real part and ``round(-65536 sin(2 pi e / 512))`` as the imaginary part,
   each rounded half up and stored in 18 bits. The table is generated by
   ``scripts/gen_fft_twiddles.py``. The angles ``0``, ``pi/2``, ``pi`` and
   ``3 pi/2`` are exact, so a rotation by 1 or ``-j`` adds no error.

Block exponent and scale
   ``fft_exp`` is the number of stages that shift, the population count of
   ``fft_shift``. Without saturation, output bin ``n`` approximates
   ``X[n] * 2^(4 - fft_exp)``, where ``X`` is the exact DFT
   ``X[n] = sum over i of x[i] exp(-2 pi j i n / 512)`` of the 12-bit samples.

Scaling schedule
----------------

A radix-2 stage can double a component, so a stage that does not shift can
saturate on coherent input. A noise-like OFDM symbol grows by 3 dB in RMS in
every stage that does not shift and falls by 3 dB in every stage that shifts.
Each rounding adds a little noise, which matters less where the signal is
large.

The recommended default is ``fft_shift = 0x155`` (stages 0, 2, 4, 6 and 8
shift, block exponent 5). With an OFDM symbol of 12-bit samples at -12 dBFS
RMS, the signal then alternates between -15 and -12 dBFS RMS of the lane
word, which leaves about 12 dB between the RMS and full scale at every stage
and puts the output bins near -15 dBFS RMS. The rounding noise of this
schedule is about 80 dB below the signal, far below the quantization noise of
the 12-bit input, which is about 62 dB below such a symbol. Schedules that shift in the first stages and keep the
signal small in the middle, such as ``0x01F``, have the same exponent but
about 5 dB more rounding noise. Where the shifts fall matters as much as
their number: ``0x1F0``, which shifts only in the last five stages, saturates
on such a symbol in the model. ``0x055`` (exponent 4) does not, but it puts the
bins near -9 dBFS RMS, which leaves little room for the peaks of a
frequency-selective channel. With ``0x1FF`` a butterfly saturates only where a
rotation by ``-j`` negates a component of exactly ``-2^17``, and a rotation
only on a value near full scale in both components.

Error bound
-----------

Without saturation, every output bin ``y[n]`` stays within ``B`` output LSBs
(complex magnitude) of the scaled exact DFT ``X[n] * 2^(4 - fft_exp)``:

``B = 0.71 + sum over s = 0 to 7 of e[s] * 2^(6 - s - S[s])``

where ``S[s] = sh[s+1] + ... + sh[8]`` counts the shifting stages after
stage ``s`` and ``e[s]`` is the worst error, in lane-word LSBs, added at the
output of stage ``s``:

* ``0.71 sh[s]`` for the rounding of the stage (a half LSB in each component,
  ``sqrt(2)/2`` in magnitude),
* plus ``2.71`` for ``s`` = 1, 3, 5 and 7 for the rotation that follows
  (``sqrt(2)/2`` for its rounding and ``2`` for the table error of at most
  ``2^-17`` per component on a value of at most ``sqrt(2) 2^17``).

An error at the output of stage ``s`` passes through ``8 - s`` more
butterflies, each of which can at most double it unless it shifts, and the
final stage divides by 4 more, hence ``2^(8 - s - S[s] - 2)``. The first term
is the rounding of the final stage. A later rotation can also scale an
earlier error by up to ``1 + 2^-16``, which a margin of 0.1% on ``B`` covers.
For ``0x155``, ``B`` is 16.2 LSB, for ``0x01F`` it is 43.3 LSB and for
``0x1FF`` it is 4.8 LSB. The bound holds for any input that causes no
saturation.

Implementation
--------------

This section is not needed to model the arithmetic.

Each lane stage of span ``D`` keeps ``D`` words in a delay line. While the
first half of each block of ``2D`` positions arrives, the stage stores it and
emits the differences of the previous block. While the second half arrives,
the butterfly emits sums and stores differences. The butterfly is pipelined
over two registers. The first holds the sum and difference with the rounding
constant already added, beside the two words that would pass unchanged, so
the butterfly decode drives only the selection after it. The second holds
the shifted and saturated words, so the delay line itself holds ``D - 2``
words. The odd stages first register the input, rotated by ``-j`` where
required, so that the adders see a plain operand. The span-1 stage uses a
register for ``a`` and one for the difference instead of a delay line. The
delay line of stage 0 (126 words of 36 bits per lane) is a ``ck_ram_1r1w`` of
depth 128 and the shorter ones are flops.

.. list-table::
   :header-rows: 1
   :widths: 50 20

   * - Step
     - Cycles
   * - Input register
     - 1
   * - Even lane stage of span ``D``
     - ``D + 2``
   * - Odd lane stage of span ``D``
     - ``D + 3``
   * - Rotation (exponent, table, ``ck_cmul``, rounding)
     - 6
   * - Final stage (lane 0 waits beside the lane 1 rotation)
     - 2

The stages add up to 255 + 20 = 275 cycles, the four rotations to 24, and
with the input register and the final stage the latency is 302 cycles.

Control follows the data through a chain of window timers, one per step.
Each timer repeats the ``first`` strobe of its input after the step's latency
and counts the 256 positions from it, and it carries the tag and schedule
with it. Because every step is shorter than a window, each timer holds at
most one pending window. A stage decodes its butterfly and rotation from the
position its timer announces for the next cycle, so the decode comes from a
register. The overflow flag of a symbol is collected step by step and handed
on with the last position of the window.

Verification
------------

The unit test (``make test-fft``) plays windows through a thin SystemVerilog
driver and checks every symbol in Python. Each output pair must equal the
bit-exact model of this document (``dv/units/fft/fft_fixed.py``), the symbol
must leave exactly 302 cycles after its first input with ``fft_k`` in
bit-reversed order, and ``fft_tag``, ``fft_exp`` and ``fft_ovf`` must match the
window. Where the model shows no saturation, every bin must also lie within
the error bound ``B`` of NumPy's FFT scaled by ``2^(4 - fft_exp)``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Stimulus and extra checks
   * - ``test_noise_default``
     - Six OFDM symbols (QPSK on the 400 used bins, -12 dBFS RMS) back to
       back with ``0x155``. No symbol may saturate.
   * - ``test_full_scale``
     - Full-scale random samples and full-scale DC of both signs with
       ``0x000``, and full-scale random samples with ``0x1FF``. The flag must
       be set, and full-scale DC must give bin 0 at the positive or negative
       limit in both components and zero elsewhere.
   * - ``test_tones``
     - Tones of amplitude 100 in bins 0, 1, 37, 200, 256, 311 and 511 with
       ``0x155``. The largest bin must be the tone's.
   * - ``test_gaps``
     - Four OFDM symbols separated by 0, 32 and 64 idle cycles.
   * - ``test_schedules``
     - Symbols alternating between packet slots with ``0x155`` and ``0x1FF``,
       then ``0x01F`` and ``0x0AB``. Both slots of ``ctx_slots`` hold random
       values except in the cycle of ``in_first``.
   * - ``test_drain``
     - Idle input alone gives no output. One symbol followed by idle input
       leaves completely.
   * - ``test_overflow_sources``
     - A saturating difference in stage 0 alone (``0x1FE``), a saturation in
       the last output pair alone (``0x0FF``, tone in bin 511), then a clean
       symbol, whose flag must be clear.
   * - ``test_reset``
     - A reset of three cycles while one symbol leaves and the next enters.
       The pairs before the reset must match, nothing of either symbol may
       follow it, and a window whose ``in_first`` is in the first cycle after
       the reset must leave whole.

The target runs every test twice, the second time from a random start state
of every register in ``ck_fft``.

On the OFDM symbols the largest error was 1.8 LSB with ``0x155`` (bound
16.2), 5.2 LSB with ``0x01F`` (bound 43.3) and 1.1 LSB with ``0x1FF`` (bound
4.8), and the error power was 81 dB, 76 dB and 61 dB below the signal. The
last figure is lower because the all-shift schedule leaves the output near
-39 dBFS.
