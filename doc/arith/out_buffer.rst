Symbol buffer
=============

The symbol buffer (``ck_out_buffer``) takes the equalizer's beats and drives
the AXI4-Stream master port. It stores up to 384 beats (two symbols) in a
``ck_ram_1r1w`` of 384 words and presents a symbol only once all 192 of its
beats are stored, so the stream carries whole symbols only. Beats are
admitted one at a time, so a symbol can start to fill the space that the
stream frees while the previous symbol is still leaving.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 20 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1 each
     - Clock and active-low asynchronous reset
   * - ``enable``
     - in
     - 1
     - Receiver enable, a level
   * - ``beat_valid``
     - in
     - 1
     - A beat arrives this cycle
   * - ``beat``
     - in
     - ``beat_t`` (``ck_axis_beat_t``)
     - Data of both lanes, ``last`` (192nd beat of a symbol), ``user.pkt_first``
       and ``user.pkt_last``. ``user.early_end`` is ignored.
   * - ``beat_pkt``
     - in
     - 1
     - Packet bit of the beat, checked by an assertion only
   * - ``m_axis_tvalid``, ``m_axis_tready``
     - out, in
     - 1 each
     - AXI4-Stream handshake
   * - ``m_axis_tdata``
     - out
     - 80
     - ``beat.data``: lane 0 in bits 39:0 as {weight, q, i} with i in bits 15:0
   * - ``m_axis_tlast``
     - out
     - 1
     - Last beat of a symbol
   * - ``m_axis_tuser``
     - out
     - 3
     - Bit 0 first beat of a packet, bit 1 last beat of a packet, bit 2 early end
   * - ``drop``
     - out
     - 1
     - Strobe: a packet was dropped because a beat found the buffer full
   * - ``early_end_lost``
     - out
     - 1
     - Strobe: a packet ended early and no beat could carry the early-end mark

The parameters are ``CFG`` (``ck_cfg_t``, checked only) and ``beat_t``.

Storage and output stage
------------------------

The buffer is a ring of 384 words, split into two slots of 192 words. Every
symbol starts at the beginning of a slot (word 0 or 192), because symbols
are always 192 beats long and a partial symbol is only ever removed whole.
The write position and the slot of the symbol being written are reset to
word 0.

Two counters describe the ring. ``held`` counts the words that hold a beat
not yet fetched by the output stage, committed or not. ``visible`` counts
the committed beats not yet fetched. Both are 0 after reset.

The output stage is a queue of two registers. The head register drives the
port, and ``m_axis_tvalid`` is high whenever it holds a beat. In a cycle in
which ``visible`` is above 0 and the queue plus the fetch in flight, less
the beat that leaves this cycle, hold fewer than two beats, the oldest
visible beat is fetched: its word is read from the RAM and it enters the
queue at the end of the following cycle. ``held`` and ``visible`` drop by
one at the end of the fetch cycle. A beat leaves when ``m_axis_tvalid`` and
``m_axis_tready`` are both high, and the payload of the head register
changes only when its beat leaves or while ``m_axis_tvalid`` is low. With
``m_axis_tready`` held high, the stage passes one beat per cycle. When the
queue is empty, the first beat of a symbol appears on the port two cycles
after the symbol becomes visible, which is three cycles after its 192nd
beat arrives.

Admission
---------

A packet starts at a beat with ``user.pkt_first`` while ``enable`` is high
and no packet is open. The buffer then admits the packet's beats one at a
time, in the cycle they arrive. A beat is admitted if ``held`` is below 384
at the start of its cycle. The space that a fetch frees in the same cycle is
not counted. An admitted beat is written at the write position. When it is
the 192nd beat of its symbol, the symbol is committed at the end of that
cycle: ``visible`` grows by 192 and the symbol can be fetched from the next
cycle on, and the write position moves to the next slot. The packet closes
when its beat with ``user.pkt_last`` is admitted.

Beats that arrive while no packet is open, other than a packet's first beat,
are ignored. So are all beats while ``enable`` is low.

Drop
----

If a beat finds ``held`` at 384, the packet is dropped:

1. The partial symbol is removed. ``held`` drops by the number of its beats
   already written, and the write position returns to the start of its slot.
   The partial symbol was never visible.
2. ``drop`` is high for one cycle, the cycle after the beat that found the
   buffer full.
3. The packet ends early (below).
4. The packet is closed, so the rest of its beats are ignored. The next
   packet is received normally from its first beat.

