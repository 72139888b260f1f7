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
 1PPS ─────────►    │                                ▲              │ │                └──► equalizer (receiver) ──► element stream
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

## Builds

| build | top | file list | streams | cells | equalizer |
|---|---|---|---|---|---|
| scanner | `hoh_scanner_top` | `rtl/hoh_scanner.f` | 4 (two carriers, two antennas) | 8 per carrier | no |
| receiver | `hoh_receiver_top` | `rtl/hoh_receiver.f` | 2 (one carrier) | serving cell and three neighbours | 2x2 MMSE or MRC |

Both builds share `hoh_ofdmrx_core` and pass lint (Verilator `-Wall`, slang) and the design
check of synthesis (no latch, loop, undriven or multiply driven net).

## Status

Every unit is built in its final microarchitecture and passes its own self-checking unit tests
with bound assertion checkers on. The class-based end-to-end tests (framework in `dv/tb/`)
compare every record in the host ring against the reference model and the planted truth, and
check the record latency at every record. What works at the top level:

- cold search at 1.4 MHz: one FDD cell found by search, confirmed, answered by firmware and
  tracked with records at the fixed latency (`top_smoke_1m4`, whose run now ends before the cell
  locks, listed below);
- seeded tracking, reset in mid-traffic and random AXI4 backpressure on the records
  (`top_seeded_track`, `top_reset_traffic`, `top_backpressure`);
- one cell at every bandwidth from 1.4 to 10 MHz (`top_bw_1m4_3m`, `top_bw_5m_10m`), and at 15 and
  20 MHz, 15 MHz through the 1536-point transform and the third-band stage, with one delay-spread
  mismatch listed below (`top_bw_15m_20m`);
- planted offsets of exactly +0.5 and -0.5 subcarrier (`top_offset_half`), and a gap and a
  converter overflow inside an FFT window (`top_gap_window`);
- ring full, the CIR snapshot and each carrier's soft reset alone in mid-traffic with an
  access and a beat in the first cycle after it (`top_ring_full`, `top_snapshot`,
  `top_soft_reset_each`);
- the receiver top with its element stream (`top_rx_smoke`) and the QPSK MRC element EVM
  against the model (`top_rx_evm_qpsk_mrc_1m4`).

The SSS detector estimates the PSS channel of the three roots jointly, so that the three
aligned sectors of one site are identified (unit test `sss_sectors`). The channel estimator
measures noise on the pilots, finds the first path against the window noise with a
leading-edge fraction, and the loops declare lock on settled errors. The failing top-level
tests and the targets still unmeasured are in the known issues below.

## Running

```
make -j$(nproc) lint elab
make test
```

These are the test commands that CI runs (`.ci/run`, which first installs what is missing,
SciPy among it). Lint and the design check run side by side. `make test` runs every unit and
top-level test on a fixed seed with assertions on and prints one line per test and a closing
`N passed, N failed` line. A failing test listed in `dv/known_issues.txt` is reported as
KNOWN and does not fail the run. `make test-<name>` runs one test, and `SIMULATOR=verilator`
runs the same testbench in Verilator. `make mutants` runs the mutation table of
`dv/mutants/` for the units listed in `dv/mutants/enabled.txt` (also part of `make test`).

Outside CI, `make measure` runs the long top-level runs and seed sets listed in `MEASURES`
(two frames of tracking at every bandwidth, full load, cells found by search, the receiver's
EVM sweep) and prints each figure beside its requirement. `make synth` synthesizes every
shipped build at the slow ASAP7 corner and prints figures by unit, and
`make synth-unit UNIT=<module>` synthesizes one unit. The tools and the steps they run are
listed in `tools/README.rst`.

| folder | contents |
|---|---|
| `rtl/` | the design, one folder per unit group, each with `files.f` and `chk.f` (bound checkers) |
| `dv/model/` | the floating-point reference model and waveform generator (NumPy, SciPy) |
| `dv/tb/` | the class-based top-level testbench |
| `dv/unit/` | unit testbenches and the make fragments of every test |
| `dv/mutants/` | the mutation table, its scripts and equivalence proofs |
| `dv/formal/` | scheduler proofs (`make formal`, outside CI) |
| `doc/` | reference manuals (reStructuredText) |
| `syn/` | synthesis constraints |
| `sw/` | the register header |
| `tools/` | everything specific to the simulator, synthesis, layout and equivalence tools |

