# Hoheria-OFDMRX

Hoheria-OFDMRX is an LTE downlink synchronization, channel-estimation and equalization
subsystem for a handheld network timing scanner, written in SystemVerilog for ASAP7 with one
clock at 337.92 MHz (11 cycles per 30.72 Msps sample). It searches two 20 MHz carriers on two
antennas each for the three primary synchronization roots, confirms cells by their secondary
synchronization signal, tracks the frame timing of each cell to 1/256 sample and its frequency
to 1/65,536 subcarrier, and writes one 64-byte record per cell and slot into a host ring by
DMA. A receiver variant adds a 2x2 equalizer for one serving cell.

```
 sample ports ──► ingress ──► capture store ──► window reader ──► FFT ──► post-FFT ──► SSS detector
 (AXI4-Stream)   time base      (per stream)    + rotator          ▲ │                ├──► channel estimator ──► tracking loops
 1PPS ─────────►    │                                ▲              │ │                └──► equalizer (receiver)
                    ▼                                │              │ └─► CIR taps ──► channel estimator
             search decimator ──► PSS searcher   window scheduler ◄─┘ CIR jobs
                                       │          ▲   ▲
                                       ▼          │   └── CP correlator (reads through the window reader)
                                 peak list ──► cell control ◄── registers (AXI4-Lite) ──► interrupts
                                                    │
                                                    ▼
                                           report DMA (AXI4 master) ──► host ring
```

The interface, the register map and the record are specified in `doc/interface.rst`, the
microarchitecture in `doc/architecture.rst`, and each unit in its own page under `doc/`.
`sw/hoh_ofdmrx_regs.h` is the register header for software.

## Status

Every unit of the scanner is built in its final microarchitecture and passes its own
self-checking unit tests in the simulator, with bound assertion checkers on. The units are
integrated in `hoh_ofdmrx_core` and the scanner top `hoh_scanner_top` (`rtl/hoh_scanner.f`),
which passes lint (Verilator `-Wall`, slang) and the design check of synthesis (no latch, loop,
undriven or multiply driven net), and a directed top-level smoke test (`make test-top_smoke`).
The class-based end-to-end tests of the scanner (`dv/unit/toptest/`, framework in `dv/tb/`)
compare every record in the host ring against the reference model and the planted truth. A
seeded cell at 1.4 MHz is tracked with correct records and the fixed record latency
(`make test-top_seeded_track`), also across a reset in mid-traffic (`top_reset_traffic`) and
under random AXI4 backpressure (`top_backpressure`). The cold-search path from a peak list
to tracking (`top_smoke_1m4`) and the DR6 case (`top_pending_delay`) still fail and are listed
as known issues.

| unit group | modules | unit tests |
|---|---|---|
| leaf library | RAM wrappers over the ASAP7 macros, synchronizers, FIFO, CORDIC, divider, square root, dB converter | `lib_*` |
| front end | time base with PPS capture, ingress with gap, overrun and overflow marking, capture store | `frontend_*` |
| search | halfband and third-band decimator, PSS replica generator, PSS searcher with peak list | `search_*` |
| FFT | shared 128 to 2048 and 1536 point FFT, fixed latency for every size | `fft_*` |
| scheduling | job generator, EDF queue with reservations, window reader, rotator, FFT input mux | `sched_*` |
| post-FFT | IFO shift, common phase, ramp, element extraction | `post_*` |
| estimation | CP correlator, SSS detector, channel estimator, tracking loops | `cp_*`, `sss_*`, `chanest_*`, `loop_*` |
| control | cell table and confirmation, record assembly, registers, interrupts, report DMA | `ctrl_*` |
| top | core and scanner top | `top_*` |

The receiver variant (`hoh_receiver_top`) and its 2x2 equalizer are not built yet. The stated
performance targets of the requirements (frame timing, frequency, acquisition and load) are
not measured yet; see the known issues.

## Running

```
make -j$(nproc) lint elab
make test
```

These are the test commands that CI runs (`.ci/run`, which first installs what is missing,
SciPy among it). Lint and the design check run side by side. `make test` runs every unit test on fixed seeds with assertions on and prints
one line per test and a closing `N passed, N failed` line; a failing test listed in
`dv/known_issues.txt` is reported as KNOWN and does not fail the run. `make test-<name>` runs
one test, and `SIMULATOR=verilator` runs the same testbench in Verilator. `make mutants` runs
the mutation table of `dv/mutants/` for the units listed in `dv/mutants/enabled.txt` (also part
of `make test`). `make synth-unit UNIT=<module>` synthesizes one unit at the slow ASAP7 corner.
The tools and the steps they run are listed in `tools/README.rst`.

| folder | contents |
|---|---|
| `rtl/` | the design, one folder per unit group, each with `files.f` and `chk.f` (bound checkers) |
| `dv/model/` | the floating-point reference model and waveform generator (NumPy, SciPy) |
| `dv/tb/` | the class-based top-level testbench framework |
| `dv/unit/` | unit testbenches and their make fragments |
| `dv/mutants/` | the mutation table, its scripts and equivalence proofs |
| `doc/` | reference manuals (reStructuredText) |
| `syn/` | synthesis constraints |
| `sw/` | the register header |
| `tools/` | everything specific to the simulator, synthesis, layout and equivalence tools |

## Measured results

