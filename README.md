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
  with interpolation, corrections applied at window starts with a version
  number that travels in the window tag.
- Fine timing: 512-tap correlator per antenna against the 2-bit long
  sequence, energy window of 1 to 64 samples, argmax over LS1, polarity and
  power checked exactly one period after the strongest LS1 path, LS2 search,
  back-off into the prefix.
- Alignment buffer and framer: windows paced by the framer, odd starts,
  slips, two packet contexts for back-to-back packets.
- Streaming radix-2^2 FFT, two samples per clock per antenna, per-stage
  scaling schedule, block exponent and overflow flag.
- Channel estimator: least squares on LS1 and LS2, residual frequency from the
  long pair, FIR smoothing of up to nine taps around a per-packet phase slope.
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
net), `make test` (unit tests, the reference model's own tests and the
top-level tests) and `make mutants` (the deliberate one-line faults of
`dv/mutants/table.csv`), and prints one closing count. Tests that fail on the
design as it stands are listed in `dv/known_failures.txt` and below, and are
counted apart. `make synth` synthesizes both builds at the slow corner and
prints the worst slack of every unit; it runs outside CI.

The commands of the simulator, synthesis, router and equivalence checker are
in `tools/`, described in `tools/README.rst`. `.ci/run` installs the Python
packages of `dv/requirements.txt`.

## Measured results

The receiver-level figures come from the bit-exact reference model
(`dv/model`), whose stages follow the arithmetic specification. The RTL
matches that model bit for bit on the top-level packet tests that pass, but
the target figures themselves have not yet been measured on the RTL over the
full packet counts. One antenna, register reset settings.

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| FFT window inside the ISI-free prefix, 10 dB, CP 64, indoor profile, 5,000 packets | at least 99% | 99.54% (model) | `make measure-timing` |
| Same, through the RTL fine-timing unit, 200 indoor packets at 10 dB | identical decisions | 200 of 200 inside the ISI-free prefix, every decision equal to the unit's bit-exact model | `make test-timing` |
| Coarse frequency residual, 10 dB, offsets within 8 MHz, RMS | below 44.9 kHz | 14.21 kHz (model) | `make measure-frequency` |
| Residual after the long-pair correction, 99% of packets | below 44.9 kHz | 11.16 kHz (model) | `make measure-frequency` |
| EVM gap to the floating-point receiver, 30 dB, AWGN | within 0.5 dB | 0.43 dB (model) | `make measure-evm` |
| EVM gap, 30 dB, short indoor profile | within 0.5 dB | 0.64 dB, missed (model) | `make measure-evm` |
| EVM gap, 30 dB, dense 48-sample profile (reported) | none | 3.35 dB, 3 of 20 packets not acquired (model) | `make measure-evm` |
| EVM added by 40 ppm sampling offset, 64 symbols, 20 dB | below 0.3 dB | 0.05 dB (model) | `make measure-sampling` |
| Same at 30 dB (reported) | none | 0.66 dB (model; floating point 0.36 dB) | `make measure-sampling` |
| FFT error against NumPy, -12 dBFS symbols, schedule 0x155 | within the schedule's bound | 1.8 LSB against 16.2 | `make test-fft` |
| Symbol buffer stall without a drop, CP 64 and CP 128 | doc/interface.rst | 374 and 438 cycles from any start, one more drops | `make test-top-stall-small` |
| Line and branch coverage of the RTL under Verilator | 90% and 90% | 97.8% and 94.4% | `make coverage` |
| Synthesis, small build, slow corner, 575 MHz | no negative slack | 515,378 cells; worst slack -150 ps in the detector (see known issues) | `make synth` |

## Known issues

Each line names the test or target that shows it. Test cases that fail are
also in `dv/known_failures.txt`.

- Input gaps change the output: the derotator's phase origin after
  acquisition and the window at which an NCO correction lands are counted in
  clock cycles, so the same packet with input gaps gives slightly different
  values (`top_packets_small.input_gaps_and_random_ready`, listed). The design
  review's gap test is therefore not met.
- The EVM target on the short indoor profile is missed in the model (0.64 dB
  against 0.5 dB with the reset smoothing windows); AWGN meets it.
- The target figures are measured in the model only. The RTL runs the
  fine-timing unit over 200 packets and whole packets through the top level
  bit for bit, but not the 200-packet timing count, the frequency or the EVM
  figures through the top level.
- Timing is not closed: `make synth` on the small build reports negative
  slack by its netlist timing in the detector (-150 ps, short-sequence
  confirm and CORDIC), pilot tracker (-109 ps), channel estimator (-86 ps),
  FFT rotator (-80 ps, the complex multiplier's final adds) and equalizer
  (-70 ps), while the tool's own layout estimate reports the clock met with
  29 ps to spare. The large build has not been synthesized, and `make pnr`
  and the equivalence check of a routed netlist do not exist yet.
- The fine-timing correlator is about 185,000 cells per antenna, three times
  the plan's estimate.
- The derotator's window grid does not follow slips, so after a slip an NCO
  correction lands one sample away from the window start.
- Coverage (`make coverage`) meets its target (97.8% of lines and 94.4% of
  branches in the last full run), but three tests fail under Verilator only,
  so their data is left out: `formal_sva_out_buffer` asserts on a packet start
  in an open packet, `formal_sva_regs` does not finish, and
  `top_errors_small.enable_cleared_mid_packet` delivers 383 of the 384
  committed beats where the project's simulator delivers all 384. The last
  one may be a real fault that only Verilator's scheduling reaches; it has not
  been investigated (listed as `coverage`).
- `make ci` takes about 25 minutes on 8 cores. The large top-level build
  under Verilator took 681 s on a loaded 8-core machine, against the coverage
  script's 1,200 s limit per build, so a 2-core machine may exceed it.
- Mutant row 30 (fine timing's running sum) survives; it is believed
  equivalent, and its proof did not finish (`dv/mutants/known_survivors.csv`).
  Rows 10 and 26 are waived as equivalent with their reasons.
- The top-level packet tests run on the small build only; the large build
  runs the register tests at the top level and its units' own tests.
- Some formal properties are proved at reduced sizes only
  (`dv/formal/README.rst` lists each with its size).
- `rtl/ck_pilot_track.sv` is past the size at which the house style splits a
  file.
