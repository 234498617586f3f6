Design review
=============

The architecture was reviewed before any RTL was written, by reviewers who
had only the requirements and the plan. They worked concrete cases through it
and reported the faults they could show. A second review of the plan added
the cases in the second table. The rules that were later changed so that
input gaps change no result, the 17-tap smoother and the new detector reset
values were reviewed the same way, from the specification alone, and the
third table keeps what that review found. The per-packet choice of the
smoothing window set, the alignment buffer's overrun cut and the fine-timing
rule that takes the last position near the maximum were reviewed from their
specification text before their RTL, and the fourth table keeps those
findings. The fifth table keeps faults that were found at the released
receiver's ports with input that the specification allows, around a disable
and at short plateau holds, and the rules that replaced the faulty ones
(the drain after a disable and the sequencer's ownership of both gain
strobes). Each row gives the failing case, its severity,
the fix now in the design (or the reason for none) and the test or run that
covers it. A covering entry that reads "planned" names a test that does not
exist yet; the README's known-issues list carries it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - CP 64, a 10-sample channel, Nc 64 and offset 0: the LS1 search starting
       at the plateau fall reaches LS2's plateau, whose positions tie with
       LS1's under noise, and the LS2 window opens before theta1 is final.
     - high
     - The LS1 search length is at most P - Nc - 2 tol, the search offset is
       signed, and the commit check refuses settings that break the bound.
     - ``test-timing`` cases ``nc_1_cp_128``, ``nc_64_cp_64``,
       ``nc_64_cp_128``, ``tol_64_echo_40`` and 200 indoor packets, every
       decision equal to the bit-exact model; the register commit check in
       ``test-regs`` ``commit_check``
   * - 2
     - The S plateau is about 55 positions wide and F at the S argmax is
       mostly sidelobe, so the polarity test is a coin toss.
     - high
     - The polarity test uses the strongest path of LS1 and the same position
       one period later (see the second review, case 2).
     - ``test-timing`` cases ``weak_first_echo_40`` (window inside the
       ISI-free part of the prefix) and ``no_sign_flip`` (sync failure)
   * - 3
     - Back-to-back packets share one configuration snapshot, so the first
       packet's tail runs with the second packet's settings.
     - high
     - Two packet context slots, selected by the packet bit in every window
       tag. Slip requests carry the packet bit.
     - ``test-framer`` ``test_back_to_back`` (different CP and symbol
       counts, a slip in the first packet's tail) and
       ``test-top-packets-small`` ``back_to_back_packets_new_settings``
       (output bit-exact to the model)
   * - 4
     - With input valid held low after a packet, a fixed-delay buffer strands
       the last symbols.
     - high
     - The framer paces the buffer's read side, issues a window only when all
       its samples are present and at least P/2 cycles after the previous one.
     - ``test-framer`` ``test_valid_low_after_packet`` and
       ``test-top-packets-small`` ``single_packet_then_valid_low`` and
       ``input_gaps_and_random_ready`` on both builds; the gap tests of
       ``test_top_gaps`` (gaps of 1 to 300 cycles in the short section, LS1,
       LS2, across the decision, a pilot correction, a slip and between
       packets) on both builds, bit for bit with the model; ``test-derotate``
       ``input_gaps_change_no_value``, ``test-timing``
       ``fall_at_deadline_with_gaps`` and ``test-framer`` ``test_input_gaps``.
       and ``test-top-rearm-small`` for the re-arm (third review, case 1)
   * - 5
     - Clearing the running sum for LS2 after theta1 loses lambda values and
       pins theta2 to the window edge.
     - high
     - One running sum, cleared once when the LS1 search opens.
     - ``test-timing`` cases ``nc_1_cp_128``, ``nc_64_cp_64`` and
       ``nc_64_cp_128``, S compared at every position of both searches
   * - 6
     - NCO corrections reach the FFT four to five symbols late, so the tracker
       counts the residual again and the loop is unstable above a gain of
       0.35.
     - medium
     - NCO correction version in the window tag. The tracker corrects only
       from symbols that carry its previous correction.
     - ``test-pilot-track`` ``nco_loop`` (corrections only from symbols
       that carry the previous one, closed loop through a plant that
       lands them six windows after their symbol),
       ``test-derotate`` ``corrections_at_odd_and_even_boundaries``,
       ``slips_move_the_grid`` and ``slip_and_correction_on_one_window``,
       and the top-level ``slip_late_then_nco_correction`` and
       ``slip_early_then_nco_correction`` on both builds
   * - 7
     - A stall of 250 cycles at CP 64 drops a packet because whole-symbol
       admission leaves only 125 beats free.
     - medium
     - Beat-by-beat admission with rollback of the invisible partial symbol.
       The exact stall bound is in the interface specification.
     - ``test-out-buffer`` ``test_stall_bound`` and the top-level
       ``stall_at_stated_bound_*`` and ``stall_past_stated_bound_*`` tests
       at both CP values on both builds (374 and 438 cycles from any start,
       376 and 440 from the cycle a symbol becomes visible, one cycle more
       drops)
   * - 8
     - A dropped or disabled packet leaves the stream open, and the next
       packet's first beat follows without an end mark.
     - medium
     - Early-end mark in ``tuser`` on the newest committed beat, under the
       rule of the second review, case 5.
     - ``test-out-buffer`` ``test_drop_rollback`` and ``test_enable_clear``,
       ``test-top-errors-small`` ``long_stall_drops_packet`` and
       ``enable_cleared_mid_packet``, and the symbol buffer's formal proof
       ``track_early_end``
   * - 9
     - With a 7-tap smoother and raw pilot fits the EVM budget does not close
       (0.134 N0 against 0.122 N0).
     - high
     - Filtered pilot tracking, a symmetric smoother of up to 17 taps with
       low-pass reset windows, the EVM target measured on AWGN and the short
       indoor profile, the dense profile reported.
     - ``make measure-evm`` in the model over 200 packets: AWGN 0.41 dB,
       short profile 0.38 dB, dense profile 4.47 dB (reported);
       ``test-top-evm-small`` (``evm_awgn``, ``evm_short``, ``evm_dense``)
       runs one packet of each profile through the RTL, bit for bit with
       the model
   * - 10
     - A 40 ppm sampling offset alone costs 0.3 to 0.38 dB at 30 dB by
       inter-carrier interference.
     - medium
     - No fix is possible in the receiver. The sampling-offset target is
       measured at 20 dB and the 30 dB figure is reported.
     - ``make measure-sampling`` in the model: 0.07 dB at 20 dB, 0.68 dB
       at 30 dB; ``make measure-top-sampling`` through the RTL
   * - 11
     - One 16x16 multiply per stage leaves no timing margin at 575 MHz.
     - medium
     - Multiplies of 12x12 or wider take two stages, about 1.25 ns of logic
       per stage.
     - ``make synth``: slack per unit printed; both builds meet the clock
       in every unit (worst +20.9 ps small and +32.8 ps large, both in the
       equalizer), with synthesis aiming a tenth of the period early

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - ``agc_freeze`` is strobed at every detection, but ``agc_release`` only
       on a false trigger or a sync failure, so the gain stays frozen for the
       next, weaker packet.
     - high
     - ``agc_release`` is also strobed when a packet's last sample has entered
       and when enable is cleared after a freeze.
     - ``test-framer`` ``test_false_trigger_and_release`` and
       ``test_enable_clear``
   * - 2
     - Two echoes of equal power make the strongest path differ between LS1
       and LS2, and with tol 16 a path 40 samples after theta1 is never
       searched, so the spacing check fails good packets.
     - high
     - No independent LS2 peak search. F is captured at exactly p1 + P, its
       sign is checked against F(p1), and its power must exceed a programmable
       fraction of the LS1 peak.
     - ``test-timing`` cases ``equal_echoes_8_40`` and ``tol_16_echo_40``
   * - 3
     - The smoother removes the phase of an assumed channel centre, but the
       timing plateau is flat, so a window 20 samples off leaves 0.245 rad per
       bin and scales H by 0.88.
     - high
     - The phase slope is measured for each packet from the raw LS1 estimate
       (angle of the sum of H[k+1] conj(H[k])) and removed and restored around
       the smoother.
     - ``test-chest`` ``delay_20_unbiased``
   * - 4
     - The derotator advances only on sample cycles, so when the input stops
       after a packet the last samples wait in its pipeline and the last
       window is never issued.
     - high
     - The derotator pipeline runs every cycle with a valid bit beside the
       data. Only the phase accumulator is gated by the sample valid.
     - ``test-derotate`` ``drain_with_input_stopped`` and ``test-framer``
       ``test_valid_low_after_packet``
   * - 5
     - The early-end mark can land on a complete packet's final beat, or
       change ``tuser`` of a beat already presented with ``tvalid`` high.
     - medium
     - A beat is marked only if it belongs to the packet being ended and has
       not been presented. Otherwise the stream is unchanged and the event is
       reported in status only.
     - ``test-out-buffer`` ``test_complete_packet_not_marked`` and
       ``test_early_end_positions``
   * - 6
     - The configuration is checked only at enable, but CP can be changed
       while enabled, so CP 64 with a back-off meant for CP 128 passes
       unchecked.
     - high
     - Packet settings are written to a staged set and made available to the
       snapshot by a commit write, which checks them as one set. An invalid
       set is refused with the sticky configuration error and the previous
       set is kept.
     - ``test-regs`` ``commit_check``

Third review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - After a sync failure the detector resumes at the pair that arrives in
       the cycle of ``rearm``, pair m + 46 without gaps but m + 36 with ten
       idle cycles in between. A packet whose plateau is already held then
       triggers 20 samples apart in the two cases, so its output differs.
       The end of a packet has the same fault.
     - medium
     - ``rearm`` carries a resume pair index, and the detector skips
       pairs before it.
     - ``test-top-rearm-small``: ``rearm_after_sync_failure_gaps`` (fails
       on the design before the fix) and ``rearm_after_short_packet_gaps``,
       whose second packet starts early enough that the packet-end resume
       pair places its trigger, bit for bit with the model
   * - 2
     - A trigger late in the short section (between about S0 + 427 and
       S0 + 529 at CP 64) places the derotator's origin after the start of
       the LS1 window, so the first LS1 samples keep the previous
       increment while the decision still passes.
     - medium
     - Fine timing's decision has reason ``LATE`` when the LS1 window
       starts before the origin pair, which the derotator now shows on
       ``acq_origin``.
     - ``test-timing``: ``window_one_pair_before_origin`` (and ``_odd``),
       ``window_at_origin`` (and ``_odd``), ``window_before_origin_with_gaps``
       and the four cases at the 15-bit wrap and half range;
       ``test-top-late-trigger-small`` at CP 64 and CP 128, bit for bit with
       the model
   * - 3
     - With the confirm fraction at 20/256 about 1.6% of tone frequencies
       pass the confirm. Such a tone holds the detector in the fall state
       until the fall timeout (then 2,048 samples), and a packet that arrives
       then is lost with a sync failure.
     - medium
     - The reset fall timeout is 1,152 samples, derived in the arithmetic
       specification from the longest trigger-to-fall distance of a real
       packet (1,070 samples). The loss after a passing tone is bounded, not
       removed (README, known issues).
     - ``make measure-detect-fall``: 958 samples at most over 5,000 indoor
       and 5,000 dense packets at 10 dB; ``test-top-tone-small``: a packet
       after a passing tone, lost at 2,048 and received at 1,152, bit for
       bit with the model
   * - 4
     - The confirm fraction of 20/256 was chosen from 30 dB data, while at
       10 dB noise lowers the ratio of the weakest dense packets toward the
       threshold.
     - low
     - None needed so far.
     - ``make measure-timing``: dense profile at 10 dB, 5,000 packets, 100%
       inside the ISI-free prefix with no confirm miss
   * - 5
     - Beside DC and at the band edges the smoothing windows shorten to one
       tap, so bins 1 and 200 on each side keep the full N0/2 of estimation
       noise, and the mean noise gain over a half band (0.145) spends the
       whole estimation share of the EVM budget.
     - low
     - A bin within 8 of DC or a band edge now keeps its symmetric window
       out to its half-width and continues on the open side alone out to 8
       bins (fourth review).
     - ``test-chest``, model ``test_windows_sum_to_one`` and
       ``make measure-evm`` on four profiles
   * - 6
     - The alignment buffer's capacity paragraph cites a worst case (CP 128,
       Nc 64, back-off 128) that the commit check refuses. The worst accepted
       case (Nc 1, back-off 128, tolerance 0, the strongest path at the end
       of the search) leaves much less room for early slips.
     - low
     - The paragraph now derives the worst accepted case (CP 128, Nc 2,
       back-off 127, tolerance 0, the strongest path at the end of the
       search): the LS1 window is first read 985 pairs behind the write
       side, which leaves room for 76 early slips of one packet. The
       capacity assertion of the alignment buffer checks every simulation.
     - ``test-top-capacity-small`` (``capacity_worst_case``), bit for bit
       with the model. The paragraph was later replaced by the commit rule
       and the overrun cut of the fourth review, case 7.
   * - 7
     - The unit test ``nco_loop`` still closes the tracker's loop through a
       plant that applies corrections four symbols late, not six windows
       after their window.
     - low
     - The plant lands each correction and slip six windows after its
       symbol.
     - ``test-pilot-track`` (``nco_loop``, ``slope_drift_slips``,
       ``reset_and_new_table``, ``correction_across_packets``), and the
       top-level slip and correction tests close the real loop

