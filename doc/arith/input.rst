Input stage
===========

``ck_input`` registers the antenna ports and turns them into one sample
stream. It decides which cycles are sample cycles, numbers the pairs, forces
masked antennas to zero and flags valid disagreements and full-scale samples.
It holds no arithmetic beyond comparisons and a counter.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Port
     - Dir
     - Meaning
   * - ``ant_valid[a]``
     - in
     - Valid of antenna ``a``, one per ``CFG.num_ant`` antennas.
   * - ``ant_data[a]``
     - in
     - Sample pair of antenna ``a`` (``ck_sample_pair_t``, element 0 first in
       time).
   * - ``ant_mask``
     - in
     - Level. Bit ``a`` set enables antenna ``a`` (``CFG.num_ant`` bits, the
       low bits of the packet's antenna mask).
   * - ``enable``
     - in
     - Level. While low there are no sample cycles and no strobes.
   * - ``rearm``, ``rearm_pidx``
     - in
     - Strobe and resume pair of the sequencer's re-arm, which hands over
       the next packet's mask.
   * - ``smp_valid``
     - out
     - The pair on ``smp_data`` belongs to a sample cycle.
   * - ``smp_pidx``
     - out
     - Pair index (``PIDX_W`` bits) of the pair, valid with ``smp_valid``.
   * - ``smp_data[a]``
     - out
     - Sample pair of antenna ``a``, zero when the antenna is masked.
   * - ``valid_mismatch``
     - out
     - Strobe. The enabled antennas disagreed in a cycle.
   * - ``sat_strobe[a]``
     - out
     - Strobe. Antenna ``a`` had a full-scale component in a sample cycle.

Operation
---------

Every port, ``ant_mask`` and ``enable`` included, is registered once. The
decisions below are made on those registered values, and the outputs are
registered again, so a pair presented on the antenna ports in cycle ``t``
appears on ``smp_*`` in cycle ``t + 2``. The strobes that belong to that
pair appear in the same cycle as it.

Let ``M`` be the mask in use, which is the registered ``ant_mask`` except
while a re-arm holds the previous mask (see below). A cycle is a
sample cycle when ``enable`` is high, ``M`` is not zero and ``ant_valid[a]``
is high for every ``a`` in ``M``. A valid disagreement is a cycle in which
``enable`` is high and the enabled antennas have both high and low valids.
Such a cycle is not a sample cycle. The valid of a masked antenna is ignored
entirely.

``smp_pidx`` is a wrapping pair counter. It is zero after reset, it is
presented with each sample cycle, and it advances by one after each sample
cycle. It neither resets nor advances while ``enable`` is low.

``smp_data[a]`` is the registered pair of antenna ``a`` when ``a`` is in
``M`` and zero otherwise. Outside sample cycles ``smp_data`` still carries
the registered pair of every enabled antenna, so take data only with
``smp_valid``.

Mask switch at a re-arm
-----------------------

The sequencer moves ``ant_mask`` to the next packet's mask in the cycle of
``rearm``. Which pairs have entered by then depends on the input gaps, so
the input stage switches by pair index instead. The switch pair is
``rearm_pidx + 2`` (modulo 2^15). Without gaps it is the pair on the antenna
ports in the cycle of ``rearm``.

When ``rearm`` is high in cycle ``t`` and ``enable`` was high in cycle
``t - 1``, the mask in use for the ports of cycle ``t - 1`` is held. The
ports of cycle ``t`` and of every later cycle use the held mask in place of
``ant_mask`` for as long as the pair counter is not the switch pair, that
is, for every cycle whose pair would take an index before it. The first
cycle whose pair would take the switch pair ends the hold, and so do a cycle
with ``enable`` low and a reset. The sequencer never names a switch pair
that the counter has already passed, which an assertion checks.

Saturation counting
-------------------

A sample is at full scale when its real or imaginary part is -2048 or +2047.
``sat_strobe[a]`` is high for a sample cycle when antenna ``a`` is in ``M`` and
at least one of its two samples is at full scale. A pair with two full-scale
samples therefore counts once. The register unit counts these strobes per
antenna, so its counter gives the number of sample cycles with saturation,
not the number of samples.

Reset
-----

The reset clears the pair counter, ``smp_valid``, both strobes and the held
mask. The data
registers are not reset.
