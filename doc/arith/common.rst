Shared arithmetic blocks
========================

The shared blocks are pure datapaths. They have no reset and no valid, so you
delay your own valid by the block's latency. Every result is a function of the
inputs presented a fixed number of cycles earlier, and the blocks accept new
inputs in every cycle. The latencies are constants in ``ck_pkg``.

.. list-table:: Blocks and latencies
   :header-rows: 1

   * - Block
     - Result
     - Latency (cycles)
   * - ``ck_mul #(A_W, B_W)``
     - exact signed product, ``A_W + B_W`` bits
     - ``MUL_LATENCY`` = 2
   * - ``ck_cmul #(A_W, B_W)``
     - exact complex product, ``A_W + B_W + 1`` bits per part
     - ``CMUL_LATENCY`` = 3
   * - ``ck_cordic_vec #(IN_W, ITER)``
     - angle in turns and scaled magnitude
     - ``ITER + CORDIC_EXTRA_LATENCY`` = ``ITER`` + 2
   * - ``ck_sincos``
     - cosine and sine, full scale 2^14
     - ``SINCOS_LATENCY`` = 4
   * - ``ck_ram_1r1w #(DEPTH, WIDTH)``
     - read data
     - 1
   * - ``ck_ram_1p #(DEPTH, WIDTH)``
     - read data
     - 1

A latency of n means that inputs present before clock edge 1 give the result
that is visible after edge n.

Multiplier
----------

``ck_mul`` returns ``p = a * b`` exactly, with ``a``, ``b`` and ``p`` signed.
Both operands need at least two bits.

.. list-table:: ``ck_mul`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
   * - ``clk``
     - in
     - 1
   * - ``a``
     - in
     - ``A_W``, signed
   * - ``b``
     - in
     - ``B_W``, signed
   * - ``p``
     - out
     - ``A_W + B_W``, signed

The first stage forms one partial-product row per bit of ``b`` and compresses
all rows to a sum and carry pair with a tree of 3:2 compressors. Each row is
``a`` gated by one bit of ``b``, with its sign bit inverted so that every row
is non-negative, and the row of the sign bit of ``b`` is subtracted by
inverting its other bits. One constant row takes back the offsets. The second
stage adds the pair in one ``A_W + B_W``-bit parallel-prefix adder, whose
carries are written out in the RTL so that its depth grows with the log of the
width. Synthesis would build a plain sum as a ripple chain, and at 32 bits
that missed 575 MHz at the slow corner. Products may be up to 64 bits wide.

Complex multiplier
------------------

``ck_cmul`` multiplies ``a = a_re + j a_im`` by ``b``, or by the conjugate of
``b`` when ``conj_b`` is 1. ``conj_b`` is sampled with the operands.

.. list-table:: ``ck_cmul`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
   * - ``clk``
     - in
     - 1
   * - ``conj_b``
     - in
     - 1
   * - ``a_re``, ``a_im``
     - in
     - ``A_W``, signed
   * - ``b_re``, ``b_im``
     - in
     - ``B_W``, signed
   * - ``p_re``, ``p_im``
     - out
     - ``A_W + B_W + 1``, signed

The results are exact:

* ``conj_b`` = 0: ``p_re = a_re b_re - a_im b_im`` and ``p_im = a_re b_im + a_im b_re``.
* ``conj_b`` = 1: ``p_re = a_re b_re + a_im b_im`` and ``p_im = a_im b_re - a_re b_im``.

Four ``ck_mul`` instances form the cross products in stages 1 and 2, and
stage 3 adds or subtracts them in a parallel-prefix adder. A difference adds
the inverted product with a carry in.

Vectoring CORDIC
----------------

``ck_cordic_vec`` returns the angle of the vector ``(in_x, in_y)`` and its
magnitude times the CORDIC gain.

