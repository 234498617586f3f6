Interface specification
=======================

``ck_ofdm_rx`` receives OFDM packets from one antenna (small build) or four
antennas (large build) and streams equalized data subcarriers with a
reliability weight. It has one clock, one active-low asynchronous reset, one
sample input per antenna, an AXI4-Stream master for the subcarriers, an APB4
slave for configuration and status, two strobes to the front end's gain
control and one level interrupt. Everything you can observe at these ports is
specified here. The arithmetic that decides the values of the output is in
the arithmetic specification (``doc/arithmetic.rst``).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Block clock, 575 MHz.
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low. Its deassertion must be synchronous
       to ``clk``.
   * - ``ant_valid[a]``
     - in
     - 1 each
     - Antenna ``a`` carries a pair of samples this cycle.
   * - ``ant_data[a]``
     - in
     - 48 each
     - Two complex samples (``ck_sample_pair_t``). Bits 11:0 are the I part
       and bits 23:12 the Q part of the earlier sample, bits 35:24 and 47:36
       those of the later sample, each two's complement.
   * - ``m_axis_tvalid``
     - out
     - 1
     - AXI4-Stream valid.
   * - ``m_axis_tready``
     - in
     - 1
     - AXI4-Stream ready.
   * - ``m_axis_tdata``
     - out
     - 80
     - Two subcarrier lanes, lane 0 in bits 39:0 and lane 1 in bits 79:40.
       Each lane holds I in bits 15:0, Q in bits 31:16 and the weight in
       bits 39:32.
   * - ``m_axis_tlast``
     - out
     - 1
     - Last beat of a symbol.
   * - ``m_axis_tuser``
     - out
     - 3
     - Bit 0 first beat of a packet, bit 1 last beat of a packet, bit 2 early
       end of a packet.
   * - ``psel``, ``penable``, ``pwrite``, ``paddr[11:0]``, ``pwdata[31:0]``,
       ``pstrb[3:0]``, ``pprot[2:0]``
     - in
     -
     - APB4 request (``ck_apb_req_t``).
   * - ``pready``, ``prdata[31:0]``, ``pslverr``
     - out
     -
     - APB4 response (``ck_apb_rsp_t``).
   * - ``agc_freeze``
     - out
     - 1
     - One-cycle strobe: hold the front end's gain.
   * - ``agc_release``
     - out
     - 1
     - One-cycle strobe: the gain may adapt again.
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any enabled sticky status bit is set.

The number of antennas ``A`` is 1 in the small build and 4 in the large
build. The antenna ports are arrays of ``A`` elements.

Sample input
------------

The input has no backpressure. A cycle is a sample cycle when the receiver is
enabled and ``ant_valid`` is high for every antenna in the active antenna
mask. When the valids of the active antennas disagree, the cycle is not a
sample cycle, the valid-mismatch counter counts it and the sticky
``VALID_MISMATCH`` status bit is set. Disagreement is counted only while the
receiver is enabled, so neither the counter nor ``VALID_MISMATCH`` moves while
``ENABLE`` is clear. Only sample cycles advance the detector, the derotator's
phase and the alignment buffer's write side. Everything from the framer on is
paced by the framer, so a packet drains completely even when the input stops
after its last sample.

Gaps in the input stretch time and change no output value. Every rule that
decides a result counts samples, not clock cycles. The derotator turns the
packet from the pair that lies a fixed number of pairs after the end of the
detector's accumulation, an NCO correction or a window slip takes effect a
fixed number of windows after the window it was measured on, and fine timing
decides a late opening and a window that starts before the derotator's origin
by comparing pair indices. The arithmetic specification gives each rule
exactly in the sections on the derotator, fine timing and the framer. The
same samples therefore give the same output whatever the pattern of gaps, and
only the cycles in which the output appears change.

Because a correction measured on LS2 (window 1) lands at window 7, the first
data symbol that the channel estimator's frequency correction reaches is data
symbol 5. A packet with five or fewer data symbols is received without it,
and the pilot tracker's own corrections and slips start later still.

A sample whose I or Q part is -2048 or +2047 is saturated. Each antenna's
saturation counter counts sample cycles in which at least one of its two
samples is saturated.

An antenna that is cleared in the active mask is removed from every sum
(detection, timing energy, channel estimation and combining). Its samples are
replaced by zero at the input, ahead of the saturation test, so its saturation
counter does not count while the antenna is cleared in the active mask. The
active mask is the packet's own from its trigger until the detector is
re-armed. The committed mask then takes over at the second pair after the one
at which the detector resumes its search, so input gaps around the re-arm
never move the switch.

Air interface
-------------

