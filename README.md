# Cookstown-OFDM receive engine

`ck_ofdm_rx` is an OFDM receive engine in SystemVerilog for ASAP7 at 575 MHz.
It takes one antenna (small build) or four antennas (large build) of 12-bit
complex samples at 1.15 GS/s, two samples per clock, detects the packet,
corrects its frequency, places the FFT windows on the first arriving path,
runs a 512-point FFT per antenna, estimates the channel, tracks the pilots,
combines the antennas by maximum ratio and streams equalized subcarriers with
an 8-bit reliability weight over AXI4-Stream. It is configured over APB4.

```
 ant[a] -> input -> detector --------------------------------> sequencer (two packet contexts)
              |        | coarse CFO                                 |
              |        v                                            v
              +-> derotator -> alignment buffer -> framer -> FFT x A -> bin store
                     ^   \                          ^                 |    |    \
                     |    +-> fine timing ----------+           LS1/LS2  pilots  data
                     |                                              |    |      |
                     +-------- NCO corrections ------- channel estimator |      |
                     +-------------------------------- pilot tracker <---+      |
                                        slips -> framer      \-------------> equalizer, MRC, 1/x
                                                                                 |
 APB4 <-> registers, tables, status, irq                             symbol buffer -> AXI4-Stream
```

## Features

- Input stage: a sample cycle needs the valid of every antenna in the
  active mask. The next packet's mask takes effect at the second pair after
  the re-arm's resume pair, whatever the input gaps.
- Two builds from one RTL: `rtl/ck_ofdm_rx_small.f` (one antenna) and
  `rtl/ck_ofdm_rx_large.f` (four antennas), selected by `CK_NUM_ANT`.
- Packet detector: lag-64 delay-and-correlate summed over antennas, normalized
  plateau test by multiplies,
  short-sequence confirmation, pipelined CORDIC coarse frequency estimate.
- Gain strobes: the packet sequencer drives `agc_freeze` and `agc_release`
  from the gain level at the port, so they alternate, one per cycle at most,
  at every plateau hold and accumulation length the registers accept, and
  the sequencer follows a new trigger that comes in the pair of a false one.
- Disable: clearing `ENABLE` stops the receiver at once. The detector drops
  the events of pairs still in its pipeline, and for 1,024 cycles the
  receiver drains: it does not search, nothing that the units below the
  framer finish of the aborted packets reaches the stream, the NCO, the
  slips or the status, and the tables refuse writes as they do while
  enabled.
- Derotator: 32-bit NCO with two phases per clock, quarter-wave sine table
  with interpolation, and a version number per applied correction that
  travels in the window tag. The packet is turned from a fixed pair after the
  detector's accumulation, and every NCO correction and window slip lands
  six windows after the window it was measured on, so input gaps stretch time
  and change no output value. The window grid follows every slip.
- Fine timing: 512-tap correlator per antenna against the 2-bit long
  sequence, energy window of 1 to 64 samples (reset 56), and in LS1 and in
  LS2 the window start at the last position whose energy sum comes within
  1/64 of the maximum, so a weak first path ahead of a flat tail is not
  passed over. Polarity and power are checked exactly one period after the
  strongest LS1 path, the start backs off into the prefix (reset 8), and a
  late opening is decided by pair indices.
- Alignment buffer and framer: windows paced by the framer, odd starts,
  slips, two packet contexts for back-to-back packets. The commit check keeps
  the LS1 window within P + 283 pairs of the write side, and a packet whose
  next window the buffer would overwrite is cut before that happens: its
  issued symbols are delivered with the early-end mark, and `ALIGN_OVERRUN`
  and counter 6 report it.
- Streaming radix-2^2 FFT, two samples per clock per antenna, per-stage
  scaling schedule, block exponent and overflow flag.
