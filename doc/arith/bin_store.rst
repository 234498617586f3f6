Bin store
=========

The bin store (``ck_bin_store``) keeps the FFT output of the last two symbols
of every antenna, so that the channel estimator and the equalizer can read
bins in natural order while the FFT delivers them in bit-reversed order. It
changes no value. Every bin leaves exactly as the FFT wrote it.

Memory organization
-------------------

Every antenna has two symbol slots. A slot holds the 512 bins of one symbol
in two banks of 256 words of 32 bits (16-bit I in the low half, 16-bit Q in
the high half). Bin ``n`` (0 to 511) is placed as follows.

.. list-table::
   :header-rows: 1

   * - Item
     - Rule
   * - Bank
     - ``n[0] XOR n[8]``
   * - Word address inside the bank
     - ``n[8:1]``

The FFT pair (``k``, ``k+256``) differs in bit 8 only and the natural pair
(``2m``, ``2m+1``) differs in bit 0 only, so both pairs always fall in
different banks and one cycle moves a whole pair. Every bank is a one-port
memory (``ck_ram_1p``, 256 x 32), which either writes or reads in a cycle.

Writing
-------

The FFT control signals are common to all antennas, and ``fft_data[a]``
carries the pair of antenna ``a``. ``fft_k`` is the bin number ``k`` (0 to
255) of element 0, and element 1 is bin ``k+256``. The bin store addresses
the banks by ``fft_k`` alone, so it does not depend on the order of the
pairs. The FFT delivers them in bit-reversed order.

The writer fills one slot per symbol and alternates between slot 0 and
slot 1, starting with slot 0 after reset. A symbol is the 256 cycles of
``fft_valid`` from ``fft_first`` to ``fft_last``. The slot changes after the
cycle with ``fft_last``. The tag, the block exponent and the overflow flag are
sampled with ``fft_last``.

``sym_ready`` is asserted for one cycle, two cycles after the input cycle
that carries ``fft_last``. It comes with ``sym_slot`` (the slot just
written), ``sym_tag``, ``sym_exp`` and ``sym_ovf``. A read request in the
same cycle as ``sym_ready`` already returns the new symbol.

Reading
-------

The two read ports (``ce_rd_*`` for the channel estimator, ``eq_rd_*`` for
the equalizer) behave identically. A request in cycle ``t`` with slot ``s``
and pair number ``m`` returns ``rd_data[a][0]`` = bin ``2m`` and
``rd_data[a][1]`` = bin ``2m+1`` of every antenna in cycle ``t+2``. The data
outputs hold their value until the next request of the same port.

The ports have no arbitration. The cadence of the receiver keeps the users
apart, and assertions check it:

* A read port never reads the slot that the writer is filling in the same
  cycle. A slot is written during its symbol's 256 output cycles and can be
  read from ``sym_ready`` until the next-but-one symbol starts writing it.
  With symbols P/2 cycles apart that is 319 cycles at CP 64 and 383 cycles
  at CP 128.
* The two read ports never read the same slot in the same cycle. The channel
  estimator reads only LS1 and LS2 slots and the equalizer only data slots.

If a collision happens anyway, the writer wins and the reader's data is
undefined.

Reset
-----

Reset returns the writer to slot 0, empties the pilot queue and clears every
strobe. The memories keep their contents, but no symbol is reported until a
new one has been written completely. The first FFT pair may arrive in the
first cycle after reset ends.

Pilot copies
------------

A bin ``n`` with ``pilot_mask[n]`` set is copied to the pilot tracker as it
is written. ``pil_index`` is the entry ``j`` of the pilot table with
``pilot_table[j].bin == n``, and ``pil_data[a]`` is the bin of antenna ``a``.
``pil_tag`` is the symbol's tag. Pilots leave one per cycle in write order,
element 0 before element 1 when both bins of an FFT pair are pilots, through
a 16-entry queue. A pilot leaves at the earliest four cycles after the input
cycle that carried it. Every pilot of a symbol has left within 17 cycles
after the symbol's ``sym_ready``.

The pilot mask and the pilot table must agree (every masked bin appears in
exactly one table entry). An assertion checks it. The register unit builds
both from the same writes.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 20 10 20 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``fft_valid``
     - in
     - logic
     - A bin pair is present
   * - ``fft_first``, ``fft_last``
     - in
     - logic
     - First and last pair of a symbol
   * - ``fft_k``
     - in
     - ``PAIR_IDX_W`` bits
     - Bin number of element 0
   * - ``fft_data[a]``
     - in
     - ``ck_bin_pair_t``
     - Bins ``k`` and ``k+256`` of antenna ``a``
   * - ``fft_tag``
     - in
     - ``ck_tag_t``
     - Window tag, held for the symbol
   * - ``fft_exp``
     - in
     - ``EXP_W`` bits
     - Block exponent, sampled with ``fft_last``
   * - ``fft_ovf``
     - in
     - logic
     - Overflow of the symbol (any antenna), sampled with ``fft_last``
   * - ``pilot_mask``, ``pilot_table``
     - in
     - ``ck_pilot_mask_t``, ``ck_pilot_table_t``
     - Pilot positions from the register unit
   * - ``sym_ready``
     - out
     - logic
     - A symbol is complete
   * - ``sym_slot``, ``sym_tag``, ``sym_exp``, ``sym_ovf``
     - out
     - 1 bit, ``ck_tag_t``, ``EXP_W`` bits, 1 bit
     - Slot, tag, block exponent and overflow of that symbol
   * - ``pil_valid``
     - out
     - logic
     - A pilot bin is present
   * - ``pil_index``, ``pil_data[a]``, ``pil_tag``
     - out
     - ``PILOT_IDX_W`` bits, ``ck_bin_t``, ``ck_tag_t``
     - Pilot table entry, its bin per antenna, the symbol's tag
   * - ``ce_rd_en``, ``ce_rd_slot``, ``ce_rd_pair``
     - in
     - logic, 1 bit, ``PAIR_IDX_W`` bits
     - Channel estimator read request
   * - ``ce_rd_data[a]``
     - out
     - ``ck_bin_pair_t``
     - Bins ``2m`` and ``2m+1``, two cycles after the request
   * - ``eq_rd_en``, ``eq_rd_slot``, ``eq_rd_pair``, ``eq_rd_data[a]``
     - in, out
     - as above
     - Equalizer read port