A packet's first beat can itself find the buffer full. That packet is
dropped in the same way, with nothing to remove.

Early end
---------

A packet ends early when it is dropped, or when ``enable`` is low while the
packet is open. Clearing ``enable`` stops admission in the same cycle,
removes the partial symbol as in a drop (without the ``drop`` strobe) and
closes the packet. Committed beats stay in the buffer and are still
delivered.

When a packet ends early, the newest committed beat is marked as its early
end (``m_axis_tuser`` bit 2) if both of the following hold:

* it belongs to the packet being ended, that is, at least one symbol of that
  packet has been committed, and
* it has not been presented, that is, ``m_axis_tvalid`` has never been high
  with it. It is then still in the RAM, in flight from the RAM, or in the
  second register of the output queue.

Otherwise nothing on the stream changes and ``early_end_lost`` is high for
one cycle, the cycle after the packet ended. This includes a packet of which no symbol was committed. A
packet whose ``pkt_last`` beat was admitted is complete and closed, so it is
never marked. The newest committed beat is always the last beat of a symbol,
so a marked beat also carries ``m_axis_tlast``.

On a drop the mark always lands when the packet has a committed symbol: the
ring is full and the partial symbol holds fewer than 192 beats, so more than
192 committed beats are still unfetched, and the newest of them has not
reached the output queue.

Stall bound
-----------

Symbol k reaches the buffer as 192 beats, beat j at cycle kT + L + a(j),
where T = P/2 is the symbol period in cycles (288 at CP 64, 320 at CP 128),
L is the equalizer's latency from its symbol grid to the pass, and
0 <= a(0) < a(1) < ... < a(191) <= 200 give the beat positions inside the
equalizer's pass of 201 cycles. Symbols may be further apart than T, which
only helps. After a period in which it accepted every beat, the stream may
hold ``m_axis_tready`` low for D cycles, starting in the cycle in which
symbol k becomes visible, and accept every cycle afterwards. No packet is
dropped if

   D <= 2T - 2 - (a(191) - a(2))

The queue takes two beats of symbol k, 190 stay in the ring, symbol k+1 adds
192, and symbol k+2 finds two free words. Its beat j (j >= 2) needs j - 1
fetches to have freed words before it arrives, and fetching resumes in the
first cycle of ``m_axis_tready``. The latency L appears on both sides and
cancels. A stall that starts in any other cycle must be two cycles shorter,
which gives the bound for a stall from any start in the interface
specification, section Output stall bound.

Because a(191) - a(2) is at most 198 for any pilot table, the buffer absorbs
at least the following stalls from the cycle in which a symbol becomes
visible. With a pilot table that puts all nine empty cycles of the pass
between beat 2 and beat 191, these are also the exact limits, and one cycle
more drops the packet.

.. list-table::
   :header-rows: 1

   * - CP
     - T (cycles)
     - Longest stall from a symbol becoming visible
   * - 64
     - 288
     - 376 cycles
   * - 128
     - 320
     - 440 cycles

Reset
-----

Reset empties the buffer, closes any packet and clears the queue, so
``m_axis_tvalid`` is low during reset and in the first cycle after it. A
beat in the first cycle after reset is admitted under the rules above.

Assertions
----------

The module checks, with concurrent assertions, that the payload and
``m_axis_tvalid`` hold while ``m_axis_tvalid`` is high and
``m_axis_tready`` low, that ``held`` never exceeds 384 and ``visible`` never
exceeds ``held``, that a beat with ``last`` set is the 192nd of its symbol
and a ``pkt_last`` beat carries ``last``, that ``pkt_first`` arrives only
while no packet is open, and that the beats of one packet carry one packet
bit.

Verification
------------

``make test-out-buffer`` drives packets of random length and random beat
gaps with random ``m_axis_tready`` and compares every transfer, the
``drop`` strobes and the ``early_end_lost`` strobes with a Python model of
the rules above. Directed cases cover stalls at the bound and one cycle past
it at both CP values, a drop with rollback followed by a clean packet, a
complete packet at a full buffer (not marked), an early end whose newest
committed beat is already presented (not changed), an early end whose beat
waits in the queue's second register (marked), enable cleared mid-packet,
reset in mid-traffic, and a transfer in the first cycle after reset. The
whole suite runs twice, the second time from a random initial state of the
buffer.