.. list-table:: ``ck_cordic_vec`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
   * - ``clk``
     - in
     - 1
   * - ``in_x``, ``in_y``
     - in
     - ``IN_W``, signed
   * - ``out_angle``
     - out
     - ``ANGLE_W`` = 16, signed, 2^16 is one turn
   * - ``out_mag``
     - out
     - ``IN_W + 2``, signed, never negative

``ITER`` must lie between 1 and 20. The datapath carries ``x`` and ``y`` in
``IN_W + 6`` bits, which are the input times 2^4 (4 guard bits), and the
angle ``z`` in 22 bits of turns (2^22 is one turn, 6 guard bits below the
output), wrapping modulo one turn. With ``IN_W`` of 16 the iterations meet
575 MHz at the slow corner in synthesis with 34 ps to spare, while ``IN_W``
of 24 misses by 83 ps, so shift wider inputs down to 16 bits before the
CORDIC.

The pre-rotation stage moves the vector into the right half plane:

.. list-table:: Pre-rotation
   :header-rows: 1

   * - Condition
     - x0
     - y0
     - z0
   * - ``in_x`` >= 0
     - ``in_x`` 2^4
     - ``in_y`` 2^4
     - 0
   * - ``in_x`` < 0, ``in_y`` >= 0
     - ``in_y`` 2^4
     - ``-in_x`` 2^4
     - 2^20 (a quarter turn)
   * - ``in_x`` < 0, ``in_y`` < 0
     - ``-in_y`` 2^4
     - ``in_x`` 2^4
     - -2^20

Iteration i (i = 0 to ``ITER - 1``) takes one stage. With ``>>>`` an
arithmetic shift right (floor):

* if y_i >= 0: x_{i+1} = x_i + (y_i >>> i), y_{i+1} = y_i - (x_i >>> i), z_{i+1} = z_i + A_i
* if y_i < 0: x_{i+1} = x_i - (y_i >>> i), y_{i+1} = y_i + (x_i >>> i), z_{i+1} = z_i - A_i

Both updates use x_i and y_i from before the iteration. A_i is
atan(2^-i) / (2 pi) times 2^22, rounded half up:

.. list-table:: Angle table A_i
   :header-rows: 1

   * - i
     - A_i
     - i
     - A_i
   * - 0
     - 524288
     - 10
     - 652
   * - 1
     - 309505
     - 11
     - 326
   * - 2
     - 163534
     - 12
     - 163
   * - 3
     - 83012
     - 13
     - 81
   * - 4
     - 41667
     - 14
     - 41
   * - 5
     - 20854
     - 15
     - 20
   * - 6
     - 10430
     - 16
     - 10
   * - 7
     - 5215
     - 17
     - 5
   * - 8
     - 2608
     - 18
     - 3
   * - 9
     - 1304
     - 19
     - 1

The output stage rounds both results half up: ``out_angle`` is
``(z_ITER + 2^5) >> 6`` taken modulo 2^16 as a signed number, and ``out_mag``
is ``(x_ITER + 2^3) >>> 4``. A half turn comes out as -32768. The angle of the
zero vector is whatever the iterations give and carries no meaning.

The magnitude is scaled by the gain K = prod over i < ``ITER`` of
sqrt(1 + 2^-2i), which is 1.646760 for ``ITER`` of 16 and more. For a vector
of magnitude r (in input LSBs), the errors are bounded as follows, and the
tests check these bounds on every vector:

* angle, in turns: atan(2^(1-ITER)) / (2 pi) + ITER 2^-23 + (ITER + 1) sqrt(2) / (2 pi K r 2^4) + 2^-17
* magnitude, in input LSBs: K r atan(2^(1-ITER))^2 / 2 + K (ITER + 1) sqrt(2) 2^-4 + 1/2

For ``IN_W`` of 16 and ``ITER`` of 16, the angle bound for a vector of
magnitude 2^14 is 1.53 output LSBs.

Sine and cosine
---------------

``ck_sincos`` returns the cosine and sine of ``in_phase``, an unsigned angle
in turns (2^16 is one turn), with full scale 2^14.

.. list-table:: ``ck_sincos`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
   * - ``clk``
     - in
     - 1
   * - ``in_phase``
     - in
     - 16, unsigned turns
   * - ``out_cos``, ``out_sin``
     - out
     - 16, signed, range -16384 to 16384

The constant table ``ck_sine_rom`` holds 129 points of a quarter wave,
T[k] = floor(2^14 sin(pi k / 256) + 1/2) for k = 0 to 128, so T[0] = 0 and
T[128] = 16384. It is generated by ``scripts/gen_sine_rom.py``, and
``gen_sine_rom.py --check`` confirms that the committed table matches.

The phase is split into the quadrant q = bits 15:14, the index k = bits 13:7
and the fraction f = bits 6:0. The sine and cosine of the reduced phase are
interpolated from the table, with the cosine read mirrored:

* S = T[k] + ((T[k+1] - T[k]) f + 64) >>> 7
* C = T[128-k] + ((T[127-k] - T[128-k]) f + 64) >>> 7

The shift is arithmetic, so both steps are rounded half up. The quadrant then
places the results:

.. list-table:: Quadrant mapping
   :header-rows: 1

   * - q
     - ``out_cos``
     - ``out_sin``
   * - 0
     - C
     - S
   * - 1
     - -S
     - C
   * - 2
     - -C
     - -S
   * - 3
     - S
     - -C

Stage 1 reads the table and forms the differences, stage 2 multiplies them by
the fraction, stage 3 rounds and adds, and stage 4 applies the quadrant. Over
all 2^16 phases, each output is within 1.5 LSB of 2^14 cos or 2^14 sin
(largest error seen 1.09 LSB). The complex error of the pair is -89.8 dB RMS
and -81.9 dB at its peak, relative to full scale, which leaves the
derotator's budget of -60 dB untouched.

