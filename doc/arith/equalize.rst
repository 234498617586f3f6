Equalizer and combiner
======================

The equalizer (``ck_equalize``) turns one data symbol into 192 output beats.
For every data symbol it makes one pass over the used band, reading the bins
of every antenna from the bin store and the channel estimate from the channel
estimator. Per bin it combines the antennas by maximum-ratio combining,
divides by the summed channel power with a Newton-Raphson reciprocal, removes
the common phase and phase slope that the pilot tracker measured, scales the
result to 16-bit I and Q, and adds an 8-bit reliability weight. Pilots, DC
and the null bins are dropped, and the 384 data subcarriers leave two per
beat.

Pass order
----------

In this section ``k`` is the signed bin (-256 to 255) and ``n = k mod 512``
the FFT bin. A pass visits 201 pairs with a counter ``c`` = 0 to 200, one
pair per cycle. Pair ``c`` is the natural pair ``m = (156 + c) mod 256``,
with lane 0 at ``k = 2c - 200`` and lane 1 at ``k = 2c - 199``. This is the
order of the channel estimator's passes, so the signed bins run from -200 to
+201 without a gap.

A bin is a data bin when ``k`` is not 0, ``|k| <= 200`` and
``pilot_mask[n]`` is clear. The data bins leave in ascending ``k`` (-200 to
-1, then +1 to +200), two per beat, lane 0 holding the lower bin. Beats are
packed across pair boundaries, so a beat may hold lane 1 of one pair and lane
0 of the next. With 16 distinct pilots inside the used band a pass yields
exactly 384 data bins and 192 beats.

Arithmetic
----------

In this section ``floor(v / 2^s)`` is an arithmetic shift right by ``s``,
``rnd(v, s)`` is round half up, ``(v + 2^(s-1)) >>> s``, and ``sat(v, w)``
clips to the signed ``w``-bit range. Complex operations act on the real and
imaginary parts separately. ``Y_a`` is the 16-bit bin of antenna ``a`` from
the bin store and ``H_a`` the 16-bit channel estimate of the same bin.

Combining
~~~~~~~~~

For every antenna ``a`` whose bit is set in ``ant_mask`` the exact products
are

.. code-block:: text

   n_a = Y_a conj(H_a)            n_re = Y_re H_re + Y_im H_im
                                  n_im = Y_im H_re - Y_re H_im    (33 bits)
   p_a = H_re^2 + H_im^2                                          (32 bits)

Each is truncated by three bits before the antennas are summed:

.. code-block:: text

   N = sum over enabled a of floor(n_a / 2^3)     (32 bits signed, per part)
   D = sum over enabled a of floor(p_a / 2^3)     (31 bits unsigned)

Neither sum can overflow with four antennas. An antenna whose mask bit is
clear contributes zero to both sums.

Normalization
~~~~~~~~~~~~~

When ``D = 0`` the bin's output is ``I = Q = 0`` with weight 0, and the
rest of this section does not apply. Otherwise let ``s = floor(log2 D)``
(0 to 30). The mantissa of the power and the normalized numerator are

.. code-block:: text

   M  = floor(D * 2^(17 - s))                     (2^17 <= M < 2^18)
   Nq = sat(floor(N * 2^(14 - s)), 20)            (per part)

When the exponent is positive the shift is exact. ``Nq`` holds the
equalized value ``N / D`` times ``M / 2^17``, with 14 fraction bits, so it
saturates only where ``|N / D|`` reaches 16 to 32.

Reciprocal
~~~~~~~~~~

The reciprocal ``Y2``, close to ``2^34 / M`` (1/M with 17 fraction bits), is
found without a divider. The top six fraction bits of ``M`` select a seed
from a 64-entry table, and two Newton-Raphson iterations refine it.

.. code-block:: text

   i   = floor(M / 2^11) mod 64
   Y0  = T[i] * 2^8
   T[i] = floor(65536 / (129 + 2 i) + 1/2)       (9 bits, 508 down to 257)

and, for ``j`` = 0 and 1,

.. code-block:: text

   t       = floor(M * Yj / 2^17)                 (19 bits unsigned)
   e       = 2^18 - t                             (19 bits unsigned)
   Y(j+1)  = floor(Yj * e / 2^17)                 (19 bits unsigned)

