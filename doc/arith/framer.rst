Alignment buffer, framer and packet sequencer
=============================================

These three units hold no arithmetic beyond index sums. They decide which
derotated samples form each FFT window, when each window leaves, which packet
context it belongs to, and when the detector may look for the next packet.
This section gives every rule exactly, so that you can model the windows, the
tags and the strobes cycle by cycle without reading the RTL.

All indices are the sample indices of the microarchitecture: a 16-bit sample
index ``SIDX_W`` that wraps, and the 15-bit pair index ``PIDX_W`` of the first
sample of a pair. Indices are compared by their wrapping difference taken as
a signed number of the same width. A cycle number ``t`` below counts clock
cycles. An input in cycle ``t`` is sampled by the clock edge that ends cycle
``t``, and an output in cycle ``t`` is the value its flop holds during cycle
``t``. ``P`` is the symbol period of a packet, 576 samples when the
context field ``cp_long`` is 0 and 640 when it is 1.

Alignment buffer
----------------

The buffer holds, for every antenna, the last ``ALIGN_DEPTH`` = 1,024 sample
pairs (2,048 samples) of the derotated stream. The capacity check below
derives how much of it a packet needs. The depth is a power of two so that the
RAM address is the low 10 bits of the pair index and no modulo arithmetic is
needed.

Each antenna has a ``ck_ram_1r1w`` of 1,024 words holding one
``ck_derot_pair_t`` (48 bits). The word of antenna 0 is 56 bits wide and also
holds the two NCO versions of the pair in bits 55:48 (bits 51:48 for the
earlier sample, bits 55:52 for the later one), because the versions are the
same for every antenna and fit in the spare width of the RAM macros.

Write side
   In every cycle with ``rot_valid`` high, pair ``rot_pidx`` is written at
   address ``rot_pidx[9:0]``. The write progress ``wr_next_pidx`` is
   ``rot_pidx + 1`` of the latest write, registered, so it is valid from the
   cycle after the write. It is 0 after reset. A pair with index ``q`` is
   present in cycle ``t`` when ``wr_next_pidx(t) - q`` is greater than zero.

Read side
   The framer presents ``rd_en`` and ``rd_pidx``. The pair (all antennas and
   both versions) appears on ``rd_data`` and ``rd_ver`` in the next cycle. A
   read of a pair written in the same cycle returns the older contents.

Capacity check
   The framer reports the oldest pair it still needs on ``keep_valid`` and
   ``keep_pidx``. An assertion fails when a write finds ``rot_pidx -
   keep_pidx`` at or above 1,024 while ``keep_valid`` is high, that is when
   the write side would overwrite a pair that the framer has not yet read.
   The framer cuts a packet before that can happen (see the overrun rule
   below), so the assertion never fires.

   While the framer issues a packet, the distance between the write side and
   the next window does not grow, because a window leaves at most once every
   ``P / 2`` cycles while the input delivers at most ``P`` samples in that
   time (see the issue rule below). The distance is therefore largest when the
   LS1 window is first read. After that it grows by one sample with every
   early slip, and by one pair whenever an accepted slip, a decision or the
   cut of the other packet holds a window that was due in the next cycle, because that issue and every
   later one leave a cycle later. Input gaps only shorten it.

   The decision comes 24 cycles after pair ``m_C = floor((p1 + P) / 2) +
   256`` enters or 32 cycles after ``m_S``, whichever is later (see the
   latency of fine timing), and the LS1 window is issued two cycles after the
   decision and read from the cycle after its issue. Without input gaps the
   pair written while pair ``s_0 >> 1`` is read is ``m_C + 27``, with ``s_0 =
   theta1 + floor(d / 2) - backoff``. The distance is largest when ``p1`` lies
   far after ``theta1``, ``d`` is negative and the back-off is large. The
   commit check allows ``p1 - theta1`` up to ``search_len - 1``, ``d`` down
   to ``-tol`` and ``search_len + backoff + tol`` up to ``P``, so the
   distance at the first read is at most ``P + 283`` pairs, which is 923 at
   CP 128 and 859 at CP 64. One accepted case that reaches 923 is CP 128,
   Nc 2, back-off 127, tolerance 0 and search length 513, with ``theta1`` at
   the first position of the search, ``p1`` at its last and ``theta1`` even
   (922 when ``theta1`` is odd). The bound through ``m_S`` is never larger,
   at most 724 pairs. A packet that follows another directly can have its LS1
   window held behind the previous packet's last window by the spacing rule.
   When it starts after the previous packet's last sample, its distance then
   stays several hundred pairs below that of the previous packet's last
   window, because its LS1 window lies more than the short section (1,024
   samples) after that sample. The overrun rule covers any other case.

   The overrun rule lets a window be read up to 1,022 pairs behind the write
   side. Above 923 pairs this leaves 99, of which one is kept for the hold
   that the next packet's decision can cause. A slip of either direction
   costs at most one and a half pairs when it holds an issue and at most
   half a pair when it does not. At CP 128 the buffer therefore absorbs 65
   slips of one packet even if every slip holds an issue (66 when the LS1
   window starts at an even sample), and at CP 64 it absorbs 108. At a
   sampling offset ``r`` a packet at CP 128 slips about once every ``1 / (640
   r)`` symbols. The longest packet (1,023 data symbols) at 40 ppm slips
   about 26 times. It reaches 65 slips above about 99 ppm at CP 128, and 108
   slips above about 183 ppm at CP 64. Only then can the framer cut it, and
   only if its slips hold issues. Whether a slip holds an issue depends on
   the cycle in which the pilot tracker sends it, which the pilot table
   decides. Slips that hold no issue never fill the buffer, because at least
   198 of them would be needed and a packet takes at most 169 at one every
   six windows.