A packet is a short section of 16 repeats of a 64-sample short sequence, a
long section LS1 = CP + L and LS2 = CP - L, where L is the 512-sample long
sequence, and then the packet's data symbols, each CP + 512 samples. CP is 64
or 128 samples, chosen for each packet by the ``CP_LONG`` field. The symbol
period P is 576 or 640 samples. Bins -200 to -1 and 1 to 200 are used (bin -k
is FFT bin 512 - k). Sixteen of them carry pilots, given by the pilot table.
The other 384 carry data.

Output stream
-------------

Each data symbol leaves as 192 beats, two data subcarriers a beat, in
ascending bin order from bin -200 to bin 200, skipping DC, null bins and
pilots. Lane 0 holds the lower bin. ``m_axis_tlast`` is set on the 192nd beat
of every symbol. ``m_axis_tuser`` bit 0 is set on the first beat of a packet
and bit 1 on the last beat of a packet. LS1 and LS2 produce no output.

The output obeys AXI4-Stream: once ``m_axis_tvalid`` is high, it and every
payload bit hold until ``m_axis_tready`` is high. A symbol is presented only
when all of its 192 beats are in the symbol buffer, so the stream carries
whole symbols only.

Output stall bound
~~~~~~~~~~~~~~~~~~

The symbol buffer holds 384 beats. With the equalizer writing 192 beats every
P/2 cycles, the stream can hold ``m_axis_tready`` low for up to the number of
cycles in the table below, starting at any point, and lose nothing, provided
it then accepts at full rate. The figures hold for every valid pilot table
and any start of the stall. A stall that starts when a symbol becomes visible
can be two cycles longer (376 and 440 cycles), as the symbol buffer's section
of the arithmetic specification derives.

.. list-table::
   :header-rows: 1

   * - CP
     - Longest stall without a drop
   * - 64
     - 374 cycles
   * - 128
     - 438 cycles

A longer stall drops the packet: when a beat finds the buffer full, the
partially written symbol is removed (it was never visible), the rest of the
packet is discarded, the sticky ``DROP`` status bit is set and the drop
counter counts the packet. The next packet is received normally.

Alignment overrun
~~~~~~~~~~~~~~~~~

Derotated samples wait in the alignment buffer until the framer reads their
FFT windows. With the settings that the commit check accepts, the buffer
holds the longest packet (1,023 data symbols) at a sampling offset of 40 ppm
with margin, as the framer section of the arithmetic specification derives.
At a larger sampling offset the window slips can push the windows
of a long packet so far behind the input that the buffer would overwrite
samples of a window not yet read. The framer detects this before any such
sample is overwritten and cuts the packet:

* no further window of the packet is issued, and the units below finish the
  windows already issued,
* every data symbol of those windows is delivered, and the last beat of the
  last one is marked with ``m_axis_tuser`` bit 2 (early end) and carries no
  bit 1,
* the sticky ``ALIGN_OVERRUN`` status bit is set and the alignment overrun
  counter counts the packet.

A packet that is cut before its first data window was issued puts nothing
on the stream, and ``EARLY_END_LOST`` is set as well. If the symbol buffer
has already dropped the packet, the stream shows that drop only and
``ALIGN_OVERRUN`` is still reported. A cut packet does not count as
received (no ``PKT_DONE``), and it sets neither ``DROP`` nor the drop
counter. The packet sequencer is not affected: it re-arms when the cut
packet's last sample has entered, as for any packet, and the next packet is
received normally.

Early end
~~~~~~~~~

When a packet is dropped, or the receiver is disabled in mid-packet, the
newest committed beat is marked with ``m_axis_tuser`` bit 2 (early end) if it
belongs to the packet being ended and has not yet been presented on the
output. Otherwise the stream is left as it is and the event is reported in
status only (``EARLY_END_LOST``). A packet whose last beat was committed is
never marked. A disable ends only a packet whose first beat the symbol buffer
has admitted. A packet with no beat there ends without a mark or a report.

Gain strobes
------------

The packet sequencer drives both strobes. ``agc_freeze`` is strobed when
the detector triggers and the gain is not frozen at the port.
``agc_release`` is strobed when the acquisition that the freeze started
ends: after a false trigger, after a sync failure, when the last sample of a
received packet has entered, and when the receiver is disabled after a freeze
and before the matching release. Freeze and release alternate, starting with
a freeze, and never fall in the same cycle, for every detector setting that
the registers accept.