## Measured results

Each figure names the make target that measured it. The requirements' figures for timing,
frequency, acquisition and false cells have not been measured on the design yet.

| quantity | result | requirement | measured by |
|---|---|---|---|
| FFT SQNR against NumPy, full-scale random input | 77.6 to 84.4 dB at 128 to 2048 points, 72.1 dB at 1536, forward and inverse | at least 65 dB | `make test-fft_sqnr` |
| FFT latency | 2,116 cycles for every size and direction | fixed | `make test-fft_latency` |
| record latency | exactly D_bw of `doc/interface.rst` at every record, all six bandwidths | fixed per bandwidth | `make test-top_bw_1m4_3m`, `-top_bw_5m_10m`, `-top_bw_15m_20m` |
| seeded 1.4 MHz cell, timing RMS after lock | 0.0037 sample | | `make test-top_seeded_track` |
| cold search at 1.4 MHz | PENDING 6.2 ms after the first peak list; before the lock-rule change, 8 records after lock with 0.0228 sample timing RMS and 0.00033 subcarrier frequency RMS | | `make test-top_smoke_1m4` |
| offsets of exactly +0.5 and -0.5 subcarrier | one integer part, no toggling, frequency RMS 0.00015 and 0.00021 subcarrier | at most 0.01 | `make test-top_offset_half` |
| full load, 16 seeded cells at 20 MHz, three slots | no deadline drop, `FFT_BUSY` 71.7 % of a one-slot window (it counts the FFT latency of every job) | no drop over two frames | `make test-top_load_spread` |
| CIR snapshot against the model | taps 52.8 dB inside the error limit | | `make test-top_snapshot` |
| equalized elements, QPSK MRC, 1.4 MHz, 10 dB | EVM -11.09 dB, model -11.09 dB | within 0.5 dB | `make test-top_rx_evm_qpsk_mrc_1m4` |
| equalizer against NumPy | fixed-point error 60 to 78 dB below the signal | | `make test-eq_mmse` and the other `eq_*` tests |
| SSS detection latency | 1,467 to 1,470 cycles for four positions, 459 for one | | `make test-sss_all_candidates` |
| rotator spurs below the carrier | 106.8 dB | at least 80 dB | `make test-sched_rotator_sfdr` |
| search decimator | passband within 0.043 dB, aliases at most -60.7 dB | design targets 0.05 dB and 50 dB | `make test-search_decim_response` |
| whole scanner, slow corner, 2,959 ps | worst setup slack -417.7 ps (seven units miss), 1,000,993 cells, 786 macros, run before the FFT reorder and CP correlator changes | met | `make synth SYNTH_EFFORT=medium` |
| FFT alone, slow corner, 2,959 ps | +124.8 ps worst setup slack, 115,032 cells | met | `make synth-unit UNIT=hoh_fft` |
| CP correlator alone, slow corner, 2,959 ps | +1,465.7 ps worst setup slack, 93,297 cells | met | `make synth-unit UNIT=hoh_cp_corr` |
| measurement burst of 16 aligned cells into the loops | served in 1,634 cycles (at most 102 a measurement) against 86,528 before any cell can send again | no refusal | `make test-meas_aligned_burst` |
| receiver, slow corner, 2,959 ps | worst setup slack -4,020.4 ps (eight units miss), 855,280 cells, 742 macros | met | `make synth SYNTH_EFFORT=medium` |

The estimator methods were chosen on the reference model, whose probes (`python3
dv/model/probes.py`, outside CI) give 0.0022 to 0.0043 sample timing RMS for a single path
at 20 MHz and 10 dB, 0.174 sample for the three-path channel, at most 0.00047 subcarrier
frequency RMS at 5 dB, power, noise and SINR means within 0.52 dB of the planted values, and
8 of 8 acquisitions at 1.4 MHz and 0 dB. These are model figures, not measurements of the
design.

The mutation table holds deliberate one-line faults across the units, kept in
`dv/mutants/mutants.tsv`. Every enabled unit's rows run in `make test`, and each is killed by
the test named in its row, proved equivalent with eqy (`dv/mutants/eqy/`) or waived with its
reason in the table (two waivers).

## Known issues

