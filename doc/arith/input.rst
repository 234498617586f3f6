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

Let ``M`` be the registered ``ant_mask``. A cycle is a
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

The reset clears the pair counter, ``smp_valid`` and both strobes. The data
registers are not reset.
