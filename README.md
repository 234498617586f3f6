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

which runs `make lint` (Verilator `-Wall` and slang on both builds, waivers in
`rtl/lint_waivers.vlt` with their reasons), `make elab` (the synthesis tool's
design checks on both builds: no latch, loop, undriven or multiply driven
net), `make test` (unit tests, the reference model's own tests, and the
top-level register, packet, antenna, gap, target-subset and random-state
tests on both builds), `make formal` (the SymbiYosys proofs of
`dv/formal`), `make mutants` (the deliberate one-line faults of
`dv/mutants/table.csv`) and `make coverage` (every test under Verilator,
line and branch coverage of the RTL), and prints one closing count. Tests
that fail on the design as it stands are listed in `dv/known_failures.txt`
and below, and are counted apart. Outside CI, `make measure-*` measures the
target figures in the model, `make measure-top-*` measures them through the
RTL, and `make synth` synthesizes both builds at the slow corner and prints
the worst slack of every unit.

The commands of the simulator, synthesis, router and equivalence checker are
in `tools/`, described in `tools/README.rst`. `.ci/run` installs the Python
packages of `dv/requirements.txt`.

## Measured results

One antenna and the register reset settings unless noted. "Model" figures
come from the bit-exact reference model (`dv/model`), "RTL" figures from the
whole receiver simulated through its ports, where every decision, result
register and output beat was also compared with the model.

| Figure | Target | Measured | Source | Measured by |
| --- | --- | --- | --- | --- |
| FFT window inside the ISI-free prefix, 10 dB, CP 64, two-cluster indoor profile, 5,000 packets | at least 99% | 99.46% | model | `make measure-timing` |
| Same, dense 48-sample profile, 5,000 packets | at least 99% | 100.00% | model | `make measure-timing` |
| Dense profile acquired with a passing decision, 30 dB, 5,000 packets | at least 99% | 100.00% | model | `make measure-timing` |
| Same target through the receiver, 100 indoor and 100 dense packets | at least 99%, decisions identical to the model | 197 of 200 (98.5%): indoor 97 of 100, dense 100 of 100; all 200 decisions identical to the model, missed | RTL | `make measure-top-timing` |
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
| Line and branch coverage of the RTL under Verilator | 90% and 90% | 97.7% and 95.1%, 80 tests under Verilator | RTL | `make coverage` |
| Synthesis, slow corner, 575 MHz, small build | no negative slack | 559,362 cells; worst slack +20.6 ps (derotator), every unit met | netlist | `make synth` |
| Synthesis, slow corner, 575 MHz, large build | no negative slack | 1,740,346 cells; worst slack +15.7 ps (equalizer), every unit met | netlist | `make synth` |

## Known issues

Each line names the test or target that shows it. Test cases that fail are
also in `dv/known_failures.txt`.

- The timing target is missed on the 200 packets run through the receiver
  (`make measure-top-timing`): 197 of 200 (98.5%), with three of the 100
  indoor packets starting their window a few samples early. Every decision
  equals the model's, and the model's 5,000 indoor packets give 99.46%
  (`make measure-timing`), so the indoor profile has little margin at the
  reset settings.
- The re-arm now resumes the detector at a stated pair (`make
  test-top-rearm-small`), but its short-packet case starts the next packet
  too late to test the packet-end rule, and the sequencer's resume-pair sum
  has not been through `make synth` yet.
- A trigger late in the short section can place the derotator's phase origin
  after the start of the LS1 window, so the first LS1 samples keep the
  previous increment while the decision still passes (third review, case 2).
  No test drives it yet.
- With the confirm fraction at its reset value of 20/256, about 1.6% of tone
  frequencies pass the confirm, and such a tone holds the detector until the
  fall timeout, so a packet that starts during that time is lost (third
  review, case 3). No test drives it yet.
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
- The framer's slip acknowledgement and window-move properties are checked in
  simulation only; their proofs did not finish at any size tried
  (`dv/formal/framer/framer_slip_open.sby`, not in `make formal`). The
  proved discard property runs at two-bit symbol counts, where no slip is
  accepted.
- The alignment buffer's capacity paragraph quotes a worst case that the
  commit check refuses; the worst accepted case leaves much less room for
  early slips, and no test drives it (third review, case 6).
- The tracker's unit test `nco_loop` closes the loop through a plant that
  applies corrections four symbols late, not the six-window landing (third
  review, case 7); the top-level slip and correction tests close the real
  loop.
- The transaction-level model handles packets one after another, so a next
  packet's decision landing in the cycle after the previous packet's slip
  acceptance would not hold that packet's window issue as the framer's rule
  and the model's cycle-level framer stage do. No test reaches it.
- The specification does not yet settle whether a slip in the same cycle as
  an abort is accepted, whether a masked antenna's saturated samples are
  counted, or whether valid disagreements are counted while the receiver is
  disabled; the tests avoid these cases.
- The simulator warns that `corr_q` in the detector's confirm correlator is
  written from two `always_ff` blocks (element 0 and the delay line behind
  it).
- Timing closes with synthesis aiming a tenth of the period early
  (`tools/README.rst`); without that, the restructured RTL still showed up
  to -159 ps by netlist timing. Synthesis margins move between runs by up to
  about 100 ps in units that did not change, and the synthesis tool's own layout estimate of the large
  build missed the clock by 12 ps in the detector's plateau test in the last
  run, while the netlist timing per unit met.
- `make ci` took 60 minutes on this 8-core machine (lint 7, tests 23,
  proofs 5, mutants 4, coverage 21) and 338 minutes of CPU, so it misses the
  half-hour aim and a 2-core machine would exceed CI's two hours. The
  coverage step runs every test a second time under Verilator (145 minutes
  of CPU, the four-antenna top alone 36 minutes to build), which is the
  place to cut.
- The customer's corner cases of a strongest path past half the prefix and
  of a false trigger on noise before a packet have no directed top-level
  test; they occur only among the random packets of the timing measurement
  and the stuck-antenna test.
- `make pnr`, the equivalence check of a routed netlist, and the top-level
  test of the synthesized netlist do not exist yet.
- The fine-timing correlator is about 185,000 cells per antenna, three times
  the plan's estimate.
- Mutant rows 10 and 26 are waived as equivalent with their reasons; rows 14
  and 30 are proved equivalent (`dv/mutants/equivalent.csv`). Row 7's line
  was removed by the new smoother and row 31 was drawn in its place.
- `rtl/ck_framer.sv` is not fully in Verible's format; reformatting it would
  change the text of a mutant row.