Framer
------

The framer keeps one record for each packet bit. A record becomes active when
a fine-timing decision with ``dec_ok`` set arrives for its packet bit
(``dec_pkt``, driven from the sequencer's ``cur_pkt``). It holds the start
sample ``s`` of the next window, the number of windows already issued ``k``,
the windows still to come, and the pending slip flag. The record of the head
packet is the one being issued. The head moves to the other packet bit when
the head's last window is issued or the head packet is cut (see the overrun
rule), and it is set to ``dec_pkt`` by a decision that arrives while the head
record is inactive.

Decision
   ``dec_valid`` with ``dec_ok`` set in cycle ``d`` sets ``s = dec_start_sidx``
   and ``k = 0`` in the record of ``dec_pkt``, active from cycle ``d + 1``.
   ``dec_valid`` with ``dec_ok`` clear is a sync failure. It changes no record,
   which discards the samples held for the packet, because nothing in the
   buffer is reserved before a decision. A decision for a packet bit whose
   record is still active is a contract violation: it is ignored and flagged
   by an assertion.

Windows of a packet
   A packet has ``num_data + 2`` windows, with ``num_data`` taken from
   ``ctx_slots[pkt]``. Window ``k`` starts at sample ``s_k = dec_start_sidx +
   k * P + n_late - n_early``, where ``n_late`` and ``n_early`` count the
   accepted slip requests of the packet that apply to windows up to ``k``. It
   covers samples ``s_k`` to ``s_k + 511`` and needs pairs ``s_k >> 1`` to
   ``(s_k + 511) >> 1``.

Issue rule
   Window ``k`` of the head packet is issued in the first cycle ``I`` in which
   all of the following hold:

   #. the head record is active (``I`` is at least ``d + 1``),
   #. the last pair of the window was present in cycle ``I - 1``, that is
      ``wr_next_pidx(I - 1) - ((s_k + 511) >> 1)`` is greater than zero. A
      pair written in cycle ``w`` therefore allows ``I = w + 2`` at the
      earliest,
   #. ``I`` is at least ``I_prev + P_prev / 2``, where ``I_prev`` is the issue
      cycle of the previous window of any packet and ``P_prev`` the period of
      that window's packet. After reset there is no previous window,
   #. no decision with ``dec_ok`` set and no accepted slip request arrived,
      and no packet was cut, in cycle ``I - 1``,
   #. ``seq_abort`` is low in cycle ``I``,
   #. the head packet does not overrun in cycle ``I``.

   The spacing rule keeps the cadence of the units below at one window every
   ``P / 2`` cycles or slower, so a backlog after the decision or after an
   input gap never compresses it. The presence rule alone decides the issue
   time when the input lags behind, and a packet followed by input valid held
   low is issued completely, because all of its samples are present.