- Channel estimator: least squares on LS1 and LS2, residual frequency from the
  long pair, and FIR smoothing of up to 17 taps around a per-packet phase
  slope. Each packet takes one of three register-loaded window sets, chosen
  from the ratio of the lag-2 and lag-1 correlations of its LS1 estimate
  against two thresholds and reported in `RES_SMOOTH`, so a channel spread
  over 48 samples gets a wide passband and a short one little noise. Bins
  within 8 of DC or a band edge continue their window on the open side.
- Pilot tracker: common phase and slope per symbol with phase/frequency and
  slope/rate tracking loops, NCO corrections and one-sample window slips.
- Equalizer: maximum-ratio combining, Newton-Raphson reciprocal, rotation by
  the tracked phase and slope, 16-bit I/Q and an 8-bit weight, 192 beats per
  symbol.
- Symbol buffer of 384 beats with beat-by-beat admission, rollback and the
  early-end mark.
- APB4 registers with a staged packet-settings set that a commit write checks
  as one, sticky status with write-one-to-clear, a level interrupt, per-packet
  results, counters and the sequence and pilot tables. The C header is
  `sw/ck_ofdm_rx_regs.h`; the tests read their addresses from it.
- One active-low reset, asserted asynchronously and released synchronously
  by the integrator, as the reset section of `doc/interface.rst` states. The
  layout times its recovery and removal at both corners.

## Documents

- `doc/interface.rst`: ports, stream format, stall bound, reset, errors and
  the outcome where requests meet.
- `doc/registers.rst`: the register map.
- `doc/arithmetic.rst` with `doc/arith/*.rst`: word widths, rounding,
  saturation and latency of every unit.
- `doc/microarchitecture.rst` and `doc/packet_sequence.rst`: the units, what
  passes between them, and the sequencer.
- `doc/design_review.rst`: faults found in the plan and what covers them.
- `dv/top/README.rst`, `dv/model/README.rst`, `dv/mutants/README.rst`: the
  test plan, the reference model and the mutant table.

## Building and testing

The test command that CI runs is

    make ci