Fourth review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - The first spread measure, lag-2 correlation over power, read noise as
       delay spread: on AWGN at 20 dB every packet measured a coherence of
       0.9916 to 0.9927, below the second threshold, and took set 2 (0.59 dB
       gap against 0.41 dB with set 0).
     - medium
     - The measure is the ratio of the exact lag-2 and lag-1 correlations of
       the LS1 estimate, which noise does not bias.
     - model ``test_set_does_not_follow_noise``, ``make measure-evm``
   * - 2
     - Rounding each term of the correlation and power sums swamped the
       measure at low input levels (component RMS 16): five of six AWGN
       packets took set 2 and short-profile packets measured a coherence
       above 1.
     - low
     - Both sums are exact in 48 bits, with no rounding.
     - model ``test_spread_sums_bin_by_bin``,
       ``test_spread_sums_fit_their_width``
   * - 3
     - The register map named the threshold, window set and chosen set
       registers, but the C header lacked them, so every test that reads the
       map from the header failed.
     - low
     - The header gives every new register and field.
     - ``test-regs``, ``test-top-regs-small`` and ``-large``
   * - 4
     - The normalized lag-2 sum saturated when the lag-1 sum lay near a
       diagonal, although its magnitude was smaller: a short-profile packet
       with a coherence of 65380.7/65536 took set 2 instead of set 0.
     - medium
     - The normalization keeps one bit of headroom.
     - ``test-chest`` ``lag2_on_axis_keeps_narrow_set``, model
       ``test_set_choice_against_float_coherence``
   * - 5
     - The coherence over two half bands is not monotone in delay spread. Two
       paths 2 samples apart at powers 1 and 0.1 measure 0.99229 and took set
       1, and with the first threshold at 65076 the short profile missed the
       EVM target (0.57 dB, 100 of 200 packets on set 1).
     - low
     - The first threshold resets to 64946, and the specification states that
       such channels can take set 1.
     - ``make measure-evm`` (short profile), model
       ``test_set_follows_the_spread``
   * - 6
     - Cases worked without a fault: a coherence equal to a threshold, new
       window sets and thresholds between back-to-back packets, the two
       packet contexts, bins -200, -193, -8, -1, +1, +8, +193 and +200, and
       the widths of all 27 reset windows.
     - none
     - None needed.
     - model ``test_set_choice_on_the_thresholds``, ``test-top-evm-small``
       ``evm_smoothing_back_to_back``
   * - 7
     - At the worst settings the commit check accepted, only 25 early slips
       that hold a window issue fit in the alignment buffer, while the
       longest packet at 40 ppm takes about 26, so the write side overwrote
       pairs the framer still needed and only a simulation assertion noticed.
     - high
     - The commit check also refuses SEARCH_LEN + BACKOFF + TOL above P, so
       the LS1 window is first read at most P + 283 pairs behind the write
       side. Beyond that margin the framer cuts the packet before a needed
       pair is overwritten and sets ALIGN_OVERRUN and counter 6.
     - ``test-framer`` overrun cases, ``test-regs``, ``test-top-capacity-
       small``, ``make test-top-overrun-full-small`` (outside CI)
   * - 8
     - The register map gave STATUS bit 9 and counter 6, but the C header
       named neither and kept STATUS_ALL at 0x1FF, so the tests neither
       cleared nor enabled bit 9.
     - medium
     - The header names both and STATUS_ALL is 0x3FF.
     - ``test-regs``, ``test-top-regs-small``
   * - 9
     - The capacity text said a CP 128 packet is cut above about 99 ppm. At
       300 ppm with the reset pilot table no slip request holds an issue, so
       such a packet is never cut.
     - low
     - The text gives the slip counts (65, 66 and 108) for slips that hold
       issues and states that slips holding none never fill the buffer.
     - ``test-top-capacity-small``, ``make test-top-overrun-full-small``
   * - 10
     - Packet A is cut while packet B is already decided. The registered
       presence flag still describes A in the next cycle, so B's LS1 window
       was issued at pair 4,243 although its last pair was written at 4,472.
     - high
     - A cut holds every window issue in the following cycle, as a decision
       or an accepted slip does.
     - ``test-framer`` ``test_overrun_back_to_back``
   * - 11
     - A packet longer than 2^14 pairs followed closely by another: the
       resume pair is the later of two terms compared as a signed 15-bit
       difference, which wraps, so the detector resumed up to 16,000 pairs
       late and missed the next packet.
     - high
     - For 16 or more data symbols the resume pair is the end term alone, and
       below 16 the two terms lie less than 2^14 pairs apart, where the
       comparison is exact.
     - ``test-top-rearm-small`` ``rearm_after_long_packet``, ``make test-top-
       overrun-full-small``
   * - 12
     - On the two-cluster indoor profile the energy sum S is flat within
       noise over more positions than the ISI-free range, and the earliest
       maximum lay up to 21 samples early, so 27 of 5,000 packets started
       their window early (99.46%).
     - medium
     - Both S searches take the last position whose S + floor(S / 64) reaches
       the window's maximum, and the reset energy window and back-off are 56
       and 8.
     - ``test-timing``, ``make measure-timing``, ``make measure-top-timing``

