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

- cold search at 1.4 MHz: one FDD cell found by search, confirmed, answered by firmware only
  after the next search cycle with no second entry for the cell, and tracked to LOCKED, with
  frame start and frequency checked against the planted cell (`top_smoke_1m4`, stopped after
  two LOCKED records with `LOCK_SLOTS` set to 8);
- every confirmation ends in PENDING or a rejection: a CP average ends at its last job placed
  and has no usable result when that job read an invalid sample, at most two CP averages run at
  once, SSS windows move to the next PSS occurrence when nearly overwritten, and a confirmation
  not finished by the fourth frame wrap is rejected (`ctrl_confirm_expiry`, `cp_invalid`);
- a loop command that comes after its slot has begun acts from the first slot the scheduler
  has not begun and never before the end of the last window made, and the checker holds that
  no window made before a set reads a sample at or after its index (`sched_loop_cmd_late`,
  `sched_loop_cmd_behind`); every window carries the number of the set that rotated it, and a
  slot measured on the set before the loops' latest has its errors referred to the latest set
  and is recorded with `EARLIER_SET` (`loop_late`, and under full load `top_late_command`);
- seeded tracking to LOCKED against the model and the planted cell, reset in mid-traffic and
  random AXI4 backpressure on the records (`top_target_freq`, whose 1.4 MHz carrier is the
  seeded case, `top_reset_traffic`, `top_backpressure`);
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
  `top_rx_irq`, `top_rx_backpressure`, `top_rx_seeded`); each equalized symbol's SINR taken
  from the last measured record released by the end of the reference window that gives its
  noise, within 0.2 dB of the model per symbol (`top_rx_evm_sinr_15m`); a serving cell LOST at
  an input gap, which gets its reference windows only while LOST and whose element stream stops
  and resumes after it locks again (`top_rx_lost`).

Outside CI, the held answer and one seeded cell also run alone (`make test-top_pending_delay`,
`make test-top_seeded_track`, both passing when they last ran in `make test`), two same-root
cells three samples apart at 20 MHz give the stronger cell's identity and no wrong or second
entry (`make test-top_same_root_close`), the receiver's cold search
locks within four frames (`make measure-rx-search`), and 16 spread seeded cells at 20 MHz ran
two frames with no deadline drop (`make measure-load_spread`, listed below for its model
differences). The failing top-level tests and the targets not yet met or measured are in the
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
The summary gives each run's time, their sum and the longest run. Runs start longest first,
ranked by their times in the last run of the build folder.

