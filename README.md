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
  sequence, energy window of 1 to 64 samples, argmax over LS1, polarity and
  power checked exactly one period after the strongest LS1 path, back-off
  into the prefix, late opening decided by pair indices.
- Alignment buffer and framer: windows paced by the framer, odd starts,
  slips, two packet contexts for back-to-back packets.
- Streaming radix-2^2 FFT, two samples per clock per antenna, per-stage
  scaling schedule, block exponent and overflow flag.
- Channel estimator: least squares on LS1 and LS2, residual frequency from the
  long pair, symmetric FIR smoothing of up to 17 taps with low-pass reset
  windows around a per-packet phase slope.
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
builds: no latch, loop, undriven or multiply driven net), `make test` (unit
tests, the reference model's own tests, every one-antenna top-level test, and
the four-antenna register, packet, gap, antenna, mask and input tests),
`make formal` (the SymbiYosys proofs of `dv/formal`), `make mutants` (the
deliberate one-line faults of `dv/mutants/table.csv`) and `make coverage`
(the unit and one-antenna top-level tests again under Verilator, line and
branch coverage of the RTL), and prints one closing count with the time and
CPU of each step. Tests that fail on the design as it stands are listed in
`dv/known_failures.txt` and below, and are counted apart.

Outside CI, `make test-top-large-repeats` runs the four-antenna repeats of
the drop, disable, reset, stall, gap and slip tests,
`make test-top-capacity-full-small` the alignment buffer's full run of early
slips, `make measure-*` measures the target figures in the model and
`make measure-top-*` through the RTL. `make synth` synthesizes both builds
at the slow corner (`SYNTH_BUILDS=small` for one) and prints the worst slack
of every unit, `make pnr` lays out the small build from its netlist with the
settings in `syn/`, and `make equiv-<unit>` synthesizes and lays out one unit
alone and checks both netlists against its RTL.

The commands of the simulator, synthesis, router and equivalence checker are
in `tools/`, described in `tools/README.rst`. `.ci/run` installs the Python
packages of `dv/requirements.txt`.

## Measured results

One antenna and the register reset settings unless noted. "Model" figures
come from the bit-exact reference model (`dv/model`), "RTL" figures from the
whole receiver simulated through its ports, where every decision, result
register and output beat was also compared with the model. The frequency,
EVM and sampling figures and the RTL figures were measured before fine timing
gained its late-origin rule and the fall timeout its reset value of 1,152;
under the current model no decision of their packets changes, and no packet
comes within 147 pairs of the rule or 188 samples of the timeout. `make
measure-timing` was rerun with both.

