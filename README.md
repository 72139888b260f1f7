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
compare every record in the host ring against the reference model and the planted truth, check
the record latency at every record, and predict each cell's lock state from the settled error
sums of the tracking-loop manual. What works at the top level:

- cold search at 1.4 MHz: one FDD cell found by search, confirmed, answered by firmware and
  tracked to LOCKED, with frame start and frequency checked against the planted cell
  (`top_smoke_1m4`, four frames with `LOCK_SLOTS` set to 8), and firmware answering after the
  next search cycle with no second entry for the cell (`top_pending_delay`);
- seeded tracking, reset in mid-traffic and random AXI4 backpressure on the records
  (`top_seeded_track`, `top_reset_traffic`, `top_backpressure`);
- one cell at every bandwidth from 1.4 to 20 MHz, 15 MHz through the 1536-point transform and
  the third-band stage (`top_bw_1m4_3m`, `top_bw_5m_10m`, `top_bw_15m_20m`);
- planted offsets of exactly +0.5 and -0.5 subcarrier (`top_offset_half`), a gap and a
  converter overflow inside an FFT window (`top_gap_window`), and the 48-bit index wrap with
  PPS on the cycle a window closes (`top_wrap_pps`);
- 16 seeded cells on two 20 MHz carriers for three slots with no deadline drop, a soft reset of one carrier and
  the disabling of one carrier under that load, the other carrier's records going on with no
  gap (`top_load_spread`, `top_soft_reset_load`, `top_disable_load`);
- an error response to a record burst (the ring stops with its status and interrupt until
  cleared), ring full, interrupt status, enables and write-1-to-clear (`DEADLINE_DROP` in its
  unit test only), a LOST cell
  measured again, the CIR snapshot, and each carrier's soft reset alone in mid-traffic with an
  access and a beat in the first cycle after it (`top_dma_error`, `top_ring_full`, `top_irq`,
  `top_snapshot`, `top_soft_reset_each`);
- the receiver top: element stream, QPSK MRC and 64QAM MMSE element EVM and SINR against the
  model, TDD with the default subframe mask, hard and soft reset in mid-stream, interrupts,
  sink backpressure with whole-symbol drops, and three seeded neighbours (`top_rx_smoke`,
  `top_rx_evm_qpsk_mrc_1m4`, `top_rx_evm_64qam_mmse_20m`, `top_rx_tdd`, `top_rx_reset`,
  `top_rx_irq`, `top_rx_backpressure`, `top_rx_seeded`).

Outside CI, two same-root cells three samples apart at 20 MHz give the stronger cell's identity
and no wrong or second entry (`make test-top_same_root_close`), and 16 aligned cells at
20 MHz ran two frames with no deadline drop (`make measure-load_aligned`, listed below for its
other checks). The failing top-level tests and the targets not yet met or measured are in the
known issues below.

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
The summary gives each test's simulation time in seconds.