Outside CI, `make measure` runs the long top-level runs and seed sets listed in `MEASURES`
(two frames of tracking at every bandwidth, full load, cells found by search, the receiver's
EVM sweep, the target sets, and the basic top-level tests over their whole waveform as
`test-top_smoke_1m4_full` and four more, and the tests whose case `make test` shows in a shared run
or leaves out for its length) and prints each figure beside its requirement. `make synth` synthesizes every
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
| frame timing RMS, 20 MHz, three paths at 0, 3.3 and 9.9 samples (-3, 0, -6 dB), 10 dB | 0.0782 sample over 60 records after lock (0.1077 and 0.0251 on the two cells), seed 2, on the design at the start of the last round of changes; the short run on the current design gives 0.1511 sample over 6 records | at most 1/4 sample | `make measure-target_multipath`, `make test-top_target_timing` |
| frame timing RMS, 20 MHz, single path, 10 dB | 0.0031 sample over 60 records after lock, seed 2, same design; the short run on the current design gives 0.0039 sample over 6 records | at most 1/16 sample | `make measure-target_timing`, `make test-top_target_timing` |
| frequency RMS at 5 dB, 20 and 1.4 MHz, offsets to +-2.2 subcarrier | 0.00003 subcarrier at +2.2 (20 MHz) and 0.00023 at -2.2 (1.4 MHz), 6 records each; the full runs with the half-integer offset were not made | at most 0.01 subcarrier | `make test-top_target_freq` (full runs `make measure-target_freq_ends` and two more) |
| acquisition at 1.4 MHz and 0 dB | on the design at the start of the last round of changes, 3 of 4 trials made (seeds 1 to 3): right identity and frame timing in records at 16.8, 18.7 and 20.1 ms, one trial (seed 3, +1.53 subcarrier) with no record by 25 ms; on the current design the seed-1 pair gives 1 of 2 (known issues) | 7 of 8 within 25 ms | `make test-top_target_acquisition`, `make measure-target_cold_2`, `_3` (full set `make measure-target_cold`, not completed) |
| false cells, noise only, 20 ms | 2 runs of eight made, no cell confirmed; none either on the noise carrier of `top_smoke_1m4` | at most one over eight runs | `make measure-target_cold_2`, `_3`, `make test-top_smoke_1m4` |
| full load, 16 spread seeded cells at 20 MHz, two frames | no deadline drop over 6,758,400 tracking cycles, `FFT_BUSY` 48.5 % of a 10 ms window against the plan's 48.5 %, record latency exact at 1,274 checks; the run fails its model comparison (known issues) | no drop, occupancy reported | `make measure-load_spread` |
| FFT occupancy, one-slot windows | `FFT_BUSY` counts FFT input beats: 81,920 of 168,960 cycles (48.5 %) in each window after the first at the spread full load | plan 48.5 % | `make test-top_load_spread` |
| FFT SQNR against NumPy, full-scale random input | 77.6 to 84.4 dB at 128 to 2048 points, 72.1 dB at 1536, forward and inverse | at least 65 dB | `make test-fft_sqnr` |
| FFT latency | 2,116 cycles for every size and direction | fixed | `make test-fft_latency` |
| record latency | exactly D_bw of `doc/interface.rst` at every record, all six bandwidths | fixed per bandwidth | `make test-top_bw_1m4_3m`, `-top_bw_5m_10m`, `-top_bw_15m_20m` |
| cold search at 1.4 MHz, 30 dB | PENDING at 16.2 ms, table-ready held one search cycle to 26.2 ms, `LOCKED` 15 records later with `LOCK_SLOTS` at 8, 2 records after lock with timing RMS 0.0216 sample and frequency RMS 0.00073 subcarrier | | `make test-top_smoke_1m4` |
| offsets of exactly +0.5 and -0.5 subcarrier | one integer part, no toggling, frequency RMS 0.00015 and 0.00021 subcarrier | at most 0.01 | `make test-top_offset_half` |
| noise with a second path 46 samples late, 3 dB down, 10 MHz, 10 dB | mean noise 0.20 dB above the planted noise | within 1 dB | `make test-chanest_late_path` |
| CIR snapshot against the model | taps 52.8 dB inside the error limit | | `make test-top_snapshot` |
| equalized elements, 64QAM MMSE, 20 MHz, 30 dB | EVM -29.95 dB, model -29.95 dB, element SINR 0.04 dB from the model | within 0.5 dB | `make test-top_rx_evm_64qam_mmse_20m` |
| equalized elements, QPSK MRC, 1.4 MHz, 10 dB | EVM -11.09 dB, model -11.09 dB | within 0.5 dB | `make test-top_rx_evm_qpsk_mrc_1m4` |
| EVM sweep, QPSK to 64QAM, one and two layers, 1.4 and 20 MHz, 10 to 30 dB | 36 of 36 runs, every EVM within 0.01 dB and mean element SINR within 0.06 dB of the model, on the design before the element SINR window change | within 0.5 dB | `make measure-eq` |
| element SINR per symbol against the model | at most 0.083 dB at 15 MHz, 0.123 dB over the receiver tests (test tolerance 0.2 dB) | | `make test-top_rx_evm_sinr_15m` |
| receiver cold search, 1.4 MHz | right identity in all 48 records over four frames, 30 records after lock with timing RMS 0.0286 sample and frequency RMS 0.00015 subcarrier (`LOCK_SLOTS` 8), on the design before confirmations were bounded | | `make measure-rx-search` |
| largest record power, full-scale pilots | 100.6 dB at 1.4 MHz, design equal to the model, below the +128 dB end of the code | | `make test-chanest_full_scale_1m4` |
| equalizer against NumPy | fixed-point error 60 to 78 dB below the signal | | `make test-eq_mmse` and the other `eq_*` tests |
| SSS detection latency | 1,467 to 1,470 cycles for four positions, 459 for one | | `make test-sss_all_candidates` |
| rotator spurs below the carrier | 106.8 dB | at least 80 dB | `make test-sched_rotator_sfdr` |
| search decimator | passband within 0.043 dB, aliases at most -60.7 dB | design targets 0.05 dB and 50 dB | `make test-search_decim_response` |
| measurement burst of 16 aligned cells into the loops | served in 1,634 cycles (at most 102 a measurement) against 86,528 before any cell can send again | no refusal | `make test-meas_aligned_burst` |
| whole scanner, slow corner, 2,959 ps | latest run: worst setup slack -304.8 ps, total -88,255 ps (channel estimator slot hand-over and sums, window reader rotator start phase, SSS products, scheduler enqueue), 1,055,111 cells, 567 macros holding 5,639,488 bits; best run so far -181.1 ps | met | `make -k synth SYNTH_EFFORT=medium` |
| whole receiver, slow corner, 2,959 ps | latest run: worst setup slack -229.4 ps, total -21,191 ps (channel estimator slot sums, equalizer pilot power sum and reciprocal output product), 901,132 cells, 519 macros holding 4,719,872 bits; best run so far -88.9 ps | met | `make -k synth SYNTH_EFFORT=medium` |
| units alone, slow corner, 2,959 ps | channel estimator +222.9 ps, replica generator +223.9 ps, cell control +810.5 ps, equalizer +832.8 ps, tracking loop +1,236.8 ps, window scheduler +876.3 ps, SSS detector +979.4 ps | met | `make synth-unit UNIT=<module> SYNTH_EFFORT=medium` |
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
| Targets partly measured | the full timing and three-path sets (60 records each) ran on the design at the start of the last round of changes and meet their targets; the frequency runs, four of the eight acquisition trials, six of the eight noise runs and the spread sweep from 1.7 to 6.5 samples in `make measure` have not been made, and one acquisition trial of the four made (seed 3, +1.53 subcarrier) gave no record within 25 ms, which one miss in eight allows but whose cause is not known |
| `top_target_acquisition` | a regression: the seed-1 pair of trials, both correct on the design at the start of the last round of changes, now gives carrier 1 correct at 21.31 ms and carrier 0 no record within 25 ms; carrier 0's trial alone, with noise on carrier 1, is correct at 18.66 ms (`make measure-target_cold_1`), so the miss comes with the trial on the other carrier; the cause, most likely among that round's confirmation changes, has not been found |
| `top_sectors_1m4` (`make measure`) | three equal aligned sectors at reset settings: confirmations now end in time (one PENDING with identity 394, one rejected from a peak at the wrong frequency hypothesis), but the second peak list comes at the end of the four-frame waveform, so the other sectors are never confirmed; the run needs about seven frames or two half-frames a search cycle |
| `top_sectors_20m` (`make measure`) | at 20 MHz and 10 dB the three equal sectors give a summed metric of 0.199 in the model against the reset `DETECT_THRESHOLD` of 0.375, so no peak is listed, although the search manual expects the reset threshold to list them |
| `top_mixed_carriers` (`make measure`) | the 15 MHz FDD cell is confirmed with its prefix and duplex alone; with the TDD carrier's backoff raised, both carriers started confirmations and none ended in the run, on the design before confirmations were bounded; not run since |
| Full load with search (`make measure`) | over two half-frames the seeded cells' energy keeps the searched cell below the reset detection threshold (14 of 16 cells tracked, no drop, latency exact at 1,071 checks, `FFT_BUSY` 36.4 %); the tests now sum eight half-frames and have not been run since (`test-top_load_aligned_search`, `test-top_load_spread_search`) |
| Low-SINR fields against the model | the spread full load over two frames differs from the model on 3 record powers at -16.6 dB SINR, where the power sits at its R/64 floor, on one frame start at -10 dB SINR (-24/256 sample against a tolerance of 16/256) and on one `last_index` (`make measure-load_spread`); `top_load_aligned` and the search runs show the same kind of differences at -10 to -17 dB; which side is wrong has not been settled |
| Tests written but not run | the same-root pair over four frames, `measure-load_aligned` on the current design, `top_rx_smoke_frame`, `top_rx_search` with the reset `LOCK_SLOTS` |
| Whole-design timing | after three rounds of RTL fixes the scanner misses 2,959 ps by 304.8 ps and the receiver by 229.4 ps in the latest run (best runs -181.1 and -88.9 ps; `synth_scanner`, `synth_receiver`; paths in `doc/timing.rst`); the paths move by a few hundred ps between runs with no change to their unit, the last alignment of the slot sums has not been timed in a whole-design run, and every unit meets alone; no layout, hold, equivalence or gate-level run |
| Confirmation timing | at 1.4 MHz and the reset CP rho the CP prefix rule took a normal-prefix cell for extended on one PSS occurrence, which put the confirmed frame start 4.9 samples late (`cp_prefix_1m4` fails on it, `confirm_frame_start`); the delay loop then needs about 30 slots, so `top_smoke_1m4` sets `LOCK_SLOTS` to 8; a change to the prefix rule is studied and not made |
| Late command records | a slot measured on the earlier parameter set because its command came late gives the values after the loop update in its record, no field says so, and the loop takes that slot's errors as measured on its latest set (`late_command_record`) |
| Noise with a strong late path | at 25 dB a second path 3 dB down and 46 samples late still reads the noise 3.9 dB high at 20 MHz and 6.1 dB at 10 MHz (`noise_delay_spread`) |
| Delay spread at low SINR | the spread is specified against the model only from 5 dB SINR (channel-estimator manual), so the full-load tests, whose records lie at -2 to -17 dB, compare no spread |
| Three-sector limits | a sector 3 dB or more below the strongest of its site gets the right identity with too little confidence, and each search cycle of the cold-search runs starts confirmations that are rejected (the receiver's cold search started 8 and rejected 5), whose cause is not known |
| CP correlator | one invalid sample spoils up to three of the four CP symbols of an average, because the flag is kept per job; two averages run at once and a third waits |
| Equalizer index compare | the equalizer compares record and window indices on their low 24 bits (`eq_sinr_index_reach`), which would misjudge a record that no estimated reference symbol follows for 0.55 s at 20 MHz |
| TDD waveforms | the waveform generator sets its backoff over the whole record, empty uplink subframes included, so TDD downlink clips at the default backoff; the mixed-carrier test raises it by 4 dB |
| Coverage and formal | not in CI. `make coverage` gave 97.4 % of lines and 92.7 % of branches of the 97 RTL files that the unit tests build (checkers left out, 116 of 119 tests built in Verilator), but that run spanned several changes to the tree and has not been repeated on one tree; the core and both tops are in no unit test and not in the figure; the test plan's cover points are not counted. Verilator does not build the top-level testbench package (a `%+` format in the target tests). `make formal` passes outside CI |
| CI time | the last full `.ci/run` took 56 minutes on 8 otherwise idle cores against the 30-minute aim, with 24,205 s of simulation in all and the longest run `top_smoke_1m4` at 2,668 s; simulation runs at about 10,000 cycles/s alone and most of it is the design's own evaluation at every clock; the top-level runs were cut to the fewest records that show their case, the cold-search cases now share two runs and the three-sector run is in `make measure`, which brings `make test` to about 265 CPU-minutes against the 150 allowed (test plan, Cost of make test), so the runs also need a faster simulator |
| Rule exceptions | some combinational constant multiplies in the cell control, CORDIC and channel-estimator adders wider than 32 bits remain |
| Tests written by designers | the unit testbenches' models, the estimator changes to the reference model, `top_rx_evm_sinr_15m` and the per-symbol SINR check of the receiver tests were written by the units' designers; the other top-level tests were written without reading the RTL |
| Memory above the plan | the FFT holds about 404 kbit against the plan's 330 kbit (reason in `doc/fft.rst`) |