The detector takes two samples a cycle, so one pair can end one acquisition
and start another. The strobes then follow the acquisitions as below. The
detection and false-trigger counters count every trigger and false trigger
that the sequencer takes, whether or not a strobe shows it.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - In one pair
     - Strobes
   * - A trigger and its own false trigger
     - ``agc_freeze`` in that cycle and ``agc_release`` in the next, unless
       the next pair holds a trigger. The gain then stays frozen for the new
       acquisition and neither strobe is given.
   * - A false trigger and then a new trigger
     - None. The gain stays frozen and the sequencer follows the new
       trigger.

The freeze comes 24 cycles after the pair that holds the trigger, as does
the release after a false trigger. The release after a sync failure, at a
packet's end and on a disable comes one cycle after the event.

Clock and reset
---------------

You assert ``rst_n`` asynchronously and release it synchronously. It can fall
at any time, with or without the clock running, and it must rise between
50 ps and 350 ps after a rising edge of ``clk`` at the port. The block has no
reset synchronizer of its own, so you supply one, clocked by ``clk``. The
layout times the recovery and removal of every register against this window
at the slow and fast corners.

The data ports are timed against the clock as it reaches the block's
registers, the reference edge of logic on the same balanced tree, and not
against the ``clk`` port. Every data input and output has 350 ps of
maximum and 50 ps of minimum external delay against that edge. Drive
strength, input transition and output load were not modelled. If you balance
the chip's tree to the ``clk`` port instead, the block's insertion delay adds
to the hold requirement of every input. Only ``rst_n`` is timed against the
``clk`` port itself, in the window above, so its window does not move with
the block's tree.

While ``rst_n`` is low, ``m_axis_tvalid``, ``agc_freeze``, ``agc_release``,
``irq`` and ``pready`` are low, and the input is ignored. Reset clears every
register to its reset value, every counter and every table, and returns all
units to idle. The first APB access can start in the first cycle after
``rst_n`` rises, and samples are taken from that cycle on when the receiver is
enabled. A receiver leaves reset disabled.

A reset ends a freeze without ``agc_release`` and an open packet without a
mark, so reset the gain control and the stream sink with the receiver, or
treat ``rst_n`` low as a release and as the end of the packet.

Registers
---------

The register map is in ``doc/registers.rst``. It lists every register's
address, fields, access type, reset value and side effects, and the C header
``sw/ck_ofdm_rx_regs.h`` gives the same map to software.

APB4 behaviour
~~~~~~~~~~~~~~

Every access completes with ``pready`` high in its access phase (no wait
states). ``pslverr`` is set for an unmapped address, for a write to a table
while ``ENABLE`` is set or while the receiver drains after ``ENABLE`` is
cleared, and for a write to a read-only register. A
write with ``pslverr`` changes nothing. ``pstrb`` selects the bytes that a
write changes. ``pprot`` is ignored.

Packet settings and commit
~~~~~~~~~~~~~~~~~~~~~~~~~~

The packet settings (CP, data symbol count, antenna mask, FFT schedule, fine
timing, smoothing, tracking and output settings) are written to a staged set.
Writing 1 to ``COMMIT`` checks the staged set as a whole. A valid set becomes
the committed set, which the receiver copies into the packet's context at the
next detection. An invalid set is refused, the sticky ``CFG_ERR`` status bit
is set and the previous committed set stays in force. A write during a packet
therefore never changes that packet, and the settings of one packet always
come from one commit. The checks are listed with the registers. After reset
the committed set holds the reset values of the staged registers.

The detector's settings are used live. A new plateau hold, accumulation
length or fall timeout reaches only the counts that start after it, as the
detector section of the arithmetic specification states.

Enable
~~~~~~

Setting ``ENABLE`` starts the search for packets. Enable is refused (the bit
stays clear and ``CFG_ERR`` is set) when the tables are invalid: a pilot
outside the used band, on DC, or two pilots on one bin. A write to ``CTRL``
acts from the pair presented in the cycle after its access phase, which is
the first pair that the detector searches when you set ``ENABLE`` after reset
or once a drain has ended.

Clearing ``ENABLE`` stops the receiver at once: acquisition ends (with
``agc_release`` if the gain was frozen), uncommitted output is discarded
under the early-end rule, and every unit returns to idle. Beats already
committed in the symbol buffer are still delivered. Let the access phase of
the write that clears ``ENABLE`` be in cycle ``w``. The detector's events
come 24 cycles after their pair is presented, so the events of the pairs
presented in cycles ``w - 22`` to ``w`` are lost. Its events in
cycle ``w + 1`` are not counted, and a trigger in that cycle is strobed and
released in the next.

