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

- Two builds from one RTL: `rtl/ck_ofdm_rx_small.f` (one antenna) and
  `rtl/ck_ofdm_rx_large.f` (four antennas), selected by `CK_NUM_ANT`.
- Packet detector: lag-64 delay-and-correlate summed over antennas, normalized
  plateau test by multiplies, `agc_freeze`/`agc_release` strobes,
  short-sequence confirmation, pipelined CORDIC coarse frequency estimate.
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
- `make test-top-large-repeats` runs the four-antenna repeats of the drop,
  disable, reset, stall, gap and slip tests.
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
  its RTL.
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
register and output beat was also compared with the model. Every model
figure and the RTL frequency and sampling figures were measured on the
current design, with the fine-timing rule that takes the last position near
the maximum (reset energy window 56, back-off 8), the per-packet smoothing
set choice and the overrun cut. The RTL timing figure was measured on the
RTL with the new fine-timing rule before the smoothing set choice, the
overrun cut and the resume-pair fix were merged, none of which enters a
timing decision. The netlist and layout figures say which RTL they come
from.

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
| Line and branch coverage and cover points | 90%, 90%, every point hit or waived | 97.9% and 94.4%, 36 tests under Verilator; cover points 60 of 69 hit, 9 waived | RTL | `make ci` (`coverage-rtl` and `coverage-points`) |
| Synthesis, slow corner, 575 MHz, small build, current RTL | no negative slack | 612,334 cells, 99,906 um2; every endpoint meets, worst unit the channel estimator at +24.2 ps | netlist | `make synth SYNTH_BUILDS=small` |
| Synthesis, slow corner, 575 MHz, large build, RTL before this round's changes | no negative slack | 1,742,330 cells, 279,463 um2; worst slack +32.8 ps (equalizer), every unit met; not rerun | netlist | `make synth SYNTH_BUILDS=large` |
| Layout of the small build, slow (WC) and fast (BC) corners, RTL before the smoothing set choice, the overrun cut and the timing rule | every net routed, no DRC violation, no negative setup or hold slack | die 429.63 x 429.63 um, 613,117 cells and 22 macros, 96,419 um2, 53%; 0 DRC violations; extracted WC setup +90.5, hold +44.6, recovery +90.5, removal +438.4 ps; BC setup +580.9, hold +10.2, recovery +718.4, removal +196.8 ps | layout | `make pnr` |
| Units of the large build laid out alone and their synthesized and routed netlists proved equal to their RTL (RTL before the smoothing set choice, the overrun cut and the timing rule) | every net routed, no DRC violation, no negative slack, both proofs | 11 of 14 units pass: input, out_buffer, framer, align_buffer, rx_ctrl, bin_store, derotate, regs, pilot_track, fft (one module for all four), equalize, each 0 DRC with positive extracted slack at both corners and both proofs; chest misses WC hold by 8.1 ps (port to RAM pin), proofs pass; timing and detect not run; glue not laid out | layout | `make pnr-units PNR_BUILD=large` |
| Sequencer laid out alone, both netlists proved equal to its RTL | proved, layout met | both proved, 0 DRC, WC/BC hold +34.7/+23.8 ps | netlist | `make equiv-rx_ctrl` |
| Synthesized small netlist, single packet test (RTL before this round's changes) | every beat identical to the model | 576 of 576 beats identical, results and strobes match | netlist | `make gate-test` |
| Synthesized small netlist started from unknown values | every control output known and idle after reset | 0 unknown and 0 active samples through 16 reset cycles and 64 idle cycles | netlist | `make gate-reset` |
| `make ci` wall time and CPU | half an hour on 8 cores, under 120 minutes of CPU | 15.1 minutes on this 8-core machine, 90.7 minutes of CPU (coverage-rtl 26.3, test-ci 24.7, formal 24.0, mutants 10.2, lint 5.3, elab 0.3); 754 checks passed, 0 failed, 1 known | CI | `make ci` |

## Known issues

Each line names the test or target that shows it. Test cases that fail are
also in `dv/known_failures.txt`.

- `test-top-mask-large` (`antenna_mask_change_back_to_back`) fails: for the
  second of two back-to-back packets (antennas 1 and 2, with antenna 0 dead
  and 3 stuck) the RTL's LS2 search returns theta2 5299 where the model's
  returns 5300 under the near-maximum rule, so the LS2 window, the residual
  correction and every beat of that packet differ slightly. The test passed
  before the rule changed. Whether the RTL or the model departs from the
  rule is not yet decided. The 200 timing packets through the receiver and
  every other top-level test agree with the model.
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
- An NCO correction or a slip lands six windows after the window it was
  measured on. A packet with five or fewer data symbols therefore gets no
  long-pair frequency correction, and the tracker's corrections start later
  still (stated in doc/interface.rst).
- The transaction-level model holds a packet's window issue for a later
  packet's decision as the framer does (`make test-model`), but no top-level
  test reaches that case; with real packets the later decision comes about
  80 cycles or more after the last window issue.
- The top-level harness does not record a beat taken in the cycle that
  starts a new stimulus run. The long capacity and overrun tests play their
  stimulus as one run for this reason; a test of several runs could miss
  such a beat.
- Seven cover points are waived because no top-level test reaches them, and
  the two overrun points because only the long test outside CI does
  (`dv/top/cover_waivers.txt`, each with its reason). CORRECTIONS_ONE and
  MASK_ONE are reached by no test at all.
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
- `make ci` has not been run on a 2-core machine. Its 91 minutes of CPU
  on 8 cores suggest about 50 minutes there if the steps keep both cores
  busy, an estimate and not a measurement.
- The layout, the unit layouts, the gate-level runs and the large build's
  synthesis come from the RTL before the smoothing set choice, the overrun
  cut and the fine-timing rule; `make synth SYNTH_BUILDS=small` is the only
  netlist figure of the current RTL, whose layout estimate meets the clock
  with 0 ps to spare.
- The small build's fast-corner hold margin is 10.2 ps, and the APB read
  data leaves the block through a combinational multiplexer, the worst setup
  path before repair (`make pnr`). Each layout figure comes from one run.
- In the large build, the channel estimator laid out alone misses slow-corner
  hold by 8.1 ps on a path from an input port to a RAM pin, and fine timing,
  the detector and the top-level glue between units have not been laid out
  (`make pnr-units PNR_BUILD=large`). The glue has no module of its own, and
  laying it out alone needs abstracts of every unit. The estimator's two
  proofs passed in a run that a second, overlapping run may have disturbed,
  so `make equiv-chest PNR_BUILD=large` should be rerun alone.
- The GDS is not merged or checked by KLayout.
- Timing closes with synthesis aiming a tenth of the period early
  (`tools/README.rst`). Synthesis margins move between runs by up to about
  100 ps in units that did not change.
- The fine-timing correlator is about 185,000 cells per antenna, three times
  the plan's estimate.
- Mutant rows 10 and 26 are waived as equivalent with their reasons; rows 14
  and 30 are proved equivalent (`dv/mutants/equivalent.csv`). Row 7's line
  was removed by an earlier smoother and row 31 was drawn in its place. The
  new units (the cut end, the estimator's spread measure and tap pick) have
  no drawn rows.
- `rtl/ck_chest.sv` holds about 609 lines of logic, just past the house
  guide of about 600.