Window timing
   The window issued in cycle ``I`` reads pairs ``(s_k >> 1) + j`` for ``j``
   from 0 to 256 in cycles ``I + 1 + j``. ``win_valid`` is high for the 256
   cycles ``I + 4`` to ``I + 259``, with ``win_first`` in cycle ``I + 4``.
   The read of pair 256 is used only for an odd start.

Realignment
   In window cycle ``i`` (0 to 255, cycle ``I + 4 + i``) element ``e`` of
   ``win_data[a]`` is sample ``s_k + 2i + e`` of antenna ``a``. For an even
   start this is element ``e`` of pair ``(s_k >> 1) + i``. For an odd start,
   element 0 is element 1 of pair ``(s_k >> 1) + i`` and element 1 is element
   0 of pair ``(s_k >> 1) + i + 1``.

Tag
   ``win_tag`` changes only in the cycle of ``win_first`` and holds for the
   whole window and until the next ``win_first``.

   .. list-table::
      :header-rows: 1
      :widths: 20 80

      * - Field
        - Value for window ``k`` of packet ``pkt``
      * - ``pkt``
        - the packet bit of the record
      * - ``kind``
        - ``CK_KIND_LS1`` for ``k = 0``, ``CK_KIND_LS2`` for ``k = 1``,
          ``CK_KIND_DATA`` otherwise
      * - ``index``
        - ``k - 2`` for data windows, 0 for LS1 and LS2
      * - ``last``
        - 1 for ``k = num_data + 1``, the packet's final window (the final
          data symbol when ``num_data`` is at least 1)
      * - ``slip``
        - 1 when an accepted slip request moves this window first
          (``slip_ack_win`` was ``k``)
      * - ``nco_ver``
        - the NCO version of sample ``s_k``, element ``s_k[0]`` of the
          versions of pair ``s_k >> 1``

End of packet
   ``pkt_done`` is high with ``pkt_done_pkt`` in cycle ``I + 260`` of every
   window whose tag has ``last`` set, the cycle after its last ``win_valid``.
   A packet that is cut never issues that window and gets no ``pkt_done``.

Slip requests
   A request ``slip_valid`` with ``slip_req`` (``pkt``, ``late``) and
   ``slip_win`` in cycle ``t`` was measured on window ``slip_win`` of its
   packet and moves window ``T = slip_win + 6``. At the top level
   ``slip_win`` is ``2 + index`` of the ``trk_tag`` that the pilot tracker
   presents with ``trk_valid`` in the same cycle. The request is accepted when
   the record of ``slip_req.pkt`` is active in cycle ``t``, that packet does
   not overrun in cycle ``t``, and ``T`` is at most ``num_data + 1``.
   Otherwise it is discarded, which covers requests whose window lies beyond
   the packet's last window and requests before the decision. An accepted request moves window ``T`` of its packet, and with
   it every later window, one sample later when ``late`` is 1 and one sample
   earlier when it is 0. The framer answers every accepted request with
   ``slip_ack``, ``slip_ack_req`` and ``slip_ack_win = T`` in cycle ``t + 1``.
   The derotator moves its window grid by the same answer.

   The window that a slip moves depends only on the window it was measured
   on, so input gaps never change it. Six windows are enough for every gap
   pattern and every setting the commit check allows. The request arrives at
   most 640 cycles after window ``slip_win`` was issued. By then the framer
   has issued at most two more windows, since it spaces them by ``P / 2``
   cycles, and the input has run at most ``P + CP / 2 + 936`` pairs past the
   first pair of window ``slip_win``. Window ``T`` therefore has not been
   issued and its first pair lies at least 180 pairs ahead of the input,
   so the derotator has not passed its start. An assertion checks that
   window ``T`` has not been issued when the request is accepted.

   The pilot tracker sends a new slip only from a symbol that carries the
   previous one, which is window ``T`` or later, so at most one accepted slip
   of a packet waits for its window. A second accepted slip while one waits
   is a contract violation, flagged by an assertion, and its effect is not
   specified.

