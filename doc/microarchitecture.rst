Microarchitecture
=================

The receive engine is a chain of fixed-rate units on one clock (``clk``,
575 MHz) with one active-low asynchronous reset (``rst_n``). Every unit below
takes its types and widths from ``ck_pkg`` and is parameterized by the build
configuration ``CFG`` of type ``ck_cfg_t``. A unit that handles antennas has
arrays sized ``CFG.num_ant``. Every event named below is a one-cycle strobe
unless it is called a level. Latencies that are not given here are free, but
each unit documents its own in its section of the arithmetic specification.

.. code-block:: text

   ant[a] -> ck_input -> ck_detect ---------------------------> ck_rx_ctrl
                    |                                          (contexts)
                    +-> ck_derotate -> ck_align_buffer -> ck_framer -> ck_fft x A
                              |     \-> ck_timing ------------^          |
                              ^                                   ck_bin_store
                              |                                   |    |     |
                              +------ NCO corrections --- ck_chest  pilots  data
                              +------------------------ ck_pilot_track      |
                                          slips -> framer     \----> ck_equalize
                                                                          |
                                                                   ck_out_buffer -> AXI4-Stream

Sample indices
--------------

Every sample carries a 16-bit sample index (``SIDX_W``) that counts sample
cycles times two and wraps. A pair of samples carries the 15-bit pair index
(``PIDX_W``) of its first sample, so sample ``2m`` and ``2m+1`` travel as pair
``m``. Positions that the detector, fine timing, derotator and framer exchange
are sample indices in this one space, compared by wrapping difference. No
distance inside one packet's acquisition exceeds 4,096 samples.

Packet contexts
---------------

``ck_rx_ctrl`` holds two packet contexts (``ck_ctx_slots_t``). The context of
a packet is copied from the committed register set when the packet is
detected, into the slot named by the packet bit that the packet keeps for its
whole life. Every unit below the framer reads its settings from
``ctx_slots[tag.pkt]``. The detector reads its own settings
(``ck_det_par_t``) live.

Disable and drain
-----------------

A fall of ``ENABLE`` starts a drain of ``DRAIN_CYCLES`` (1,024) cycles in the
top. During it the top holds the sequencer's ``enable`` low, closes the
symbol buffer and the cut-end unit to beats, masks the status events of
the units below the framer, which finish the windows already issued in that
time, and has the register file refuse table writes, since those units read
the tables. The sequencer's ``seq_abort`` stops fine timing and the framer and
makes the derotator drop its pending correction and slip. The top asserts
that nothing below the framer is active between the end of a drain and the
next window.

Unit boundaries
---------------

Input stage (``ck_input``)
   Registers the antenna ports, decides the sample cycle (every antenna in the
   active mask has its valid high), counts valid disagreements and full-scale
   samples, zeroes masked antennas and numbers the pairs. Outputs
   ``smp_valid``, ``smp_pidx`` and ``smp_data[a]`` (``ck_sample_pair_t``).

Detector (``ck_detect``)
   Consumes the ``smp_*`` stream while ``arm`` is high and empties every
   stage while it is low. Emits ``agc_freeze`` at a trigger (the sequencer
   turns it into the port strobes), ``false_trig`` when a trigger is
   abandoned, ``acq_valid`` with ``acq_incr`` (signed 32-bit NCO increment)
   and ``acq_angle`` (16-bit turns) when the coarse estimate is ready, and
   ``fall_valid`` with ``fall_sidx`` at the plateau fall. After the fall the
   detector stays idle until ``ck_rx_ctrl`` pulses ``rearm``, which it does
   when the packet's last sample has entered or fine timing fails, and then
   resumes its search at the pair ``rearm_pidx`` that comes with it.

Derotator (``ck_derotate``)
   Consumes the ``smp_*`` stream and emits ``rot_valid``, ``rot_pidx``,
   ``rot_data[a]`` (``ck_derot_pair_t``) and ``rot_ver[1:0]`` (the NCO
   correction version of each sample). The pipeline runs every cycle with a
   valid bit beside the data, and only the phase accumulator is gated by
   ``smp_valid``, so samples never wait in it for later input. ``acq_valid``
   loads the increment, and the phase and the version restart at the
   acquisition origin, a fixed number of pairs after the detector's
   accumulation. ``plan_valid`` with ``plan_start_sidx`` (first sample of the
   LS1 window) and ``plan_pkt`` gives the window grid, and the framer's
   accepted slips (``slip_ack`` with the window they move) move it. A
   correction (``corr_valid[1:0]`` with ``ck_nco_corr_t``, port 0 from the
   channel estimator, port 1 from the pilot tracker) changes the increment
   from the start of the sixth window after the window it was measured on,
   and bumps the version. ``acq_origin`` shows the origin pair to fine timing.