| Figure | Target | Measured | Source | Measured by |
| --- | --- | --- | --- | --- |
| FFT window inside the ISI-free prefix, 10 dB, CP 64, two-cluster indoor profile, 5,000 packets | at least 99% | 99.46% | model | `make measure-timing` |
| Same, dense 48-sample profile, 5,000 packets | at least 99% | 100.00% | model | `make measure-timing` |
| Dense profile acquired with a passing decision, 30 dB, 5,000 packets | at least 99% | 100.00% | model | `make measure-timing` |
| Same target through the receiver, 100 indoor and 100 dense packets | at least 99%, decisions identical to the model | 197 of 200 (98.5%): indoor 97 of 100, dense 100 of 100; all 200 decisions identical to the model, missed | RTL | `make measure-top-timing` |
| Longest distance from a packet's trigger to its completed plateau fall, 10 dB, 5,000 indoor and 5,000 dense packets | below the reset fall timeout of 1,152 samples | 958 samples | model | `make measure-detect-fall` |
| Coarse frequency residual, 10 dB, offsets within 8 MHz, RMS, 1,000 packets | below 44.9 kHz | 14.21 kHz | model | `make measure-frequency` |
| Residual after the long-pair correction, 99% of packets | below 44.9 kHz | 11.18 kHz | model | `make measure-frequency` |
| Same sweep through the receiver, 33 offsets from -8 to +8 MHz | below 44.9 kHz | coarse RMS 17.08 kHz (worst 34.41 kHz), after the long pair RMS 4.40 kHz (worst 9.38 kHz); 35 of 35 packets identical to the model | RTL | `make measure-top-frequency` |
| Wrap edges of the coarse estimator, -8.98 and +8.98 MHz (reported) | none | -8.98 MHz: 3.28 kHz; +8.98 MHz wraps to the other sign (17,963 kHz); model and RTL agree | RTL | `make measure-top-frequency` |
| EVM gap to the floating-point receiver, 30 dB, AWGN, 200 packets of 32 symbols | within 0.5 dB | 0.41 dB | model | `make measure-evm` |
| Same, short indoor profile | within 0.5 dB | 0.38 dB | model | `make measure-evm` |
| Same, dense 48-sample profile (reported) | none | 4.47 dB, every packet acquired | model | `make measure-evm` |
| EVM added by 40 ppm sampling offset, 10 packets of 64 symbols, 20 dB | below 0.3 dB | 0.07 dB | model | `make measure-sampling` |
| Same at 30 dB (reported) | none | 0.68 dB (floating point 0.36 dB) | model | `make measure-sampling` |
| Same, one 64-symbol packet through the receiver, 20 dB | below 0.3 dB | 0.04 dB, one early slip at the same window as the model, every beat identical to the model | RTL | `make measure-top-sampling` |
| FFT error against NumPy, -12 dBFS symbols, schedule 0x155 | within the schedule's bound | 1.7 LSB against 16.2 | RTL | `make test-fft` |
| Symbol buffer stall without a drop, CP 64 and CP 128 | doc/interface.rst | 374 and 438 cycles from any start, one more drops | RTL, both builds | `make test-top-stall-small` and the `-large` stall targets |
| Line and branch coverage of the RTL under Verilator | 90% and 90% | 98.1% and 95.1%, 55 tests under Verilator (unit and one-antenna top-level tests) | RTL | `make coverage` |
| Synthesis, slow corner, 575 MHz, small build | no negative slack | 553,719 cells, 90,583 um2; worst slack +20.9 ps (equalizer), every unit met | netlist | `make synth SYNTH_BUILDS=small` |
| Synthesis, slow corner, 575 MHz, large build | no negative slack | 1,742,330 cells, 279,463 um2; worst slack +32.8 ps (equalizer), every unit met | netlist | `make synth SYNTH_BUILDS=large` |
| Layout of the small build, slow and fast corners | every net routed, no DRC violation, no negative setup or hold slack | die 429.8 x 429.8 um, 57% utilisation, every net has wires; 533 DRC violations (116 shorts), so extraction refused it; on the global-route estimate after detailed route (netlist before the derotator's last change): slow setup +64.4 ps, hold +42.8 ps, fast setup +623.9 ps, hold +0.5 ps; missed | layout | `make pnr` |
| Equivalence of the sequencer's synthesized and routed netlists with its RTL | proved | both proved | netlist | `make equiv-rx_ctrl` |
| `make ci` wall time and CPU | half an hour on 8 cores, well inside two hours on 2 | 20.3 minutes on this 8-core machine, 152 minutes of CPU (test 59, coverage 62, proofs 15, mutants 10, lint 6); 703 checks passed | CI | `make ci` |

## Known issues

Each line names the test or target that shows it. Test cases that fail are
also in `dv/known_failures.txt`.

- The timing target is missed on the 200 packets run through the receiver
  (`make measure-top-timing`): 197 of 200 (98.5%), with three of the 100
  indoor packets starting their window a few samples early. Every decision
  equals the model's, and the model's 5,000 indoor packets give 99.46%
  (`make measure-timing`, rerun with the late-origin rule and the new fall
  timeout), so the indoor profile has little margin at the reset settings.
- A tone at a frequency that passes the short-sequence confirm (about 1.6%
  of tone frequencies at the reset fraction of 20/256, for example
  -71.875 MHz) still loses a packet that starts 486 to 1,099 samples after
  the tone's trigger, and the window returns every 1,184 samples while the
  tone lasts (`make test-top-tone-small`). The reset fall timeout of 1,152
  samples bounds this; at the old 2,048 the window ran to 1,995 samples.
- A trigger late in the short section now ends in a sync failure with reason
  `LATE` (`make test-top-late-trigger-small`), so such a packet is lost
  instead of received with its first LS1 samples on the previous increment.
- An NCO correction or a slip lands six windows after the window it was
  measured on. A packet with five or fewer data symbols therefore gets no
  long-pair frequency correction, and the tracker's corrections start later
  still (stated in doc/interface.rst).
- The EVM figures are measured over 200 packets of 32 symbols. The same
  settings over only the first 20 packets give 1.13 dB on the short profile,
  above the target, because one deeply faded bin of one packet dominates;
  one packet through the RTL (`make test-top-evm-small`) gives 0.71 dB. The
  smoothing windows shorten to one tap beside DC and at the band edges, so
  those four bins keep the full estimation noise (third review, case 5).
- At the worst timing settings that the commit check accepts, the alignment
  buffer absorbs 76 early slips of one packet, or 25 if every slip also
  holds a window issue (`make test-top-capacity-full-small`, 76 slips, about
  30 minutes, outside CI). A 1,023-symbol packet passes 76 slips above about
  116 ppm of sampling offset, beyond the 40 ppm of the specification, and
  the commit check does not bound it; the capacity assertion would then
  fire.
- Three of the pilot tracker's unit tests (`slope_drift_slips`,
  `reset_and_new_table`, `correction_across_packets`) still close the loop
  through a plant that applies corrections two or four symbols late;
  `nco_loop` and the top-level slip and correction tests use the six-window
  landing.