Abort
   ``seq_abort`` in cycle ``t`` deactivates both records and clears their slip
   flags. No window is issued in cycle ``t`` or later. A slip request in cycle
   ``t`` is discarded, so it gets no ``slip_ack`` in cycle ``t + 1`` and moves
   no window of any packet. No packet overruns in cycle ``t``, so the abort
   takes precedence over a cut in the same cycle. A window already issued
   completes its 256 cycles and its ``pkt_done``, so the FFT always receives
   whole windows.

Overrun
   The lead of an active record in a cycle is ``wr_next_pidx - (h >> 1)``,
   taken as a signed 15-bit number, where ``h`` is the start that the record
   holds for its next window in that cycle. ``h`` is ``dec_start_sidx`` from
   the cycle after the decision and grows by the packet's ``P`` at the end of
   each cycle in which a window of the packet is issued. An accepted slip
   moves ``h`` by its sample at the end of the cycle after the later of its
   acceptance and the issue of window ``T - 1``, so ``h`` equals ``s_k`` of
   the next window ``k`` from then on. Packet ``p`` overruns in cycle ``t``
   when all of the following hold:

   #. the record of ``p`` is active in cycles ``t - 1`` and ``t``,
   #. no window of ``p`` was issued in cycle ``t - 1``,
   #. the lead of ``p`` in cycle ``t - 1`` was 1,021 or more,
   #. ``seq_abort`` is low in cycle ``t``.

   The framer then cuts the packet. It issues no window of ``p`` in cycle
   ``t`` or later and discards a slip request for ``p`` in cycle ``t``, which
   gets no ``slip_ack``. At the end of cycle ``t`` the record of ``p`` becomes
   inactive and its waiting slip is cleared. If ``p`` is the head, the head
   moves to the other packet bit. The record of the other packet bit is not
   affected, so a packet whose decision arrived while ``p`` was still being
   issued is issued as usual, and so is a later one. The cut holds every
   issue in cycle ``t + 1`` (issue rule 4), so the other packet's next window
   leaves in cycle ``t + 2`` at the earliest. A window of ``p`` already
   issued completes its 256 cycles.

   In cycle ``t + 1`` the framer strobes ``cut[p]`` and holds in
   ``cut_data[p]`` the number of data windows of ``p`` that it issued, which
   is ``k - 2`` after ``k`` windows, or 0 when ``k`` is at most 2. Both
   packets can be cut in the same cycle.

   The lead of a record grows by at most two pairs a cycle, one for a write
   and one for an early slip that moves its start. A packet is therefore cut
   while its lead is at most 1,023, before the write side reaches any pair
   it still needs. A window is issued only while its lead was at most 1,020
   in the cycle before, so it is read at most 1,022 pairs behind the write
   side, or 1,023 when a slip moved its start in the cycle before its issue.
   Without input gaps a packet is never cut while each of its windows would
   be read at most 1,022 pairs behind the write side.

   A decision must arrive while its LS1 window's first pair is less than
   1,021 pairs behind the write side, that is ``wr_next_pidx -
   (dec_start_sidx >> 1)`` below 1,021 in the decision cycle. With the
   decision latency of fine timing and the commit check it is at most 920.
   An assertion checks this, and a further assertion checks that the write
   side never passes a pair that an active record or the window being read
   still needs.