which runs, side by side so that no core idles, `make lint` (Verilator
`-Wall` and slang on both builds, waivers in `rtl/lint_waivers.vlt` with
their reasons), `make elab` (the synthesis tool's design checks on both
builds: no latch, loop, undriven or multiply driven net), `make test-ci`
(in the simulator: the reference model's own tests, the unit tests, the
proofs' assertion checks and the four-antenna top-level tests), `make
formal` (the SymbiYosys proofs of `dv/formal`), `make mutants` (the
deliberate one-line faults of `dv/mutants/table.csv`) and `make
coverage-rtl`, and then `make coverage-points`. `make coverage-rtl` runs the
one-antenna top-level tests and the derotator, framer, input, symbol buffer
and register unit tests under Verilator, once, for their results and their
line, branch and cover point counts, so CI does not simulate the same
stimulus twice. `make coverage-points` merges the cover point counts of both
simulators and fails on a point that is neither hit nor waived in
`dv/top/cover_waivers.txt`. The run prints one closing count with the time
and CPU of each step. Tests that fail on the design as it stands are listed
in `dv/known_failures.txt` and below, and are counted apart.

Outside CI:

- `make test` runs every test in the simulator, the one-antenna top-level
  tests included, and `make test-top-random-small` both random start states
  (CI takes one).
- `make test-top-random-full` (and `-full-verilator` for its one-antenna
  part) runs constrained-random sequences of 3 to 5 packets on both builds,
  each packet with a new setting set committed during the one before, some
  in the cycle of a detection, every beat, strobe, counter and result
  register compared with the model. CI runs one seed per build
  (`make test-top-random-commits-small` and `-large`).
- `make test-top-large-repeats` runs the four-antenna repeats of the drop,
  disable, reset, stall, gap and slip tests.
- `make test-top-enable-full-small` runs every offset of the disable sweeps
  (CI takes a subset), and `make test-top-strobes-full-small` four seeds at
  every plateau hold and accumulation length from 0 to 3 (CI takes one).
- `make test-top-capacity-full-small` runs the alignment buffer's full run of
  early slips, and `make test-top-overrun-full-small` a long packet that the
  framer cuts, followed by a normal packet.
- `make measure-*` measures the target figures in the model and
  `make measure-top-*` through the RTL.
- `make synth` synthesizes both builds at the slow corner
  (`SYNTH_BUILDS=small` for one) and prints the worst slack of every unit.
- `make pnr` lays out the small build from its netlist with the settings in
  `syn/`, and `make pnr-units PNR_BUILD=large` lays out and proves each unit
  of the large build from the same settings. `make equiv-<unit>`
  synthesizes and lays out one unit alone and checks both netlists against
  its RTL. `make equiv-top` proves the whole build's synthesized and routed
  netlists from `make pnr` against its RTL, and `make synth-glue` counts the
  top's own logic between the units.
- `make gate-test` runs the small build's synthesized netlist on the single
  packet test, every beat compared with the model, and `make gate-reset`
  starts that netlist from unknown values and checks that every control
  output is known and idle through reset and after it.

The commands of the simulator, synthesis, router and equivalence checker are
in `tools/`, described in `tools/README.rst`. `.ci/run` installs the Python
packages of `dv/requirements.txt`.

## Measured results

One antenna and the register reset settings unless noted. "Model" figures
come from the bit-exact reference model (`dv/model`), "RTL" figures from the
whole receiver simulated through its ports, where every decision, result
register and output beat was also compared with the model. Every figure
below was measured on the RTL and model of this release, except where a row
names an earlier RTL.

| Figure | Target | Measured | Source | Measured by |
| --- | --- | --- | --- | --- |
| FFT window inside the ISI-free prefix, 10 dB, CP 64, two-cluster indoor profile, 5,000 packets | at least 99% | 100.00% | model | `make measure-timing` |
| Same, dense 48-sample profile, 5,000 packets | at least 99% | 100.00% | model | `make measure-timing` |
| Dense profile acquired with a passing decision, 30 dB, 5,000 packets | at least 99% | 100.00% | model | `make measure-timing` |
| Same target through the receiver, 100 indoor and 100 dense packets | at least 99%, decisions identical to the model | 200 of 200 (100.0%): indoor 100 of 100, dense 100 of 100; all 200 identical to the model | RTL | `make measure-top-timing` |
| Longest distance from a packet's trigger to its completed plateau fall, 10 dB, 5,000 indoor and 5,000 dense packets | below the reset fall timeout of 1,152 samples | 958 samples | model | `make measure-detect-fall` |
| Coarse frequency residual, 10 dB, offsets within 8 MHz, RMS, 1,000 packets | below 44.9 kHz | 14.21 kHz | model | `make measure-frequency` |
| Residual after the long-pair correction, 99% of packets | below 44.9 kHz | 11.15 kHz | model | `make measure-frequency` |
| Same sweep through the receiver, 33 offsets from -8 to +8 MHz | below 44.9 kHz | coarse RMS 17.08 kHz (worst 34.41 kHz), after the long pair RMS 4.40 kHz (worst 9.45 kHz); 35 of 35 packets identical to the model | RTL | `make measure-top-frequency` |
| Wrap edges of the coarse estimator, -8.98 and +8.98 MHz (reported) | none | -8.98 MHz: 3.28 kHz; +8.98 MHz wraps to the other sign (17,963 kHz); model and RTL agree | RTL | `make measure-top-frequency` |
| EVM gap to the floating-point receiver, 30 dB, AWGN, 200 packets of 32 symbols | within 0.5 dB | 0.41 dB (set 0 for all 200) | model | `make measure-evm` |
| Same, short indoor profile | within 0.5 dB | 0.46 dB (sets 151, 45, 4) | model | `make measure-evm` |
| Same, two-cluster indoor profile | within 0.5 dB | -0.54 dB (sets 35, 47, 118) | model | `make measure-evm` |
| Same, dense 48-sample profile | within 0.5 dB | -0.31 dB (set 2 for all 200) | model | `make measure-evm` |
| One 30 dB packet of each profile and a back-to-back pair on either side of a threshold, and a four-antenna dense packet | every beat and `RES_SMOOTH` identical to the model | all identical; sets 0, 0, 2, 2, then 1 and 0; set 2 on four antennas | RTL | `make test-top-evm-small test-top-evm-large` |
| EVM added by 40 ppm sampling offset, 10 packets of 64 symbols, 20 dB | below 0.3 dB | 0.05 dB | model | `make measure-sampling` |
| Same at 30 dB (reported) | none | 0.66 dB (floating point 0.36 dB) | model | `make measure-sampling` |
| Same, one 64-symbol packet through the receiver, 20 dB | below 0.3 dB | 0.05 dB, one early slip at the same window as the model, every beat identical to the model | RTL | `make measure-top-sampling` |
| FFT error against NumPy, -12 dBFS symbols, schedule 0x155 | within the schedule's bound | 1.7 LSB against 16.2 | RTL | `make test-fft` |
| Symbol buffer stall without a drop, CP 64 and CP 128 | doc/interface.rst | 374 and 438 cycles from any start, one more drops | RTL, both builds | `make test-top-stall-small` and the `-large` stall targets |
| Alignment overrun: a CP 64 packet at the worst accepted settings, 300 ppm, every slip holding an issue, then a 3-symbol packet | cut before an overwrite, next packet received | cut after 110 early slips with 668 data symbols delivered and the early end on the last beat, `ALIGN_OVERRUN`, counter 6 and the next packet identical to the model | RTL | `make test-top-overrun-full-small` |
| Random packet sequences with settings committed between packets | every beat, strobe, counter and result register identical to the model | on the RTL of this release, 40 one-antenna seeds (139 decided packets, 82,176 beats) under Verilator and 8 four-antenna seeds (28 decided packets, 14,592 beats) in the simulator identical; on earlier RTL, 276 one-antenna and 17 four-antenna seeds identical, and seed `long-small-7-3` found a trigger and its false trigger in one pair, fixed in the sequencer and kept as a named case (`make test-top-random-cases-small`) | RTL | `make test-top-random-full-verilator`, `make test-top-random-full-large-1` and `-2`, part of `make test-top-random-full` |
| Line and branch coverage and cover points | 90%, 90%, every point hit or waived | 98.1% and 94.8%, 41 tests under Verilator; cover points 74 of 76 hit, 2 waived | RTL | `make ci` (`coverage-rtl` and `coverage-points`) |
| Synthesis, slow corner, 575 MHz, small build, current RTL | no negative slack | 612,714 cells, 99,869.5 um2; every endpoint meets, worst unit the channel estimator at +51.1 ps | netlist | `make synth SYNTH_BUILDS=small` |
| Synthesis, slow corner, 575 MHz, large build, current RTL | no negative slack | 1,827,736 cells, 292,306.4 um2; every endpoint meets, worst unit the pilot tracker at +56.7 ps | netlist | `make synth SYNTH_BUILDS=large` |
| Layout of the small build, slow (WC) and fast (BC) corners, current RTL, data ports timed against the clock at the block's registers with 350 ps maximum and 50 ps minimum external delay, no drive or load modelled (interface specification, Clock and reset), `rst_n` against the `clk` port | every net routed, no DRC violation, no negative setup or hold slack | die 450.82 x 450.82 um, 711,478 cells and 22 macros, 109,048 um2, 55%; 0 DRC violations, 0 nets without wires; extracted WC setup +147.8, hold +42.5, recovery +182.9, removal +472.3 ps; BC setup +549.5, hold +0.2, recovery +753.4, removal +215.1 ps | layout | `make pnr` |
| Small build's synthesized and routed netlists proved equal to its RTL, whole, current RTL | both proved | both equivalent, 211 s and 304 s, 22 macros compared at their pins | layout | `make equiv-top` |
| Units of the small build laid out alone, both netlists proved | as for the large build | 15 of 15 units pass (0 DRC, no negative slack, both proofs), lowest BC hold +9.7 ps (detector); the register file (74,148 cells, WC setup +218.8, BC hold +19.2 ps, proofs 17 s and 16 s) was laid out and proved on the RTL of this release, and the other units' RTL is unchanged since their runs | layout | `make pnr-units PNR_BUILD=small` |
| Units of the large build laid out alone on the current RTL, from one `syn/config.mk` and SDC, both netlists of each proved equal to its RTL | every net routed, no DRC violation, no negative setup, hold, recovery or removal slack at WC and BC, both proofs | 15 of 15 units pass, each 0 DRC with both proofs equivalent; worst WC hold +19.5 ps (detector), worst BC hold +7.2 ps (fine timing); per unit below. The register file was laid out and proved on the RTL of this release (proofs 12 s and 12 s), and the other fourteen units' RTL is unchanged since their runs | layout | `make pnr-units PNR_BUILD=large` |
| Synthesized small netlist, single packet test, current RTL | every beat identical to the model | 576 of 576 beats identical, results and strobes match | netlist | `make gate-test` |
| Synthesized small netlist started from unknown values, current RTL | every control output known and idle after reset | 0 unknown and 0 active samples through 16 reset cycles and 64 idle cycles | netlist | `make gate-reset` |
| `make ci` wall time and CPU | half an hour on 8 cores, under 120 minutes of CPU | 14.1 minutes and 99.8 minutes of CPU on this 8-core machine with nothing else running (formal 29.4, test-ci 26.8, coverage-rtl 25.5, mutants 12.8, lint 4.9, elab 0.3); 920 checks passed, 0 failed, 0 known | CI | `make ci` |

Units of the large build laid out alone (`make equiv-<unit> PNR_BUILD=large`,
run through `make pnr-units PNR_BUILD=large`). Slack in ps as the layout
report prints it, extracted, after routing. Every unit has 0 DRC violations
and both its synthesized and its routed netlist proved equivalent. The
framer's core is sized for its pins (utilisation 3%). One FFT module stands
for all four.

| Unit | Cells after layout | Die (um) | WC setup / hold | BC setup / hold | WC recovery / removal | BC recovery / removal |
| --- | --- | --- | --- | --- | --- | --- |
| cut_end | 242 | 16.55 | 738.2 / 36.8 | 868.5 / 17.6 | 1272.0 / 36.8 | 1312.2 / 30.6 |
| out_buffer (6 RAMs) | 1,375 | 99.31 | 571.9 / 45.9 | 922.1 / 13.6 | 1090.5 / 73.2 | 1229.2 / 48.5 |
| align_buffer (32 RAMs) | 3,173 | 217.40 | 614.5 / 29.7 | 916.8 / 21.6 | 1136.9 / 185.5 | 1252.8 / 95.6 |
| input | 2,019 | 34.64 | 736.7 / 31.4 | 1030.7 / 14.7 | 1177.3 / 67.4 | 1268.6 / 44.4 |
| framer | 3,236 | 115.70 | 374.7 / 20.0 | 836.7 / 14.9 | 1118.6 / 94.8 | 1239.3 / 49.2 |
| bin_store (16 RAMs) | 19,079 | 200.71 | 813.5 / 32.4 | 970.0 / 11.6 | 1050.7 / 105.9 | 1198.3 / 65.5 |
| rx_ctrl | 39,318 | 134.46 | 183.2 / 33.2 | 701.3 / 18.3 | 685.9 / 116.3 | 1043.1 / 55.3 |
| derotate | 37,997 | 156.86 | 344.4 / 50.5 | 969.9 / 12.6 | 975.3 / 188.2 | 1180.7 / 93.0 |
| regs | 64,239 | 195.10 | 243.8 / 38.0 | 641.8 / 17.2 | 264.8 / 126.8 | 829.5 / 60.6 |
| pilot_track | 61,259 | 206.10 | 260.5 / 30.9 | 852.9 / 13.1 | 960.9 / 191.6 | 1175.3 / 89.2 |
| fft (2 RAMs) | 80,651 | 235.00 | 304.4 / 39.4 | 986.1 / 12.4 | 830.2 / 236.1 | 1095.1 / 108.6 |
| equalize | 88,554 | 241.53 | 271.8 / 45.4 | 893.5 / 10.4 | 1043.6 / 205.2 | 1213.7 / 101.0 |
| chest (8 RAMs) | 309,047 | 453.51 | 197.0 / 29.7 | 645.0 / 9.1 | 554.4 / 290.9 | 974.7 / 135.4 |
| detect | 302,160 | 473.39 | 273.0 / 19.5 | 584.1 / 11.6 | 285.4 / 359.4 | 847.3 / 172.5 |
| timing | 774,202 | 739.37 | 193.6 / 39.0 | 559.7 / 7.2 | 193.6 / 441.5 | 834.8 / 180.1 |

## Known issues

Each line names the test or target that shows it. Test cases that fail are
also in `dv/known_failures.txt`.

- The proof that the committed set's smoothing taps change only after an
  accepted commit (`taps_change_on_commit`) was still undecided after 25
  minutes with three window sets, so it runs in `make formal-open` outside
  CI. The other fields of the set are proved in `make formal`, and the
  concurrent assertion of `formal-sva-regs` checks the whole set in
  simulation.
- An alignment overrun needs early slips that each hold a window issue, and
  whether a slip holds one depends on the pilot table. With the reset pilot
  table no slip holds one and no packet can be cut. At the worst accepted
  settings 65 such slips fit at CP 128 (108 at CP 64), which the longest
  packet reaches above about 99 ppm, so no CI test reaches the cut at the
  top level and the cover points `STATUS_ALIGN_OVERRUN` and
  `COUNT_ALIGN_OVERRUN` are waived; `test-framer` cuts packets at and past
  the bound.
- On the two fading profiles the EVM gap to the floating-point receiver is
  negative (-0.54 dB indoor, -0.31 dB dense, `make measure-evm`), because
  the zero-forcing error of the floating-point receiver on deeply faded bins
  dominates both sums. The target is met, but those two figures say little
  about the bias of the smoothing.
- Some two-path channels a few samples apart measure a coherence below the
  first threshold and take smoothing set 1, which has a higher noise gain
  (0.202 against 0.135); the short profile sends 45 of 200 packets there
  and its gap is 0.46 dB, close to the target (`make measure-evm`).
- The three smoothing window sets are held as flops in four copies
  (staged, committed and one per packet context), about 7,800 flops and
  about 10% of the small build's area (`make synth SYNTH_BUILDS=small`).
- A tone at a frequency that passes the short-sequence confirm (about 1.6%
  of tone frequencies at the reset fraction of 20/256, for example
  -71.875 MHz) still loses a packet that starts 486 to 1,099 samples after
  the tone's trigger, and the window returns every 1,184 samples while the
  tone lasts (`make test-top-tone-small`). The reset fall timeout of 1,152
  samples bounds this.
- A trigger late in the short section ends in a sync failure with reason
  `LATE` (`make test-top-late-trigger-small`), so such a packet is lost
  instead of received with its first LS1 samples on the previous increment.
- After a disable the receiver drains for 1,024 cycles whatever `ENABLE`
  holds, so a packet whose short section passes within that time after a
  disable is not received (doc/interface.rst, Enable; `make
  test-top-enable-small`).
- The reference model of a packet whose windows a later packet's decision
  holds updates that packet's corrections only after the later search has
  read its samples, and `rx.acquire` fails on an acquisition in the last
  pairs of a capture, so the top-level tests end every capture with a zero
  tail. No test has met either case with real packets.
- The derotator would step the increment for one pair and then return to
  the old one if an acquisition's `acq_valid` came in the same cycle as a
  correction's landing, where the model keeps the new increment. The
  detector's re-arm rule makes the case unreachable by reasoning; no test
  reaches it.
- The fine-timing unit's energy sum can still pass one or two S values of a
  finished search to a search that opens in the first idle cycles after an
  abort or a decision. Only a search that opens late has them inside its
  window, and its decision is `LATE`, whose positions carry no meaning.
  From the block's ports a new search opens at least 22 cycles after a
  decision and 1,024 cycles after an abort, so the receiver never shows
  it. It was seen on the unit's energy stream in a scratch run; no project
  test shows it.
- An NCO correction or a slip lands six windows after the window it was
  measured on. A packet with five or fewer data symbols therefore gets no
  long-pair frequency correction, and the tracker's corrections start later
  still (stated in doc/interface.rst).
- The transaction-level model holds a packet's window issue for a later
  packet's decision as the framer does (`make test-model`), but no top-level
  test reaches that case; with real packets the later decision comes about
  80 cycles or more after the last window issue.
- The cover points `STATUS_ALIGN_OVERRUN` and `COUNT_ALIGN_OVERRUN` are
  waived because only the long overrun test outside CI reaches them
  (`dv/top/cover_waivers.txt`).
- CI takes the results of the one-antenna top-level tests and five unit
  tests from their Verilator runs, which also give the coverage, so the
  simulator runs them only in `make test`. CI leaves out the Verilator
  models of the estimator, detector, fine timing, tracker, FFT, equalizer
  and common units, which cost about 36 minutes of CPU to build and add
  about one point of coverage; four coverage exclusions that only the common
  unit model reaches are reported with 0 lines.
- `make ci` runs the four-antenna build's register, packet, gap, antenna,
  mask, input and EVM tests; its repeats of the one-antenna build's drop,
  disable, reset, stall, gap and slip tests run in `make
  test-top-large-repeats` outside CI, and the four-antenna top does not run
  under Verilator because its model takes over 2,000 s of CPU to build.
- The CPU time of `make ci` depends on the machine more than on the
  suite: an earlier run of nearly the same suite on this kind of 8-core
  machine took 190.6 minutes of CPU, against 99.8 now, so the 120-minute
  budget is met only on a machine as fast as the one measured. `make ci`
  has not been run on a 2-core machine; these figures suggest 50 to 95
  minutes there, inside CI's two-hour limit, an estimate and not a
  measurement.
- The small build's fast-corner hold slack is +0.2 ps beyond the 20 ps hold
  uncertainty (`make pnr`), on the write data from the equalizer into an
  output buffer RAM, and each layout figure comes from one run. The whole
  build's hold repair aims 30 ps above the global-route estimate, and the
  extracted slack at that RAM still came out this thin.
- A whole-build proof needs about 12 GB of memory; two tries on a
  loaded machine were stopped by the kernel's memory limit and gave no
  answer.
- The top-level glue between the units of the large build is not laid out.
  It is 120 cells, 22 of them registers (`make synth-glue PNR_BUILD=large`),
  its paths start and end in units whose own layouts time them through their
  port delays, and laying it out alone would need an abstract of every unit.
- `make pnr` merges the GDS (`6_final.gds`) from the ASAP7 cell layouts, but
  the RAM macros are empty cells in it, because the platform's RAMs have
  abstracts only, and the flow's KLayout DRC of the merged GDS was not run
  to its end (still loading after 16 minutes).
- Timing closes with synthesis aiming a tenth of the period early
  (`tools/README.rst`). Synthesis margins move between runs by up to about
  100 ps in units that did not change.
- The fine-timing correlator is about 185,000 cells per antenna, three times
  the plan's estimate.
- Mutant rows 10 and 26 are waived as equivalent with their reasons; rows 14
  and 30 are proved equivalent (`dv/mutants/equivalent.csv`). Row 7's line
  was removed by an earlier smoother and row 31 was drawn in its place. The
  cut end, the estimator's spread measure and its tap pick have two
  hand-picked rows each (rows 32 to 37), all killed by `test-cut-end` and
  `test-chest`.
- `rtl/ck_chest.sv` holds about 609 lines of logic, just past the house
  guide of about 600.