The windows already issued still pass the FFT, the estimator, the tracker
and the equalizer, which takes at most about 870 cycles. The receiver
therefore drains for 1,024 cycles. In cycles ``w + 1`` to ``w + 1024``,
whatever ``ENABLE`` holds, it does not search, the symbol buffer admits no
beat, no NCO correction or slip is applied, and no result register or status
bit takes anything from those units. ``STATE`` reads idle. A table write
in these cycles completes with ``pslverr`` and changes nothing, because the
units still read the tables. Write the tables from cycle ``w + 1025`` on, or
repeat a refused write until it completes without ``pslverr``. When you set
``ENABLE`` again with a write whose access phase is in cycle ``w'``, the
detector searches from the first pair presented in or after cycle
``max(w' + 1, w + 1024)``, and the symbol buffer admits beats from cycle
``max(w' + 1, w + 1025)``.
Every write that clears a set ``ENABLE`` starts a new drain. Reset ends a
drain.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Event
     - Action
     - Report
   * - Plateau not held, confirm below threshold, or no plateau fall in time
     - ``agc_release``, the detector re-arms at once
     - false-trigger counter
   * - Search opened late, LS1 window starting before the derotator's
       origin, LS1 peak missing, polarity wrong, or too little power one
       period after the LS1 peak
     - ``agc_release``, the held samples are discarded, re-arm
     - sticky ``SYNC_FAIL``, sync-failure counter
   * - A beat finds the symbol buffer full
     - the partial symbol is removed, the rest of the packet discarded, early
       end marked under the rule above
     - sticky ``DROP``, drop counter
   * - The alignment buffer would overwrite a sample of a window not yet
       read
     - the packet is cut, its issued data symbols are delivered and the last
       is marked as the early end
     - sticky ``ALIGN_OVERRUN``, alignment overrun counter
   * - FFT stage saturation
     - saturate and continue
     - sticky ``FFT_OVF``
   * - Input sample at full scale
     - continue
     - saturation counter of the antenna
   * - Enable cleared mid-packet
     - stop at once, discard uncommitted output, early end under the rule
       above, drain for 1,024 cycles
     - receiver returns to idle
   * - Invalid staged set at commit, or invalid tables at enable
     - refused, previous state kept
     - sticky ``CFG_ERR``
   * - A table write while ``ENABLE`` is set or while the receiver drains
       after ``ENABLE`` is cleared
     - refused, the table unchanged
     - ``pslverr``
   * - Slip or NCO correction whose landing window is past the packet's
       last window, or for a packet that has ended
     - discarded
     - none
   * - Valid disagreement between active antennas
     - cycle is not a sample cycle
     - sticky ``VALID_MISMATCH``, mismatch counter

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests in the same cycle
     - Outcome
   * - A commit write and a detection
     - The detection takes the committed set as it was before the commit.
   * - A write-one-to-clear of a status bit and a new event of that bit
     - The bit stays set.
   * - A counter clear and an event of that counter
     - The counter reads 1 afterwards.
   * - A detection and the first cycle in which ``ENABLE`` reads clear
     - The detection is not counted. ``agc_freeze`` is strobed and
       ``agc_release`` follows in the next cycle, and the receiver goes idle.
   * - Two NCO corrections (channel estimator and pilot tracker)
     - Each lands six windows after the window it was measured on. Two that
       land at the same window start change the increment once, by their
       sum.
   * - A slip request and the issue of a window
     - The slip moves the sixth window after the window it was measured on,
       whichever window is being issued.
   * - A slip request and the abort that clearing ``ENABLE`` causes
     - The slip is discarded. The abort deactivates the packet records in
       that cycle, no ``slip_ack`` is given and no window moves.
   * - An alignment overrun and the abort that clearing ``ENABLE`` causes
     - The abort wins. The packet is not cut and nothing is reported. An
       overrun in an earlier cycle is reported, and the stream ends under
       the rule for a disabled receiver.
   * - An alignment overrun and a slip request of the same packet
     - The slip is discarded and gets no ``slip_ack``. A slip of the other
       packet is accepted as usual.
   * - An alignment overrun of one packet while the next packet is acquired
       or already decided
     - Only the overrunning packet is cut. The other is acquired and issued
       as usual. If both packets overrun in the same cycle, both are cut,
       and ``ALIGN_OVERRUN`` and its counter take it as one event.
   * - An alignment overrun of a packet that the symbol buffer has dropped
     - The stream shows the drop only. ``DROP`` and ``ALIGN_OVERRUN`` are
       both set and both counters count the packet.
   * - A table write and the units' table reads, while ``ENABLE`` is set
       or while the receiver drains after ``ENABLE`` is cleared
     - The write is refused with ``pslverr``, and the units read the table
       as it was.