Cut packets below the framer
   The windows of a cut packet that were issued run through the units below
   as usual, and ``ck_cut_end`` at the top level then ends the packet at the
   symbol buffer. For each packet bit it counts the data symbols that the
   equalizer delivers, that is the beats with ``last`` set, from 0 at the
   packet's beat with ``pkt_first``. After ``cut[p]`` with ``cut_data[p]`` of ``n``
   above 0, it holds the symbol buffer's ``enable`` input low for one cycle,
   the cycle after the equalizer's beat that ends the packet's ``n``-th data
   symbol. The symbol buffer then ends the packet under its early-end rule:
   that beat is its newest committed beat and still in the buffer, so it is
   marked as the early end. If the symbol buffer has already dropped the
   packet, it has no packet open in that cycle and nothing changes. After
   ``cut[p]`` with ``cut_data[p]`` of 0, no beat of the packet reaches the
   stream, and the top level reports the lost early-end mark
   (``EARLY_END_LOST``) with the cut. A pending end is forgotten on
   ``seq_abort``, also in the cycle of the strobe, and on reset, because the
   symbol buffer closes the packet itself when enable is cleared.

   The cut comes within about ``P / 2`` cycles of the issue of the packet's
   last issued window, which is far earlier than the equalizer delivers that
   window's last beat. The equalizer leaves a gap of at least 80 cycles
   between the passes of two symbols, so no beat arrives in the cycle in
   which the symbol buffer's enable is held low. Assertions check both.

Drain after a disable
   The top level counts ``DRAIN_CYCLES`` cycles from the first cycle in which
   ENABLE is low after it was high. The interface specification, section
   Enable, gives the length and the cycles. While the drain lasts, the
   sequencer's ``enable`` input is held low, the symbol buffer's ``enable``
   input is held low, the equalizer's beats are hidden from ``ck_cut_end``,
   and the status events of FFT_OVF, the block exponent, the residual
   frequency and the smoothing set are dropped. The derotator drops its
   pending correction and slip at ``seq_abort``, so no later correction or
   slip of the aborted packets is accepted. Each such fall of ENABLE restarts
   the count.

   The framer issues its last window in ``w + 1`` at the latest, and the
   window's first pair reaches the FFT four cycles later. The FFT's outputs
   end 302 + 256 cycles after that first pair, ``sym_ready`` follows 2 cycles
   later, and the equalizer's last beat comes at most 308 cycles after
   ``sym_ready``. The units are therefore empty about 870 cycles after the
   disable, well inside the drain. An assertion checks that, from the end of a
   drain to the next ``win_first``, none of ``fft_valid``, ``sym_ready``,
   ``pil_valid``, ``chest_done``, ``pilh_valid``, ``corr_valid``,
   ``trk_valid``, ``slip_valid`` and the equalizer's ``beat_valid`` is high.

Packet sequencer
----------------

``ck_rx_ctrl`` follows one packet at a time through search, acquisition,
fine search and run. The document Packet sequence describes the states and
the events that move between them. The rules that a model needs are these.

Packet bit and contexts
   The sequencer keeps ``fill_pkt``, the bit that the next detected packet
   receives, 0 after reset. At every trigger that it takes, in search or after
   a false trigger in one pair in acquisition, ``ctx_slots[fill_pkt]`` is
   loaded with ``ctx_next`` and ``cur_pkt`` is set to ``fill_pkt``. A
   decision with ``dec_ok`` set in fine search sets ``fill_pkt`` to the other
   bit. A packet that ends with a false trigger or a sync failure leaves
   ``fill_pkt`` unchanged, so its slot is reused, and the slot of a packet
   whose tail is still being issued is never overwritten.

Antenna mask
   ``ant_mask`` is ``ctx_slots[cur_pkt].ant_mask`` in acquisition, fine
   search and run, and ``ctx_next.ant_mask`` in idle and search. At a
   re-arm the input stage keeps the previous mask up to the pair before
   ``rearm_pidx + 2`` and takes the new one from that pair on, whatever the
   input gaps. The detector's first windows after a re-arm can therefore
   hold samples taken under the previous packet's mask.