``T[i]`` is the reciprocal of the centre of segment ``i`` with nine fraction
bits. The seed is within 2^-7 of ``2^17 / M``, and after two iterations the
truncations dominate the error, which stays below 2^-15 relative.

Output scaling and rotation
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The output gain is ``out_scale`` (``os``, 8 bits unsigned) applied to the
reciprocal:

.. code-block:: text

   G = floor(Y2 * os / 2^7)                       (19 bits, below 2^18)

The tracker's common phase ``phi`` (``trk_phase``, 16 bits unsigned, turns
with 2^16 to a turn) and slope ``sigma`` (``trk_slope``, 16 bits signed,
turns per bin with 2^24 to a turn) give the rotation phase of bin ``k``:

.. code-block:: text

   a   = (phi * 2^8 + 2^7 + sigma * k) mod 2^24
   psi = floor(a / 2^8)                           (16 bits unsigned)

``cos psi`` and ``sin psi`` come from ``ck_sincos`` (16 bits signed, full
scale 2^14). The numerator is turned by ``-psi``, then multiplied by the
gain:

.. code-block:: text

   R_re = rnd(Nq_re cos psi + Nq_im sin psi, 14)  (21 bits, never saturates)
   R_im = rnd(Nq_im cos psi - Nq_re sin psi, 14)
   I    = sat(rnd(R_re * G, 17), 16)
   Q    = sat(rnd(R_im * G, 17), 16)

Altogether ``I + jQ`` is ``Y conj(H) / |H|^2`` turned by ``-psi`` and
multiplied by ``os * 2^7``, so ``os = 64`` maps an equalized value of 1.0 to
8192. Because the channel estimate is the channel divided by the square root
of two, a transmitted point of unit magnitude arrives with magnitude 1.414
before scaling, and ``os = 45`` places it near 8145.

Weight
~~~~~~

The weight is the summed channel power times ``weight_scale`` (``ws``, 8 bits
unsigned), brought back to the scale of an FFT without scaling by the
symbol's block exponent ``b`` (``sym_exp``):

.. code-block:: text

   V = M * ws                                     (26 bits unsigned)
   W = min(255, floor(V * 2^(s + 2b - 41)))

When the exponent is zero or positive, ``W`` is 255 for ``ws`` above zero.
Up to the truncation of ``M``, ``W = min(255, floor(D * 2^(2b) * ws / 2^24))``.
With ``D = 0`` or ``ws = 0`` the weight is 0.

Block exponent
~~~~~~~~~~~~~~

The FFT schedule is part of the packet context, so the long symbols, from
which the channel estimate is made, and every data symbol of a packet have
the same block exponent. The quotient ``Y conj(H) / |H|^2`` does not depend
on it, and the equalizer does not compare exponents. Only the weight uses
``sym_exp``, so that weights of packets with different schedules compare
directly.

Control
-------

The equalizer starts a pass for every ``sym_ready`` whose tag has kind
``CK_KIND_DATA``. Other kinds are ignored. The first read request (``c = 0``)
is issued ``PASS_DELAY`` cycles after the cycle that carries ``sym_ready``,
and the requests ``c = 0`` to 200 follow in consecutive cycles. Both read
ports get the same pair in the same cycle. The bin store data is delayed
internally by ``CH_RD_LATENCY - 2`` cycles to meet the channel data, so
``CH_RD_LATENCY`` must be at least 2.

The settings of the pass are sampled in the cycle before the first request from
``ctx_slots[tag.pkt]``: ``ant_mask``, ``eq.out_scale`` and
``eq.weight_scale``. In the same cycle the equalizer samples the last
``trk_phase`` and ``trk_slope`` it received. They apply to the pass only if
the ``trk_tag`` that came with them names the same packet, kind and index as
the symbol. Otherwise the pass uses ``phi = 0`` and ``sigma = 0``. Without a
tracker, ``trk_valid`` stays low and every pass runs unrotated. A
``trk_valid`` is taken if it arrives no later than the cycle before the
first request.

A new data ``sym_ready`` must not arrive while an earlier one still waits
for its pass to start. At CP 64 the symbols are at least 288 cycles apart,
so ``PASS_DELAY`` plus 201 must stay below 288. An assertion checks the
first rule, and elaboration stops on a ``PASS_DELAY`` that breaks the second.