- The transaction-level model now holds a packet's window issue for a later
  packet's decision as the framer does (`make test-model`), but no top-level
  test reaches that case; with real packets the later decision comes about
  80 cycles or more after the last window issue.
- `make ci` runs the four-antenna build's register, packet, gap, antenna,
  mask and input tests; its repeats of the one-antenna build's drop,
  disable, reset, stall, gap and slip tests run in `make
  test-top-large-repeats` outside CI (about an hour of CPU), and the
  coverage run leaves the four-antenna top out because its Verilator model
  takes over 2,000 s of CPU to build.
- The layout of the small build misses (`make pnr`): 533 routing faults,
  116 of them shorts, almost all on M4 at pins hemmed in beside the symbol
  buffer's macros, so extraction refuses it and no extracted slack exists. A
  10 um macro halo made it worse (1,557 faults) and was taken back. Hold
  repair inserts about 100,000 buffers (15% of the cells) even at 10.7 ps of
  skew, because the 50 ps clock uncertainty also applies to hold. The reset
  input is a false path, so `rst_n` has no input delay and no recovery or
  removal check. The large build has not been laid out, the GDS is not
  merged or checked by KLayout, and the synthesized netlist has not run a
  top-level test or a reset from unknown values in the simulator.
- Equivalence of netlists with the RTL is checked for the sequencer only
  (`make equiv-rx_ctrl`), which exits 1 because the unit's own layout misses
  hold at its input ports (-118.6 ps slow, -75.3 ps fast).
- Timing closes with synthesis aiming a tenth of the period early
  (`tools/README.rst`). The synthesis tool's own layout estimate still misses
  the clock by 19 ps on the small build and meets it by 3 ps on the large
  one. Synthesis margins move between runs by up to about 100 ps in units
  that did not change: in this round the derotator showed -50.9 ps on the
  small build (correction acceptance into the increment adder) and the
  detector -2.1 ps on the large build (the antenna pair sums after the lag
  products), and both paths were then restructured without a change of
  latency.
- `make ci` has not been run on a 2-core machine. Its CPU time (152 minutes
  in the last run, see the measured results) gives about 80 minutes there if
  the steps keep both cores busy, an estimate and not a measurement; the
  coverage step's Verilator model builds are the largest single part.
- The fine-timing correlator is about 185,000 cells per antenna, three times
  the plan's estimate.
- Mutant rows 10 and 26 are waived as equivalent with their reasons; rows 14
  and 30 are proved equivalent (`dv/mutants/equivalent.csv`). Row 7's line
  was removed by the new smoother and row 31 was drawn in its place.
- Several RTL files are not yet in Verible's format (`ck_arith_pkg`,
  `ck_chest_antenna`, `ck_chest_dot`, `ck_chest_fir`, `ck_ofdm_rx`, `ck_pkg`,
  `ck_regs`).