Re-arm index
   In run, the sequencer tracks the input stream ``smp_valid``,
   ``smp_pidx``. It re-arms the detector when the last sample of the packet
   has entered, which is sample ``R - 1`` with ``R = dec_start_sidx +
   backoff + 512 + (num_data + 1) * P + n_late - n_early``, the first sample
   after the body of the last data symbol (``backoff`` from the packet's
   context). Because a packet can be longer than the index space, ``R`` is
   reached by stepping a bound from ``dec_start_sidx + backoff + 512`` one
   period at a time, ``num_data + 1`` times, each
   step taken in a cycle in which the input has passed the bound. The input
   has passed a bound ``b`` in cycle ``u`` when ``2 * (m + 1) - b`` is not
   negative for the pair ``m`` of the latest sample cycle before ``u``.
   ``rearm`` is high two cycles after the sample cycle whose pair holds sample
   ``R - 1``. When the decision arrives after the input has already passed
   some bounds, each of them takes one cycle, so ``rearm`` comes at most
   ``num_data + 3`` cycles after the decision. The slips counted in ``R`` are
   those the framer acknowledged (``slip_ack`` for ``cur_pkt``) at least one
   cycle before the final bound is passed. Every accepted slip is
   acknowledged before the input reaches the window it moves, which lies
   before ``R``, so ``R`` counts every accepted slip of the packet.
   ``rearm`` carries ``rearm_pidx``, the pair at which the detector resumes
   its search, so that input gaps before the re-arm change nothing. The
   packet sequence document gives the resume pair for a packet end and for
   a sync failure.

Strobes
   Every strobe of the sequencer other than the gain strobes is registered
   and high in the cycle after the event that causes it.

   .. list-table::
      :header-rows: 1
      :widths: 50 50

      * - Event in cycle ``t``
        - Strobes in cycle ``t + 1``
      * - ``trigger`` in search, or ``trigger`` with ``false_trig`` in
          acquisition, enable high
        - ``stat_detect``
      * - ``false_trig`` in search with ``trigger``, or in acquisition,
          enable high
        - ``stat_false_trig``
      * - ``dec_valid`` with ``dec_ok`` clear in fine search, enable high
        - ``stat_sync_fail``, ``rearm``
      * - final bound passed in run, enable high
        - ``rearm``
      * - enable low in any state but idle
        - ``seq_abort``

   In acquisition, ``trigger`` with ``false_trig`` is a false trigger
   followed by a new trigger in one pair. The state stays acquisition. In
   search, the pair is a trigger followed by its own false trigger, and the
   state stays search.

Gain strobes
   The sequencer keeps the port level ``G``, set while the gain is frozen at
   the ports and 0 after reset. With the state ``S`` and the detector's
   ``trigger`` and ``false_trig`` of the same cycle, the strobes are
   combinational.

   .. list-table::
      :header-rows: 1
      :widths: 20 80

      * - Strobe
        - High when
      * - ``agc_freeze``
        - ``S`` is search, ``trigger`` is high and ``G`` is clear
      * - ``agc_release``
        - ``S`` is acquisition with ``false_trig`` high and ``trigger`` low,
          or ``G`` is set and ``S`` is idle, or ``G`` is set and ``S`` is
          search with ``trigger`` low

   ``G`` is set by ``agc_freeze`` and cleared by ``agc_release``. It is set in
   every cycle of acquisition, fine search and run. The rule does not read
   enable. ``trig_sample``, bit 0 of the detector's ``trig_sidx``, is read
   only by assertions. They check that ``trigger`` with ``false_trig`` comes
   with ``trig_sample`` clear in search and set in acquisition, that
   ``trigger`` comes only in search and acquisition, and that the strobes
   alternate.

Latencies
---------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - From
     - To
   * - issue cycle ``I``
     - ``win_first`` in ``I + 4``
   * - write of a window's last pair in cycle ``w``
     - issue no earlier than ``w + 2``
   * - decision in cycle ``d``
     - issue no earlier than ``d + 2``
   * - accepted slip in cycle ``t``
     - ``slip_ack`` in ``t + 1``, next issue no earlier than ``t + 2``
   * - last window issued in cycle ``I``
     - ``pkt_done`` in ``I + 260``
   * - lead of 1,021 or more in cycle ``t - 1``
     - packet cut in ``t``, ``cut`` in ``t + 1``
   * - sample cycle carrying sample ``R - 1``
     - ``rearm`` and ``agc_release`` two cycles later

Ports
-----