Outside CI, `make measure` runs the long top-level runs and seed sets listed in `MEASURES`
(two frames of tracking at every bandwidth, full load, cells found by search, the receiver's
EVM sweep) and prints each figure beside its requirement. `make synth` synthesizes every
shipped build at the slow ASAP7 corner and prints figures by unit, and
`make synth-unit UNIT=<module>` synthesizes one unit. `make formal` runs the scheduler proofs.
`make coverage` runs the unit tests in Verilator and gives the RTL's line and branch coverage
without the bound checkers (it needs Debian's `lcov`). The tools and the steps they run are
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

Each figure names the make target that measured it. Runs of `make measure` name the design they
ran on where the design changed after them.

| quantity | result | requirement | measured by |
|---|---|---|---|
| frame timing RMS, 20 MHz, three paths at 0, 3.3 and 9.9 samples (-3, 0, -6 dB), 10 dB | 0.078 sample over 60 records after lock (two cells of 30), on the design before the delay-spread weighting | at most 1/4 sample | `make measure-target_multipath` |
| frame timing RMS, 20 MHz, single path, 10 dB | no figure: the run on the design before the loop's carry fix lost one cell at a 2^24 sample boundary | at most 1/16 sample | `make measure-target_timing` |
| frequency RMS at 5 dB, 20 and 1.4 MHz, offsets to +-2.2 subcarrier | not measured | at most 0.01 subcarrier | `make measure-target_freq_ends` and two more |
| acquisition at 1.4 MHz and 0 dB | one trial of eight run: right identity, frame timing within 0.035 sample, in a record 20.1 ms after the first sample | 7 of 8 within 25 ms | `make measure-target_cold_2` (full set `make measure-target_cold`, not run) |
| false cells, noise only, 20 ms | one run of eight: no cell confirmed | at most one over eight runs | `make measure-target_cold_2` |
| full load, 16 aligned seeded cells at 20 MHz, two frames | no deadline drop, `FFT_BUSY` 51.9 % of a 10 ms window (it counts each job's FFT latency too) against the plan's 48.5 % | no drop, occupancy reported | `make measure-load_aligned` |
| FFT SQNR against NumPy, full-scale random input | 77.6 to 84.4 dB at 128 to 2048 points, 72.1 dB at 1536, forward and inverse | at least 65 dB | `make test-fft_sqnr` |
| FFT latency | 2,116 cycles for every size and direction | fixed | `make test-fft_latency` |
| record latency | exactly D_bw of `doc/interface.rst` at every record, all six bandwidths | fixed per bandwidth | `make test-top_bw_1m4_3m`, `-top_bw_5m_10m`, `-top_bw_15m_20m` |
| cold search at 1.4 MHz, 30 dB | PENDING 6.2 ms after the first peak list, 5 records after lock with timing RMS 0.0220 sample and frequency RMS 0.00012 subcarrier | | `make test-top_smoke_1m4` |
| offsets of exactly +0.5 and -0.5 subcarrier | one integer part, no toggling, frequency RMS 0.00015 and 0.00021 subcarrier | at most 0.01 | `make test-top_offset_half` |
| noise with a second path 46 samples late, 3 dB down, 10 MHz, 10 dB | mean noise 0.20 dB above the planted noise | within 1 dB | `make test-chanest_late_path` |
| CIR snapshot against the model | taps 52.8 dB inside the error limit | | `make test-top_snapshot` |
| equalized elements, 64QAM MMSE, 20 MHz, 30 dB | EVM -29.95 dB, model -29.95 dB, element SINR 0.04 dB from the model | within 0.5 dB | `make test-top_rx_evm_64qam_mmse_20m` |
| equalized elements, QPSK MRC, 1.4 MHz, 10 dB | EVM -11.09 dB, model -11.09 dB | within 0.5 dB | `make test-top_rx_evm_qpsk_mrc_1m4` |
| EVM sweep, QPSK to 64QAM, one and two layers, 1.4 and 20 MHz | 16 of 36 runs made (20 dB and part of 10 dB), every EVM within 0.01 dB and element SINR within 0.03 dB of the model | within 0.5 dB | `make measure-eq` |
| equalizer against NumPy | fixed-point error 60 to 78 dB below the signal | | `make test-eq_mmse` and the other `eq_*` tests |
| SSS detection latency | 1,467 to 1,470 cycles for four positions, 459 for one | | `make test-sss_all_candidates` |
| rotator spurs below the carrier | 106.8 dB | at least 80 dB | `make test-sched_rotator_sfdr` |
| search decimator | passband within 0.043 dB, aliases at most -60.7 dB | design targets 0.05 dB and 50 dB | `make test-search_decim_response` |
| measurement burst of 16 aligned cells into the loops | served in 1,634 cycles (at most 102 a measurement) against 86,528 before any cell can send again | no refusal | `make test-meas_aligned_burst` |
| whole scanner, slow corner, 2,959 ps | worst setup slack -181.1 ps (channel estimator, cell load, PSS replica generator), 1,052,612 cells, 567 macros holding 5,639,488 bits | met | `make -k synth SYNTH_EFFORT=medium` |
| whole receiver, slow corner, 2,959 ps | worst setup slack -88.9 ps (channel estimator, cell load, equalizer), 897,180 cells, 519 macros holding 4,719,872 bits | met | `make -k synth SYNTH_EFFORT=medium` |
| units alone, slow corner, 2,959 ps | channel estimator +113.1 ps, tracking loop +1,234.0 ps, cell control +762.2 ps, equalizer +845.1 ps, SSS detector +979.4 ps, window scheduler +838.6 ps | met | `make synth-unit UNIT=<module> SYNTH_EFFORT=medium` |
| scheduler proofs | one owner per PDP buffer and grid pair proved by k-induction, rotator phase exactness bounded at 18 cycles with 4-bit words | | `make formal` |

The estimator methods were chosen on the reference model, whose probes (`python3
dv/model/probes.py`, outside CI) give 0.0022 to 0.0043 sample timing RMS for a single path
at 20 MHz and 10 dB, 0.174 sample for the three-path channel, at most 0.00047 subcarrier
frequency RMS at 5 dB, and 8 of 8 acquisitions at 1.4 MHz and 0 dB. These are model figures,
not measurements of the design.

The mutation table holds deliberate one-line faults across the units, kept in
`dv/mutants/mutants.tsv`. Every enabled unit's rows, the equalizer's among them, run in
`make test`, and each is killed by the test named in its row, proved equivalent with eqy
(`dv/mutants/eqy/`) or waived with its reason in the table (two waivers).

## Known issues

A failing test listed here runs in `make test` and is reported as KNOWN, with its reason in
`dv/known_issues.txt`.

| issue | reason |
|---|---|
| Targets partly measured | the short per-landing runs meet every target they measure (`top_target_timing` 0.0028 sample single path, `top_target_multipath` 0.079 sample on three paths, 12 records each; `top_target_acquisition` two correct trials at 16.8 and 18.7 ms; `top_target_false_cells` no cell on two 20 ms noise runs; `top_target_freq` 0.00003 and 0.00023 subcarrier), but the full sets over 60 records, eight trials and eight noise runs, the frequency runs and the spread sweep from 1.7 to 6.5 samples in `make measure` have not completed on the final design |
| `top_target_freq` | both cells meet the frequency target, but the 1.4 MHz carrier writes one record after the last slot the model tracks for its waveform, which the model comparison fails |
| `top_sectors_1m4` | three equal aligned sectors at reset settings: four confirmations start in four frames (13.6 million cycles) and none ends in PENDING or a rejection |
| `top_rx_search`, `top_load_aligned` | `make measure` runs: the receiver's cold search found and tracked its cell but its four-frame run to lock has not been made; 16 aligned cells at 20 MHz dropped no job over two frames, but two records started their burst 3 cycles after release and delay spreads, powers and one timing error differ from the model at record SINR of -10 to -17 dB, on a design before later fixes |
| Tests written but not run | full load with one cell per carrier found by search (spread and aligned, about 24 million cycles each), the spread full load over two frames, the extended-prefix TDD carrier beside a normal-prefix FDD carrier, the same-root pair over four frames, `top_sectors_20m`, 20 of the 36 EVM sweep runs (10 dB at 1.4 MHz, 64QAM at 10 dB, all 30 dB) |
| Whole-design timing | after two rounds of RTL fixes the scanner misses 2,959 ps by 181.1 ps and the receiver by 88.9 ps (`synth_scanner`, `synth_receiver`; paths in `doc/timing.rst`); every unit meets alone; no layout, hold, equivalence or gate-level run |
| Confirmation timing | the frame start found by confirmation of a 1.4 MHz cell at 30 dB was 3.5 samples after the planted first path, so the delay loop takes about 50 slots to lock at the reset `LOCK_SLOTS` of 20; `top_smoke_1m4` sets `LOCK_SLOTS` to 8 (`confirm_frame_start`) |
| Noise with a strong late path | at 25 dB a second path 3 dB down and 46 samples late still reads the noise 3.9 dB high at 20 MHz and 6.1 dB at 10 MHz (`noise_delay_spread`) |
| Delay spread at low SINR | the spread is specified against the model only from 5 dB SINR (channel-estimator manual), so the full-load tests, whose records lie at -2 to -17 dB, compare no spread |
| FFT occupancy | `FFT_BUSY` counts each job's FFT latency as busy, so it reads 51.9 % of a window at the aligned full load against the plan's 48.5 % budget of input cycles |
| Late loop commands | the loop sets a command's index to the next slot start, so a command that arrives late leaves windows at or after that index on the old parameter set |
| Three-sector limits | a sector 3 dB or more below the strongest of its site gets the right identity with too little confidence, and at 20 MHz a second detection on one PSS occurrence is retried from a later peak list, because the detector takes one request at a time |
| Receiver details | a LOST serving cell gets data windows whose elements the equalizer discards; the equalizer takes the slot's SINR when its job starts, the model at the end of the later reference window, which no test compares |
| Coverage and formal | not in CI. `make coverage` gave 97.4 % of lines and 92.7 % of branches of the 97 RTL files that the unit tests build (checkers left out, 116 of 119 tests built in Verilator), but that run spanned several changes to the tree and has not been repeated on one tree; the core and both tops are in no unit test and not in the figure; the test plan's cover points are not counted. `make formal` passes outside CI |
| CI time | the last full `.ci/run` took 65 minutes on 8 cores shared with other runs, against the 30-minute aim; the long cold-search, three-sector and target runs at 1.4 and 20 MHz set it |
| Rule exceptions | some combinational constant multiplies in the cell control, CORDIC and channel-estimator adders wider than 32 bits, and two files slightly over 600 lines (`hoh_chan_path` 665 and `hoh_track_loop` 630 lines) remain |
| Unit tests written by the designers | the unit testbenches' models and the estimator changes to the reference model were written by the units' designers; the top-level tests were written without reading the RTL |
| CP correlator contexts | two confirmations can average CP at once; a third is dropped and counted |
| Memory above the plan | the FFT holds about 404 kbit against the plan's 330 kbit (reason in `doc/fft.rst`) |