Faults at the ports
-------------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - ``CTRL`` is cleared 14 cycles after the pair that completes a
       trigger. The detector's freeze of that pair leaves 10 cycles after the
       disable, the top passes it to the port, and no release ever follows.
     - high
     - The detector empties every stage in a cycle in which ``arm`` is low
       and emits nothing while it is low. The sequencer drives both gain
       strobes.
     - ``test-detect`` (``arm`` dropped across the latency),
       ``test-top-enable-small`` ``disable_after_trigger_freeze`` and the
       trigger sweep
   * - 2
     - ``CTRL`` is cleared and set again within the detector's latency. A
       stale trigger or plateau fall reaches the sequencer and fine timing
       after the enable, the sequencer stays in acquisition, and the next
       packet's trigger finds it outside search.
     - high
     - As row 1, and the drain of 1,024 cycles keeps the sequencer idle
       until the detector is empty.
     - ``test-top-enable-small`` ``reenable_stale_trigger``,
       ``reenable_stale_fall`` and the fall and decision sweep
   * - 3
     - A disable with a data window in flight and a quick enable. The
       units below the framer finish the window, the symbol buffer is
       enabled again when its beats arrive, and the aborted packet's symbol
       opens a packet that never ends, into which the next packet is merged.
     - high
     - The receiver drains for 1,024 cycles after a disable. In that time
       the symbol buffer and the cut-end unit take no beat, no result or
       status bit takes an event of those units, and the derotator drops the
       aborted packets' pending correction and slip at the abort.
     - ``test-top-enable-small`` ``reenable_aborted_symbol`` and the window
       sweep, ``test-derotate`` abort cases, the top's assertion that
       nothing of an earlier window follows a drain
   * - 4
     - ``PLATEAU_HOLD`` 2. A trigger abandoned in its own pair and a new
       trigger in the next pair give ``agc_freeze`` and ``agc_release`` in
       the same cycle.
     - medium
     - The sequencer keeps the gain level at the port and strobes only its
       changes, so an owed release and the next freeze cancel.
     - ``test-framer``, ``test-top-strobes-small``
       ``hold2_abandon_then_trigger``
   * - 5
     - ``PLATEAU_HOLD`` 1. A false trigger and a new trigger in one pair:
       the sequencer returned to search and ignored the new trigger, the
       detector acquired it, and the receiver stopped detecting until
       ``ENABLE`` was cleared.
     - high
     - The sequencer stays in acquisition, counts both and follows the new
       trigger, with no strobe.
     - ``test-framer``, ``test-top-strobes-small``
       ``hold1_false_then_trigger``, ``hold1_packets_keep_detecting`` and
       ``strobes_every_short_setting``
   * - 6
     - ``ACC_LEN`` 1 to 3 at short holds. An accumulation ends unconfirmed on
       sample 0 of a pair and a new trigger completes on sample 1. The
       accumulator cleared for the whole pair, so sample 0's term opened
       the new sum and the coarse angle was wrong.
     - medium
     - The term of the first sample is dropped when the second sample of
       its pair triggers.
     - ``test-detect`` ``trigger_after_unconfirmed_end``,
       ``test-top-strobes-short-small``
   * - 7
     - ``DET0`` or ``DET1`` written in the cycle in which a count starts.
       The count loaded the new value but tested its end against the old
       one, so ``ACC_LEN`` 512 to 1 ran an accumulation of about 4,096
       samples and 32 to 1 for ``PLATEAU_HOLD`` delayed a trigger by about
       256 samples.
     - medium
     - Each count loads its value and tests its end from one registered
       copy of the setting.
     - ``test-detect`` ``live_settings_at_count_start``
   * - 8
     - A disable while a fine-timing search is open, and an enable after the
       drain. The next search opened in the cycle in which the metric stream
       presented the earlier search's check position. Its check and LS2
       windows still pointed there, because each search showed its
       registered window start, a cycle old, until it found a position, and
       the RTL assertion that a window is armed before the stream reaches it
       stopped the simulation. At the unit's ports a ``fall_valid`` in the
       cycle of ``dec_valid`` or after ``search_abort`` also found the
       earlier search's done flags and decided at once.
     - medium
     - Each search shows its live window start until it finds a position and
       clears its found and done flags after any cycle in which it is not
       armed. The assertion on the check and LS2 windows applies to a search
       that opened in time.
     - ``test-timing`` cases ``abort_reopen_on_old_check_0`` to ``_3``,
       ``abort_in_old_ls2_reopen_at_once_first``, ``_middle`` and ``_last``,
       ``refall_in_decision_cycle``, ``refall_after_decision``,
       ``refall_on_wrapped_old_check``, and ``fall_late_288``, ``_291``,
       ``_296`` and ``_301``, ``test-top-enable-small``
       ``reenable_after_aborted_search``
   * - 9
     - A table written in the drain after a disable. The bin store, channel
       estimator, pilot tracker and equalizer still read the tables while
       they finished the windows issued before the disable. A pilot moved
       while a data symbol was stored gave that symbol 15 or 17 pilots, the
       tracker's running pilot count fell out of step, and every later
       packet was received wrong until reset.
     - high
     - The register file refuses table writes with ``pslverr`` while the
       receiver drains, as it does while ``ENABLE`` is set, so the tables
       stay as they were until every issued window has finished.
     - ``test-top-drain-tables-small`` ``pilot_move_refused_in_drain`` and
       ``every_table_word_refused_in_drain``, ``test-top-enable-small``
       ``table_writes_refused_in_drain`` and ``table_write_at_drain_end``,
       ``test-top-regs-small`` ``tables_refused_while_draining``,
       ``test-regs`` ``tables_locked_while_draining``, the register file
       proofs ``table_write_refused`` and ``tables_frozen``