RAM wrappers
------------

The wrappers hide the storage. An array of up to 4,096 bits (``DEPTH`` times
``WIDTH``) is built from flops. A larger one is tiled from the ASAP7 fake
macros, with ``DEPTH`` split over rows of tiles (selected by the upper address
bits) and ``WIDTH`` over columns. Unused tile bits are written with 0 and
ignored. ``DEPTH`` must be at least 2, and every address must be below
``DEPTH``, which an assertion checks.

.. list-table:: ``ck_ram_1r1w`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
   * - ``clk``
     - in
     - 1
   * - ``wr_en``
     - in
     - 1
   * - ``wr_addr``
     - in
     - clog2(``DEPTH``)
   * - ``wr_data``
     - in
     - ``WIDTH``
   * - ``rd_en``
     - in
     - 1
   * - ``rd_addr``
     - in
     - clog2(``DEPTH``)
   * - ``rd_data``
     - out
     - ``WIDTH``

``ck_ram_1r1w`` takes one write and one read in every cycle. ``rd_data`` is
valid in the cycle after ``rd_en``. A read of the address written in the same
cycle returns the old word. In any cycle that does not follow a read,
``rd_data`` is undefined.

.. list-table:: ``ck_ram_1p`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
   * - ``clk``
     - in
     - 1
   * - ``en``
     - in
     - 1
   * - ``we``
     - in
     - 1
   * - ``addr``
     - in
     - clog2(``DEPTH``)
   * - ``wr_data``
     - in
     - ``WIDTH``
   * - ``rd_data``
     - out
     - ``WIDTH``

``ck_ram_1p`` takes one access per cycle: a write when ``en`` and ``we`` are
high, a read when ``en`` is high and ``we`` low. ``rd_data`` is valid in the
cycle after a read and undefined in any other cycle.

The wrapper picks the macro kind with the least total area, counted in whole
square microns, and among equal areas the one with fewer tiles, then the
first in the table.

.. list-table:: Macro kinds
   :header-rows: 1

   * - Wrapper
     - Macro
     - Words x bits
     - Area (um^2)
   * - ``ck_ram_1r1w``
     - ``fakeregfile_128x64``
     - 128 x 64
     - 275
   * - ``ck_ram_1r1w``
     - ``fakeregfile_64x64``
     - 64 x 64
     - 229
   * - ``ck_ram_1r1w``
     - ``fakeregfile_32x46``
     - 32 x 46
     - 82
   * - ``ck_ram_1p``
     - ``fakeram7_256x32``
     - 256 x 32
     - 344
   * - ``ck_ram_1p``
     - ``fakeram7_128x64``
     - 128 x 64
     - 344
   * - ``ck_ram_1p``
     - ``fakeram_256x64``
     - 256 x 64
     - 688

For example, the symbol buffer (384 x 80) takes 3 x 2 tiles of
``fakeregfile_128x64``, and a 512 x 32 one-port bank takes two
``fakeram7_256x32``. The macros' read data arrive 0.218 ns after the clock,
and the wrapper adds only the row multiplexer, registered on the read
address, behind them. The register file's two clocks are both tied to
``clk``. Its write mask is held at all ones.

Simulation uses the project's own behavioural models of the macros
(``dv/lib``, listed in ``dv/lib/macros.f``). The models return the old word
on a read of the address written in the same cycle. The macros' Liberty
files do not describe this case, so the wrappers rely on the models for it.

Verification
------------

``make test-common`` runs the shared blocks against independent Python
references:

.. list-table:: Checks
   :header-rows: 1

   * - Block
     - Stimulus
     - Reference
   * - ``ck_mul``
     - 7 x 6 and 2 x 2 exhaustively, 16 x 16, 12 x 12 and 18 x 11 on 20,000 random pairs with corner values
     - Python integer product
   * - ``ck_cmul``
     - 16 x 16 and 12 x 17, 20,000 random vectors each, random ``conj_b``
     - Python integer arithmetic
   * - ``ck_cordic_vec``
     - ``IN_W`` 16 with ``ITER`` 16, and 24 with 20, 20,025 vectors each over all magnitudes
     - a Python model of the iterations above, bit exact, and ``math.atan2`` and ``math.hypot`` within the bounds above
   * - ``ck_sincos``
     - all 2^16 phases
     - the generator's table with the interpolation above, bit exact, and ``math.sin`` within 1.5 LSB
   * - RAM wrappers
     - 4,000 random cycles on five ``ck_ram_1r1w`` and five ``ck_ram_1p`` shapes, covering flops and every macro kind, with frequent same-address reads and writes
     - Python scoreboard, and a check that each shape maps to the kind and tile count given by the rule above