Settings
--------

The equalizer reads ``ctx_slots[tag.pkt].eq`` (``ck_eq_par_t``) and
``ctx_slots[tag.pkt].ant_mask`` of the packet of the symbol it works on.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Field
     - Bits
     - Meaning
   * - ``out_scale``
     - 8
     - Output gain ``os``. 64 maps an equalized value of 1.0 to 8192.
   * - ``weight_scale``
     - 8
     - Weight gain ``ws``. The weight is ``D * 2^(2b) * ws / 2^24``,
       saturated at 255.

Output beats
------------

``beat_valid`` is asserted for one cycle per beat. ``beat.data[0]`` holds
the lower bin and ``beat.data[1]`` the higher one, each with ``i``, ``q``
and ``weight``. ``beat.last`` is set on the 192nd beat of the symbol.
``beat.user.pkt_first`` is set on the first beat of a symbol whose tag has
data index 0, ``beat.user.pkt_last`` on the 192nd beat of a symbol whose tag
has ``last`` set, and ``beat.user.early_end`` is always clear (the symbol
buffer sets it). ``beat_pkt`` is the packet bit of the symbol's tag.

Timing
------

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - Event, counted from the cycle that carries ``sym_ready``
     - Cycle
   * - Latest ``trk_valid`` that the pass uses
     - ``PASS_DELAY - 1``
   * - Read requests ``c`` = 0 to 200
     - ``PASS_DELAY + c``
   * - Pair ``c`` leaves the arithmetic
     - ``PASS_DELAY + CH_RD_LATENCY + 25 + c``
   * - A beat that is complete with pair ``c``
     - one cycle later

With the defaults (``PASS_DELAY`` = 80, ``CH_RD_LATENCY`` = 2) the first
beat leaves 108 cycles after ``sym_ready`` at the earliest and the last
beat at most 308 cycles after it. The beats of a symbol are spread over the 201 cycles of the
pass, with gaps where pilots and null bins fall.

Parameters and ports
--------------------

.. list-table::
   :header-rows: 1
   :widths: 22 15 63

   * - Parameter
     - Default
     - Meaning
   * - ``CFG``
     - ``CK_CFG_BUILD``
     - Build configuration, ``CFG.num_ant`` antennas
   * - ``CH_RD_LATENCY``
     - 2
     - Cycles from a channel read request to its data, at least 2
   * - ``PASS_DELAY``
     - 80
     - Cycles from ``sym_ready`` to the first read request
   * - ``beat_t``
     - ``ck_axis_beat_t``
     - Output beat type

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
   * - ``pilot_mask``
     - in
     - ``ck_pilot_mask_t``
     - Pilot bins, dropped from the output
   * - ``sym_ready``, ``sym_slot``, ``sym_tag``, ``sym_exp``
     - in
     - logic, 1 bit, ``ck_tag_t``, ``EXP_W`` bits
     - Completed symbols from the bin store
   * - ``trk_valid``, ``trk_tag``
     - in
     - logic, ``ck_tag_t``
     - Tracker result and the symbol it belongs to
   * - ``trk_phase``, ``trk_slope``
     - in
     - ``ANGLE_W`` bits unsigned, 16 bits signed
     - Common phase and phase slope
   * - ``eq_rd_en``, ``eq_rd_slot``, ``eq_rd_pair``
     - out
     - logic, 1 bit, ``PAIR_IDX_W`` bits
     - Bin store read request
   * - ``eq_rd_data[a]``
     - in
     - ``ck_bin_pair_t``
     - Bins ``2m`` and ``2m+1``, two cycles after the request
   * - ``ch_rd_en``, ``ch_rd_pair``
     - out
     - logic, ``PAIR_IDX_W`` bits
     - Channel read request
   * - ``ch_rd_data[a]``
     - in
     - ``ck_chan_pair_t``
     - Channel estimate of the pair, ``CH_RD_LATENCY`` cycles later
   * - ``beat_valid``, ``beat``, ``beat_pkt``
     - out
     - logic, ``beat_t``, 1 bit
     - Output beat and its packet bit