A failing test listed here runs in `make test` and is reported as KNOWN, with its reason in
`dv/known_issues.txt`.

| issue | reason |
|---|---|
| Targets not measured on the design | frame timing RMS (1/16 sample single path, 1/4 sample three-path), frequency RMS at 5 dB, acquisition at 1.4 MHz and 0 dB and false cells on noise have no top-level run in `make measure` yet; only model figures exist |
| `top_smoke_1m4` | with the settled-error lock rule a cell locks about 30 slots after loading, and the three-frame run leaves 28 slots after table-ready, so the checks against the planted frame start and offset never run; search, confirmation and the latency of every record pass |
| `top_pending_delay` | the delayed table-ready case was fixed at unit level (`ctrl_load_frame`, `sched_catch_up`) but the top-level test has not passed yet |
| `top_wrap_pps` | no record is written after the radio frame that holds the 48-bit index wrap |
| `top_dma_error` | the ring stops, counts and resumes on an error response, but `IRQ.DMA_ERROR` is never set |
| `top_irq` | a cell sent to LOST by an unmeasured slot is never measured again |
| `top_load_spread`, `top_soft_reset_load` | the delay spread of some records differs from the model's at a record SINR near 0.5 dB (eight equal cells per carrier); no job is dropped |
| `top_bw_15m_20m` | since the change of the first-path and noise thresholds, the delay spread of one 20 MHz record during acquisition (SINR 14.1 dB) differs from the model's by 69/256 sample, beyond the 64/256 tolerance; the test passed before that change |
| `top_sectors_1m4` | the energy-normalized search metric of each of three equal aligned sectors is at most a third of a lone cell's, so none reaches the peak list at the reset detection threshold |
| receiver element SINR (`top_rx_evm_64qam_mmse_20m`, `top_rx_backpressure`) | estimates and EVM agree with the model, but the MMSE element SINR reads about 13.7 dB high, and `EQ_DROPS` counts 14 where the test sees 11 symbols missing |
| `top_rx_seeded` | a neighbour with no first path in a slot is NO_MEAS in the model and measured in the design; the interface manual does not decide it |
| noise with long delay spread | the pilot second difference keeps part of a late path, so a path 46 samples late reads the noise 9.6 dB high at 25 dB SNR (`noise_delay_spread`) |
| Whole-design timing | the last `make synth` misses 2,959 ps in seven scanner units (FFT reorder read enable and CP correlator macro address, both changed since and meeting the clock alone, channel estimator, tracking loop, confirmation sequencer, SSS detector, EDF queue) and eight receiver units (equalizer symbol buffers -460 ps); paths in `doc/timing.rst`; no layout, hold, equivalence or gate-level run |
| Tests written but not run | full-load runs over two frames with one cell per carrier found by search, spread and aligned, two same-root cells three samples apart, the extended-prefix TDD beside normal-prefix FDD carriers, the receiver's TDD, reset and cold-search runs, the EVM sweep and `top_sectors_20m` are in `make measure` or its fragments and have not completed a run |
| Equalizer mutants | the equalizer's rows are drawn but the unit is not enabled, because one mutant (the square-root-of-two constant plus one) survives every test |
| Three-sector limits | a sector 3 dB or more below the strongest of its site gets the right identity with too little confidence, and at 20 MHz a second detection on one PSS occurrence is retried from a later peak list, because the detector takes one request at a time |
| Coverage and formal | line and branch coverage is not measured; `make formal` runs two scheduler proofs (one bounded at depth 18 with 4-bit words) outside CI |
| Rule exceptions | some combinational constant multiplies in the cell control, CORDIC and channel-estimator adders wider than 32 bits, and files over about 600 lines (`hoh_ofdmrx_core`, `hoh_chan_path`, `hoh_track_loop`, `hoh_eq_capture`) remain |
| Unit tests written by the designers | the unit testbenches' models and the estimator changes to the reference model were written by the units' designers; the top-level tests were written without reading the RTL |
| CP correlator contexts | two confirmations can average CP at once; a third is dropped and counted |
| Memory above the plan | the FFT holds about 404 kbit against the plan's 330 kbit (reason in `doc/fft.rst`) |
| Late loop commands | the loop sets a command's index to the next slot start, so a command that arrives late leaves windows at or after that index on the old parameter set |