Each figure names the make target that measured it. Figures of the whole design at the
requirements' targets do not exist yet.

| quantity | result | requirement | measured by |
|---|---|---|---|
| FFT SQNR against NumPy, full-scale random input | 77.6 to 84.4 dB at 128 to 2048 points, 72.1 dB at 1536, forward and inverse | at least 65 dB | `make test-fft_sqnr` |
| FFT latency | 2,116 cycles for every size and direction | fixed | `make test-fft_latency` |
| FFT alone, slow corner, 2,959 ps | +817.8 ps worst setup slack, 151,110 cells | met | `make synth-unit UNIT=hoh_fft` |
| other unit tops, slow corner, 2,959 ps | worst setup slack +352 ps (`hoh_cp_corr`) or better, table in `doc/timing.rst` | met | `make synth-unit UNIT=<module>` |
| rotator spurs below the carrier | 106.8 dB | at least 80 dB | `make test-sched_rotator_sfdr` |
| search decimator | passband within 0.043 dB, aliases at most -60.7 dB | design targets 0.05 dB and 50 dB | `make test-search_decim_response` |
| first path, noise-free single path after bias correction | within 6/4096 sample | 1/64 sample | `make test-chanest_first_path` |
| simulator speed, FFT unit testbench | 14,600 to 18,600 cycles/s (Verilator 48,000 to 81,000) | | `make test-fft_mixed`, `make test-fft_sqnr` |
| simulator speed, testbench framework alone | 166,000 to 185,000 cycles/s (Verilator 15,000 to 16,400) | | `make test-tb_framework_speed` |
| CI run (`make lint test elab`) on 8 cores | about 26 minutes, most of it the end-to-end tests | about ten minutes | `.ci/run` |

The mutation table holds 30 deliberate one-line faults across the units (15 in control logic).
Every unit's rows are enabled and run in `make test`: each mutant is killed by the test named
in its row, two are proved equivalent with eqy (`dv/mutants/eqy/`), and two are waived with
their reasons in the table.

## Known issues

A failing test listed here runs in `make test` and is reported as KNOWN, with its reason in
`dv/known_issues.txt`.

| issue | reason |
|---|---|
| Cold search to tracking fails end to end (`top_smoke_1m4`, `top_pending_delay`) | after table-ready of a cell found by search the channel estimator's checker reports an overwritten slot and a grid pair handed over twice, confirmation takes about 11 ms, and records after a delayed table-ready have named the previous radio frame and been released late; the cases are in `dv/known_issues.txt` |
| Confirmation rotator sign | the confirmation engine forms its hypothesis and fractional-offset words with the sign the seed path used before its fix, which differs from the model; not yet checked against the model |
| Performance targets not measured | frame timing RMS (1/16 sample single path, 1/4 sample three-path), frequency RMS (0.01 subcarrier), acquisition at 1.4 MHz and 0 dB, false cells on noise, and full load with FFT occupancy have no passing top-level test yet, and the planned `make measure` target does not exist |
| Receiver variant not built | `hoh_receiver_top`, the 2x2 MMSE and MRC equalizer and the element stream are specified in `doc/interface.rst` but not implemented; the rule for held symbols without a following reference symbol exists only in the manuals and the model |
| Reference model misses targets with the specified methods | the model shows the first-local-maximum rule failing the three-path target when paths are closer than the main lobe, the reset loop gains missing 1/16 sample after a 0.4 sample seed error, noise reading high at high SNR, first-path jumps at 1.4 MHz and 0 dB, and 6 of 8 acquisitions at 0 dB (`doc/model.rst`) |
| Coverage, formal and sign-off targets | line and branch coverage is not measured; `make formal` runs two scheduler proofs (one bounded at depth 18 with 4-bit words) outside CI; `make synth` of the full design, `make pnr`, equivalence and gate-level runs are not set up |
| Full scanner synthesis | one run of the whole scanner before the EDF queue fix missed the clock by 11 ns on the queue counts; it has not been rerun, and `hoh_chan_est` has not been synthesized on its own |
| Memory above the plan | the FFT uses about 620 kbit against the plan's 330 kbit, and the CP correlator's accumulators about 2 Mbit, which the plan did not budget |
| Measurement backpressure | the channel estimator has no ready from the tracking loops; the core checker asserts the loops never refuse, which rests on the load budget rather than a deadline |
| Capture write starvation | a reader that kept the buffered write's bank busy for a whole sample period would lose the write; the capture store's checker asserts it never happens, and the window reader's patterns free every bank within two cycles |
| Rule exceptions | some combinational constant multiplies in the cell control, CORDIC and channel-estimator adders wider than 32 bits, and files over about 600 lines (`hoh_ofdmrx_core`, `hoh_chan_path`, `hoh_regs`, `hoh_record_asm`, `hoh_sss_detect`) remain; every unit top meets the clock in synthesis |
| Unit tests written by the designers | the unit testbenches' models were written by each unit's designer; only the reference model, the testbench framework and the top-level tests were written without reading the RTL |
| CP correlator contexts | two confirmations can average CP at once; a third is dropped and counted |
| SSS detection latency | 1,465 to 1,468 cycles for four positions, above the plan's figure of about 1,400 |
| Loop commands held per cell | a loop command waits while any window of its cell is in flight, not only windows using the old parameters |