Fine timing (``ck_timing``)
   Consumes the ``rot_*`` stream. ``fall_valid`` and ``fall_sidx`` from the
   detector open the LS1 search, and ``search_abort`` from the sequencer
   closes it. A window that would start before the derotator's
   ``acq_origin`` fails as late. Emits ``dec_valid`` with ``dec_ok``, ``dec_reason``,
   ``dec_start_sidx`` (first sample of the LS1 FFT window), ``dec_theta1``,
   ``dec_theta2`` and ``dec_estimate`` for status.

Alignment buffer and framer (``ck_align_buffer``, ``ck_framer``)
   The buffer is written from the ``rot_*`` stream at the pair index and read
   by the framer. The framer emits each FFT window as 256 consecutive cycles
   of ``win_valid`` with ``win_first`` on the first, ``win_data[a]``
   (``ck_derot_pair_t``, natural order) and ``win_tag`` (``ck_tag_t``) held
   for the whole window. It accepts ``slip_valid`` with ``ck_slip_req_t``,
   which moves the sixth window after the window it was measured on,
   acknowledges each slip it accepts on ``slip_ack``, and emits ``pkt_done``
   with the packet bit after the last window of a packet. It cuts a packet
   whose next window the write side is about to overwrite and reports it on
   ``cut`` and ``cut_data``, and ``ck_cut_end`` then ends that packet at the
   symbol buffer.

FFT (``ck_fft``, one per antenna)
   Takes windows as the framer emits them and runs every cycle, so a symbol
   leaves a fixed latency after its first input whether or not more input
   follows. Emits 256 consecutive cycles of ``fft_valid`` with ``fft_first``,
   ``fft_last``, ``fft_k`` (8-bit pair number in bit-reversed order),
   ``fft_data`` (``ck_bin_pair_t``, element 0 bin ``k`` and element 1 bin
   ``k+256``), ``fft_tag``, ``fft_exp`` (block exponent) and ``fft_ovf``
   (sticky overflow of the symbol, valid with ``fft_last``).

Bin store (``ck_bin_store``)
   Writes the FFT output of every antenna into one of two slots and emits
   ``sym_ready`` with the slot, tag, block exponent and overflow once a symbol
   is complete. Pilot bins leave on ``pil_valid`` with ``pil_index`` (the
   pilot table entry), ``pil_data[a]`` and ``pil_tag`` as they are written.
   Two read ports (``ce_rd_*`` for the channel estimator, ``eq_rd_*`` for the
   equalizer) each take a slot and a pair number ``m`` and return bins
   ``2m`` and ``2m+1`` for every antenna two cycles later.

Channel estimator (``ck_chest``)
   Reads LS1 and LS2 slots, owns the channel SRAM, and offers a read port
   (``ch_rd_*``, two bins for every antenna) to the equalizer. The LS1 pass
   also measures the channel's spread in delay and chooses one of three
   smoothing window sets for the LS2 pass. Emits ``chest_done`` with the
   packet bit and the chosen set once the final estimate is written, one
   NCO correction on derotator port 0, and the 16 pilot estimates on
   ``pilh_valid``, ``pilh_index`` and ``pilh_data[a]``.

Pilot tracker (``ck_pilot_track``)
   Consumes ``pil_*``, ``pilh_*`` and the channel estimator's correction.
   Data pilots wait until the packet's 16 pilot estimates have arrived. For
   every data symbol emits
   ``trk_valid`` with ``trk_tag``, ``trk_phase`` and ``trk_slope`` before the
   equalizer's pass over that symbol starts. Drives derotator port 1 and the
   framer's slip request.

Equalizer (``ck_equalize``)
   Runs one pass per data ``sym_ready`` over ``eq_rd_*`` and ``ch_rd_*`` and
   emits ``beat_valid`` with ``beat`` (``ck_axis_beat_t``) and ``beat_pkt``,
   192 beats per symbol.

Symbol buffer (``ck_out_buffer``)
   Turns beats into the AXI4-Stream master port.

Registers (``ck_regs``)
   APB4 slave. Drives the committed packet settings (``ck_ctx_t``), the
   detector settings, the tables and the enable, and collects status, results
   and counters.