.. list-table:: ``ck_align_buffer``
   :header-rows: 1
   :widths: 24 8 68

   * - Port
     - Dir
     - Meaning
   * - ``rot_valid``, ``rot_pidx``, ``rot_data[a]``, ``rot_ver[1:0]``
     - in
     - derotated pair stream, written at the pair index
   * - ``rd_en``, ``rd_pidx``
     - in
     - read request from the framer
   * - ``rd_data[a]``, ``rd_ver[1:0]``
     - out
     - pair read, one cycle after ``rd_en``
   * - ``wr_next_pidx``
     - out
     - one past the latest pair written
   * - ``keep_valid``, ``keep_pidx``
     - in
     - oldest pair the framer still needs, for the capacity assertion

.. list-table:: ``ck_framer``
   :header-rows: 1
   :widths: 24 8 68

   * - Port
     - Dir
     - Meaning
   * - ``ctx_slots``
     - in
     - packet contexts (``cp_long``, ``num_data``)
   * - ``dec_valid``, ``dec_ok``, ``dec_pkt``, ``dec_start_sidx``
     - in
     - fine-timing decision and the packet bit it belongs to
   * - ``slip_valid``, ``slip_req``, ``slip_win``
     - in
     - slip request (``ck_slip_req_t``) and the number of the window it was
       measured on (11 bits)
   * - ``slip_ack``, ``slip_ack_req``, ``slip_ack_win``
     - out
     - accepted slip request and the number of the first window it moves,
       to the sequencer and the derotator
   * - ``seq_abort``
     - in
     - drop every packet not yet issued
   * - ``buf_*``
     - both
     - alignment buffer read side, progress and keep pointer
   * - ``win_valid``, ``win_first``, ``win_data[a]``, ``win_tag``
     - out
     - FFT windows
   * - ``pkt_done``, ``pkt_done_pkt``
     - out
     - the packet's last window has been delivered
   * - ``cut[1:0]``, ``cut_data[1:0]``
     - out
     - strobe for each packet bit whose packet was cut, and the number of
       its data windows issued (10 bits each)

.. list-table:: ``ck_cut_end``
   :header-rows: 1
   :widths: 24 8 68

   * - Port
     - Dir
     - Meaning
   * - ``seq_abort``
     - in
     - forget every pending end
   * - ``cut[1:0]``, ``cut_data[1:0]``
     - in
     - cut packets from the framer
   * - ``beat_valid``, ``beat_first``, ``beat_last``, ``beat_pkt``
     - in
     - the equalizer's beat, its ``pkt_first`` and ``last`` flags and its
       packet bit
   * - ``end_now``
     - out
     - hold the symbol buffer's ``enable`` low in this cycle
   * - ``lost[1:0]``
     - out
     - a cut packet left no beat to mark, to ``EARLY_END_LOST``

.. list-table:: ``ck_rx_ctrl``
   :header-rows: 1
   :widths: 24 8 68

   * - Port
     - Dir
     - Meaning
   * - ``enable``, ``ctx_next``
     - in
     - accepted enable and committed packet settings
   * - ``smp_valid``, ``smp_pidx``
     - in
     - input stream position
   * - ``trigger``, ``false_trig``, ``fall_valid``
     - in
     - detector events
   * - ``trig_sample``
     - in
     - sample of the pair that carries the trigger, for the assertions
   * - ``dec_valid``, ``dec_ok``, ``dec_start_sidx``
     - in
     - fine-timing decision
   * - ``slip_ack``, ``slip_ack_req``
     - in
     - accepted slips from the framer
   * - ``ctx_slots``, ``cur_pkt``
     - out
     - packet contexts and the bit of the packet being acquired or run
   * - ``arm``, ``rearm``
     - out
     - detector enable (level) and restart after a packet (strobe)
   * - ``seq_abort``
     - out
     - enable cleared, to fine timing and the framer
   * - ``agc_freeze``, ``agc_release``
     - out
     - gain strobes, passed to the block's ports
   * - ``ant_mask``
     - out
     - active antenna mask for the input stage
   * - ``stat_state``, ``stat_detect``, ``stat_false_trig``,
       ``stat_sync_fail``
     - out
     - sequencer state and counter strobes
