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

Both builds share `hoh_ofdmrx_core`, whose wrappers only connect units, so every gate of a
build lies in a unit that is laid out. Both pass lint (Verilator `-Wall`, slang) and the design
check of synthesis (no latch, loop, undriven or multiply driven net).

## Status

Every unit is built in its final microarchitecture and passes its own self-checking unit tests
with bound assertion checkers on. The class-based end-to-end tests (framework in `dv/tb/`)
compare every record in the host ring against the reference model and the planted truth, check
the record latency at every record, and predict each cell's lock state from the settled error
sums of the tracking-loop manual. What works at the top level:

- cold search at 1.4 MHz: one FDD cell at 0 dB found by search, confirmed, answered by
  firmware only after the next search cycle with no second entry for the cell, and tracked,
  its first record right within 25 ms as an acquisition trial, while the other carrier is
  searched on noise alone for 20 ms (`top_cold_search`); the same at 30 dB, tracked to LOCKED
  with the reset `LOCK_SLOTS` and checked after lock against the planted cell, is `make
  test-top_smoke_1m4`;
- every confirmation ends in PENDING or a rejection: a CP average ends at its last job placed
  and has no usable result when that job read an invalid sample, at most two CP averages run at
  once, SSS windows move to the next PSS occurrence when nearly overwritten, and a confirmation
  not finished by the fourth frame wrap is rejected (`ctrl_confirm_expiry`, `cp_invalid`);
- the confirmed frame start comes from the CP average of the prefix and duplex that SSS detection
  finds, among three the CP correlator keeps (normal prefix aligned to TDD or FDD slot starts,
  extended prefix), within one sample on all 64 PSS occurrences of reference-model waveforms
  at 1.4 and 20 MHz, 10 and 30 dB, both prefixes and duplex modes, with the reset eight CP
  symbols (`cp_frame_start`, one miss with four in `cp_frame_start_k4`, listed below), and
  from the detected average in the cell control (`ctrl_confirm_flow`, `cp_prefix_1m4`);
- both carriers confirming at once: each holds one CP context while the other is active, the SSS
  detector is requested only once an entry's windows are captured, and an entry that lost its
  occurrence to the other carrier is owed the next grant, with the waits bounded by a checker
  (`ctrl_confirm_carriers`, `ctrl_confirm_owed`, `ctrl_cp_symbols`); the seed-1 acquisition
  pair, which had failed on one carrier when both confirmed at once, gives both trials right
  by 21.31 ms at eight CP symbols and the reset threshold of 0x1D80 (`make test-top_target_acquisition`);
- the search sums two half-frames a cycle at reset with a detection threshold of 0x1D80, set
  from the noise-only maxima of the reference model, and the peak list holds 24 candidates,
  drops a same-root peak within 128 positions of one more than four times larger, and hands
  the best 16 to the cell control (`search_pss_side_peaks`); from 3 to 20 MHz a band stage
  after the last halfband keeps the data subcarriers out of the window energy, and the metric
  behind it is referred to the noise it passes, so one threshold serves every bandwidth
  (`search_decim_response`, `search_pss_band`); three equal time-aligned sectors of one site
  are all found by search and confirmed with the right identities at 1.4 and 20 MHz with the
  reset settings, since the joint PSS channel estimate of the SSS detector removes the timing
  ramp of a window placed a few samples off (`sss_sectors_late`, `ctrl_confirm_sectors`, and
  `make test-top_aligned_1m4` and `make test-top_aligned_20m`, outside CI for their 10.5 and
  12.3 million cycles);
- the cell control confirms peaks within N samples of a held entry of their root, mostly the
  delay-Doppler ridge of a strong cell, only after the other peaks of a list, so that a cell
  9 dB below a strong one on another root at the same timing gets a confirmation, whether the
  strong cell comes in the same list or is already tracked (`ctrl_confirm_order`, and the
  reference model's search of such a pair in `model_selfcheck`). A peak two or more whole
  subcarriers from an entry of the same list and farther from zero keeps its place, because it
  can be the cell whose alias led the list (`ctrl_confirm_alias`);
- at 15 MHz the post-FFT common phase follows continuous time across the 48-bit index wrap,
  which is not a multiple of 1,536 (`post_wrap`, `sched_loop_cmd_wrap_window`, and the
  receiver's `make test-top_rx_evm_sinr_wrap`);
- a loop command that comes after its slot has begun acts from the first slot the scheduler
  has not begun and never before the end of the last window made, and the checker holds that
  no window made before a set reads a sample at or after its index (`sched_loop_cmd_late`,
  `sched_loop_cmd_behind`); every window carries the number of the set that rotated it, and a
  slot measured on the set before the loops' latest has its errors referred to the latest set
  and is recorded with `EARLIER_SET` (`loop_late`, and under full load `top_load_reset`);
- seeded tracking to LOCKED against the model and the planted cell, reset in mid-traffic and
  random AXI4 backpressure on the records (`top_target_freq`, whose 1.4 MHz carrier is the
  seeded case, `top_reset_traffic`, `top_dma_ring`);
- one cell at every bandwidth from 1.4 to 20 MHz, 15 MHz through the 1536-point transform and
  the third-band stage (`top_bw_1m4_3m`, `top_bw_5m_10m`, `top_bw_15m_20m`);
- a gap and a converter overflow inside an FFT window, on cells planted at exactly +0.5 and
  -0.5 subcarrier (`top_gap_window`), and the 48-bit index wrap with PPS on the cycle a window
  closes (`top_wrap_pps`);
- 16 seeded cells on two 20 MHz carriers for three slots with no deadline drop and one loop
  command held late, then a soft reset of one carrier and later its disabling under that load,
  the other carrier's records going on with no gap (`top_load_reset`);
- an error response to a record burst (the ring stops with its status and interrupt until
  cleared), ring full, interrupt status, enables and write-1-to-clear (`DEADLINE_DROP` in its
  unit test only), a LOST cell
  measured again, the CIR snapshot, and each carrier's soft reset alone in mid-traffic with an
  access and a beat in the first cycle after it (`top_dma_ring`, `top_irq`,
  `top_soft_reset_each`);
- the receiver top: element stream, QPSK MRC and 64QAM MMSE element EVM and SINR against the
  model, TDD with the default subframe mask, hard and soft reset in mid-stream, interrupts,
  sink backpressure with whole-symbol drops, and three seeded neighbours (`top_rx_seeded`, also
  with a sink ready 70 % of cycles, `top_rx_irq` with the MRC case, `top_rx_backpressure` with
  the 64QAM MMSE case, `top_rx_tdd`, `top_rx_reset`); each equalized symbol's SINR taken
  from the last measured record released by the end of the reference window that gives its
  noise, within 0.2 dB of the model per symbol (`top_rx_evm_sinr_15m`); a serving cell LOST at
  an input gap, which gets its reference windows only while LOST and whose element stream stops
  and resumes after it locks again (`top_rx_lost`);
- both carriers soft reset and stopped while the channel estimator still takes the elements of
  their cells' first windows, then started at another bandwidth with new seeds, every cell
  reaching TRACK (`top_restart_soft_reset`), and cells seeded with a first window before their
  carrier's first sample, which comes out invalid as in a gap (`top_seed_before_start`); both
  carriers through every bandwidth, prefix and duplex up to each cell's first window, for the
  cover points (`top_cover_walk`);
- a TDD cell's loops step in every slot, so the records of its masked subframes carry the
  frame start, frequency and rotator word coasted by the loop rates, while the lock test skips
  those slots (`top_tdd_coast`, `loop_masked`);
- records start with the first slot whose last index is at or after the table-ready command,
  with none skipped after it and each released exactly D_bw after its last tick, also when that
  slot ends a few samples after the command (`ctrl_record_first`, `top_first_record`);
- a record released into the full record queue is dropped and counted with no checker firing,
  and the ring resumes in order (`top_record_queue_full`, `top_queue_drops`), and a dropped
  cell's pilot table is no longer read by the estimator, so firmware can rewrite it at once
  (`top_pilot_drop`, `chanest_drop_table`);
- a cell dropped while its windows are in flight and its entry seeded at once with another
  identity: each window keeps the pilot positions of the cell it was made for, which travel in
  its job, and the estimator releases the dropped slot's grids and PDP buffer exactly once,
  clears a PDP buffer only for its owner and applies a drop report only in its own generation
  (`top_reseed_window`, `top_rx_reseed_window`, `top_reseed_sweep`, `post_reseed`,
  `chanest_drop_mid_cir`, `chanest_pdp_late_clear`, `chanest_store_stale_drop`); the
  equalizer sends no queued symbol of a dropped serving cell (`eq_change_queued`);
- a dropped entry's pending record takes no release cycle and no place in its group, so the
  next record of the group is released in the group's cycle (`top_release_drop`,
  `top_rx_release_drop`, `ctrl_drop_group`), and a seeded entry keeps the position it was
  found from under its own generation (`ctrl_reseed_walk`).

Outside CI, the held answer and one seeded cell also run alone (`make test-top_pending_delay`,
`make test-top_seeded_track`, both passing when they last ran in `make test`), as do the runs
that `top_cold_search` and `top_dma_ring` replaced in `make test` (`top_smoke_1m4`,
`top_target_acquisition`, `top_backpressure`, `top_dma_error`, `top_ring_full` and
`top_snapshot`, each with its own make target), `top_load_reset` (`top_load_spread`,
`top_soft_reset_load`, `top_disable_load`, `top_late_command`), `top_gap_window`
(`top_offset_half`), the receiver runs that shared runs replaced
(`top_rx_smoke`, `top_rx_evm_qpsk_mrc_1m4` and `top_rx_evm_64qam_mmse_20m`) and
`top_rx_tdd_frame`, which takes `top_rx_tdd` on through subframe 5, two same-root
cells three samples apart at 20 MHz give the stronger cell's identity and no wrong or second
entry (`make test-top_same_root_close`), an extended-prefix TDD cell at 20 MHz and a
normal-prefix FDD cell at 15 MHz are found by search and confirmed at once on the two carriers,
with the TDD cell loaded late in a frame under the reset `DL_MASK` and every record's frame,
slot and latency exact (`make test-top_mixed_carriers`), the receiver's cold search
locks within four frames (`make measure-rx-search`), and 16 spread seeded cells at 20 MHz ran
two frames with no deadline drop (`make measure-load_spread`, listed below for its model
differences). The failing top-level tests and the targets not yet met or measured are in the
known issues below.

## Running

```
make -j$(nproc) lint elab
make pnr-rtl-check
make test
make -j2 formal
make coverage-points
make coverage
```

These are the test commands that CI runs (`.ci/run`, which first installs what is missing,
SciPy among it). Lint and the design check run side by side, and `make pnr-rtl-check` then
fails if any row of the layout table no longer stands for the RTL of the tree. `make test`
runs every unit and top-level test on a fixed seed with assertions on and prints one line per
test and a closing `N passed, N failed` line. A failing test listed in `dv/known_issues.txt` is reported as
KNOWN and does not fail the run. `make test-<name>` runs one test, `SIMULATOR=verilator` runs
every test in Verilator, and `TOP_SIMULATOR=verilator` runs only the top-level tests there
(`doc/test_plan.rst`, Simulator speed). `make mutants` runs the
mutation table of `dv/mutants/` for the units listed in `dv/mutants/enabled.txt` (also part of
`make test`). The summary gives each run's wall and CPU seconds, their sums, the longest run,
and the wall and CPU time of the whole target beside the machine's core count. Runs start
longest first, ranked by their times in the last run of the build folder. The last `.ci/run`
on a clean clone with an empty `HOME` took 1,793 s on 8 cores shared with layout runs, of which
`make test` took 844 s and 5,652 CPU-seconds (94 CPU-minutes, against the budget of 150; 198
passed and the listed `cp_frame_start_k4` failed), `make -j2 formal` 292 CPU-seconds of proofs
and `make coverage` 1,492 CPU-seconds. On two cores the same work would take at least 62 minutes, half
the CPU time of these three targets; that figure is derived and was not measured on a
two-core machine.

Outside CI, `make measure` runs the long top-level runs and seed sets listed in `MEASURES`
(two frames of tracking at every bandwidth, full load, cells found by search, the receiver's
EVM sweep, the target sets, and the basic top-level tests over their whole waveform as
`test-top_smoke_1m4_full` and four more, and the tests whose case `make test` shows in a shared run
or leaves out for its length) and prints each figure beside its requirement. With `MEASURE_CHECKERS=off`
the target runs leave the design's bound checkers out and take about a third of the CPU time. `make synth` synthesizes every
shipped build at the slow ASAP7 corner for a clock a tenth short of the real one (2,659 ps), times
it again at 2,959 ps, where it must meet the clock, and prints figures by unit.
`make synth-unit UNIT=<module>` synthesizes one unit. The wrapper modules of the core hold
only connections, so every line of logic lies in a unit. `make pnr` lays out the units one at a
time from one configuration (`syn/config.mk`, with the unit as `UNIT`), because each build has
about a million cells: every unit of synthesis and `hoh_irq`, largest first. Each is routed,
timed for setup, hold, recovery and removal at the slow and fast corners and proved equal to its
RTL, and one table covers them all (`doc/timing.rst`, Layout).
It then runs the synthesized netlist of each build from unknown values through reset
(`make gate-reset-scanner`, `make gate-reset-receiver`, after `make synth-build-<build>`), and
the scanner's netlist through the directed test `top_smoke` (`make gate-smoke-scanner`).
`make pnr-unit UNIT=<module>` lays out one unit. `make pnr-rtl-check` writes again, for each row
of the layout table, the reference of the unit that the row's proof read, from the rtl folder of
the row's commit and from the tree, and fails where the two differ or the constraints have
changed. `make formal` runs the proofs of the
rotator, the loop parameters, the scheduler and the record ring. `make coverage` gives the RTL's line
and branch coverage in Verilator without the files listed in `dv/coverage/exclusions.txt`, from
the unit tests, among them a short test of the scanner top, and the shortest receiver test
stopped at 100,000 cycles, leaving out the longest unit tests for the CI budget, and `make
coverage-full` runs every unit test and longer top-level runs of both builds (outside CI).
`make coverage-points` lists the test plan's functional cover bins, hit or not, from the runs of
`make test`, with the reason for each bin that no test reaches. The test
plan gives each proof, the coverage rules and the mutation results. The tools and the steps
they run are listed in `tools/README.rst`.

| folder | contents |
|---|---|
| `rtl/` | the design, one folder per unit group, each with `files.f` and `chk.f` (bound checkers) |
| `dv/model/` | the floating-point reference model and waveform generator (NumPy, SciPy) |
| `dv/tb/` | the class-based top-level testbench |
| `dv/unit/` | unit testbenches and the make fragments of every test |
| `dv/mutants/` | the mutation table, its scripts and equivalence proofs |
| `dv/formal/` | proofs of the rotator, scheduler, record ring and ingress counters (`make formal`) |
| `dv/coverage/` | the coverage targets and their reports, the files left out of the line and branch figure and the cover bins that no test reaches, each with its reason |
| `doc/` | reference manuals (reStructuredText) |
| `syn/` | synthesis constraints and the layout configuration |
| `sw/` | the register header |
| `tools/` | everything specific to the simulator, synthesis, layout and equivalence tools |

## Measured results

Each figure names the make target that measured it. Runs of `make measure` name the design they
ran on where the design changed after them.

| quantity | result | requirement | measured by |
|---|---|---|---|
| frame timing RMS, 20 MHz, three paths at 0, 3.3 and 9.9 samples (-3, 0, -6 dB), 10 dB | 0.0782 sample over 60 records after lock (0.1077 and 0.0251 on the two cells), seed 2, on the current design run without the bound checkers | at most 1/4 sample | `make measure-target_multipath MEASURE_CHECKERS=off` |
| frame timing RMS, 20 MHz, single path, 10 dB | 0.0031 sample over 60 records after lock (0.0033 and 0.0029), seed 2, on the current design run without the bound checkers | at most 1/16 sample | `make measure-target_timing MEASURE_CHECKERS=off` |
| frame timing RMS, 20 MHz, three paths, 10 dB, spacing s of 1.7 to 6.5 samples | 0.0965 sample at s = 2.5, 0.0210 at 4.1, 0.0668 at 4.9, 0.0426 at 5.7 and 0.0118 at 6.5, 10 records after lock each; at 1.7 the cell reaches no lock in two frames, in the model as well; on the current design run without the bound checkers | none, reported | `make measure-target_spread_short MEASURE_CHECKERS=off`, `-target_spread_middle`, `-target_spread_long` |
| frequency RMS at 5 dB, 20 and 1.4 MHz, offsets to +-2.2 subcarrier | at 20 MHz 0.00003 subcarrier at +2.2, 0.00016 at -2.2 and 0.00005 at +1.5, at 1.4 MHz 0.00046 at -2.2, 0.00072 at +2.2 and 0.00018 at -0.5, 30 records after lock each, seeds 2 to 4, on the current design run without the bound checkers; the run with the ends swapped fails on two `last_index` values one sample from the model's (known issues) | at most 0.01 subcarrier | `make measure-target_freq_ends MEASURE_CHECKERS=off`, `-target_freq_swapped`, `-target_freq_half` |
| acquisition at 1.4 MHz and 0 dB | 7 of 8 trials right within 25 ms, run without the bound checkers one run at a time, seeds 5 and 7 on the design with the SSS detector's ramp removal and the others before it: the seed-1 pair in records at 16.66 and 21.31 ms (frame timing error 0.129 and 0.059 sample), seeds 2, 3, 4, 5 and 7 at 20.11, 24.72, 19.28, 17.56 and 21.20 ms (0.035, 0.324, 0.070, 0.332 and 0.301 sample); seed 6 missed, because its delay-Doppler alias was confirmed first and tracked as the wrong identity 218 and the cell reached PENDING only at 24.69 ms (known issues) | 7 of 8 within 25 ms | `make measure-target_cold MEASURE_CHECKERS=off` |
| false cells, noise only, 20 ms | no cell confirmed in 8 runs, run without the bound checkers in the same runs as the trials, the seed-1 noise pair after the SSS detector's ramp removal | at most one over eight runs | `make measure-target_cold MEASURE_CHECKERS=off` |
| mean `rs_power`, noise and SINR over 20 records less the planted values, one path, 0 to 25 dB, every bandwidth | at most 0.33 dB in the reference model (SINR +0.33 dB at 3 MHz and 0 dB, noise -0.32 dB at 1.4 MHz and 0 dB); the design is compared with the model record by record (1 dB on power, 1.5 dB on noise and SINR), and no design run gives the mean | within 1 dB | `python3 dv/model/probes.py`, model only |
| three time-aligned sectors of one site (one N1, roots 25, 29 and 34), 10 dB, cold search at the reset registers | all three confirmed with the right identities and tracked, at 1.4 MHz (TDD, held 16.9 to 26.9 ms after the search started, 59 records exact against the model) and 20 MHz (extended-prefix TDD, 16.9 to 31.9 ms, 77 records exact), 10.5 and 12.3 million cycles | all three confirmed with the right identities | `make test-top_aligned_1m4`, `make test-top_aligned_20m` |
| full load, 16 spread seeded cells at 20 MHz, two frames | no deadline drop over 6,758,400 tracking cycles, `FFT_BUSY` 48.5 % of a 10 ms window against the plan's 48.5 %, record latency exact at 1,274 checks; the run fails its model comparison (known issues); on an earlier design, not rerun on the current one, and the full-load runs with search not made | no drop, occupancy reported | `make measure-load_spread` |
| FFT occupancy, one-slot windows | `FFT_BUSY` counts FFT input beats: 81,920 of 168,960 cycles (48.5 %) in each window after the first at the spread full load | plan 48.5 % | `make test-top_load_spread`, `make test-top_load_reset` |
| search sums at the reset two half-frames, full data load | noise-only maximum 0.095 (1.4 MHz) and 0.096 (20 MHz, behind the band stage) against the reset `DETECT_THRESHOLD` of 0x1D80 (0.115); smallest sum of a lone cell at 0 dB 0.336 at 1.4 MHz and 0.212 at 15 MHz (16 of 16 listed at every bandwidth); three sectors at 10 dB 48 of 48 listed at 1.4 MHz, 24 of 24 at 20 MHz FDD, 22 of 24 at 20 MHz TDD with 16 dB backoff; two sites 3 dB apart at 20 MHz 20 of 36 (reference model, not the design) | every listed case above the threshold, at most one false cell in eight 20 ms noise runs | `make measure-search_levels` |
| FFT SQNR against NumPy, full-scale random input | 77.6 to 84.4 dB at 128 to 2048 points, 72.1 dB at 1536, forward and inverse | at least 65 dB | `make test-fft_sqnr` |
| FFT latency | 2,116 cycles for every size and direction | fixed | `make test-fft_latency` |
| record latency | exactly D_bw of `doc/interface.rst` at every record, all six bandwidths | fixed per bandwidth | `make test-top_bw_1m4_3m`, `-top_bw_5m_10m`, `-top_bw_15m_20m` |
| confirmed frame start against the planted one, every PSS occurrence of two-frame waveforms, FDD and TDD, both prefixes, 1.4 and 20 MHz, 10 and 30 dB | 64 of 64 within one sample with the reset `CP_SYMBOLS` of 8; with 4, 63 of 64 (-0.61 to +0.69) and one at +1.234 (1.4 MHz, FDD, extended, 10 dB) | within one sample | `make test-cp_frame_start`, `make test-cp_frame_start_k4` |
| cold search at 1.4 MHz, 30 dB | PENDING at 16.2 ms (cycle 5.47 M) and table-ready a search cycle later, locked with the reset `LOCK_SLOTS` of 20, 2 records after lock with timing RMS below 0.0001 sample and frequency RMS 0.00004 subcarrier, 28 records against the model, 13,588,330 cycles, on the design with eight CP symbols and before the change of walk order | | `make test-top_smoke_1m4` |
| offsets of exactly +0.5 and -0.5 subcarrier | one integer part, no toggling, frequency RMS 0.00015 and 0.00021 subcarrier over eight records; on the cells of the fault run 0.00014 and 0.00034 over five measured records | at most 0.01 | `make test-top_offset_half`, `make test-top_gap_window` |
| noise with a second path 46 samples late, 3 dB down, 10 MHz, 10 dB | mean noise 0.20 dB above the planted noise | within 1 dB | `make test-chanest_late_path` |
| CIR snapshot against the model | taps 52.8 dB inside the error limit | | `make test-top_snapshot`, `make test-top_dma_ring` |
| equalized elements, 64QAM MMSE, 20 MHz, 30 dB | EVM -30.02 dB, model -30.02 dB, over the 11 symbols that the sink under backpressure kept, element SINR 0.04 dB from the model | within 0.5 dB | `make test-top_rx_backpressure` (the case alone: `make test-top_rx_evm_64qam_mmse_20m`) |
| equalized elements, QPSK MRC, 1.4 MHz, 10 dB | EVM -11.73 dB, model -11.73 dB, over the 23 symbols that the stalled sink kept | within 0.5 dB | `make test-top_rx_irq` (the case alone: `make test-top_rx_evm_qpsk_mrc_1m4`) |
| EVM sweep, QPSK to 64QAM, one and two layers, 1.4 and 20 MHz, 10 to 30 dB | 36 of 36 runs, every EVM within 0.01 dB and mean element SINR within 0.06 dB of the model, on the design before the element SINR window change | within 0.5 dB | `make measure-eq` |
| element SINR per symbol against the model | at most 0.043 dB at 15 MHz, 0.130 dB over the receiver tests of `make test` (test tolerance 0.2 dB) | | `make test-top_rx_evm_sinr_15m`, `make test-top_rx_lost` |
| receiver cold search, 1.4 MHz | right identity in all 48 records over four frames, 30 records after lock with timing RMS 0.0286 sample and frequency RMS 0.00015 subcarrier (`LOCK_SLOTS` 8), on the design before confirmations were bounded | | `make measure-rx-search` |
| largest record power, full-scale pilots | 100.6 dB at 1.4 MHz, design equal to the model, below the +128 dB end of the code | | `make test-chanest_full_scale_1m4` |
| equalizer against NumPy | fixed-point error 60 to 78 dB below the signal | | `make test-eq_mmse` and the other `eq_*` tests |
| SSS detection latency | 1,468 to 1,471 cycles for four positions, 460 for one | | `make test-sss_all_candidates` |
| rotator spurs below the carrier | 106.8 dB | at least 80 dB | `make test-sched_rotator_sfdr` |
| search decimator | passband within 0.023 dB, aliases at most -60.7 dB, band stage at most -47.9 dB from 0.7 MHz | design targets 0.05 dB, 50 dB and 40 dB | `make test-search_decim_response` |
| measurement burst of 16 aligned cells into the loops | served in 1,634 cycles (at most 102 a measurement) against 86,528 before any cell can send again | no refusal | `make test-meas_aligned_burst` |
| whole scanner, slow corner, 2,959 ps | synthesized for 2,659 ps and met at 2,959 ps with the closing port budgets and 40 ps setup uncertainty: worst setup slack +191.2 ps (window scheduler's loop parameter store), then the search +195.0 ps and the channel estimator +211.5 ps, no endpoint within 150 ps, on the RTL of 7d6195a | met | `make synth` |
| whole receiver, slow corner, 2,959 ps | synthesized and met the same way: worst setup slack +78.1 ps (SSS detector's PSS check sum, the only unit within 150 ps), then the equalizer +154.5 ps and the search +160.7 ps, on the RTL of 7d6195a | met | `make synth` |
| units alone, slow corner, 2,659 ps (a tenth below the clock) and 2,959 ps | the run over every unit was last made on the RTL before the peak walk's ridge test and with the earlier port budgets of a quarter period, where every unit met 2,659 ps (least slack in the CP correlator +153.7 / +453.7 ps and the FFT +156.1 / +456.1 ps); on the current RTL and budgets the window scheduler alone misses 2,959 ps by 146.9 ps at its loop-command ready output, which the whole builds time to its receiver and meet (`sched_ready_output`); outputs that arrive 300 ps or more after the clock edge are listed in ten units and not yet registered or excepted | every unit meets 2,659 ps | `make synth-unit SYNTH_EFFORT=medium` |
| layout of single units, 2,959 ps | with the closing port budgets and recovery and removal timed, all 26 units of both builds: the channel estimator (240 macros), SSS detector (6), equalizer (174), FFT (75), search (75), CP correlator (84), cell control, window scheduler (2), replica generator, post-FFT, window reader, search decimator, registers, tracking loop (8), report DMA (12), capture store (4), timebase, ingress, FFT input mux, scheduler link, `hoh_irq`, carrier state, cycle count, measurement link and both synchronizers, each with every net routed, no DRC violation, setup, hold, recovery and removal met at both corners (least +28.3 ps setup, +2.7 ps hold, +593.3 ps recovery, +4.8 ps removal over the 26) and the routed netlist proved equal to its RTL; each row was laid out from a commit whose RTL gives the same reference for the proof as the tree's, with every package and library module that the unit uses (`doc/timing.rst`, Layout); no ECO or metal change was used | every unit of both builds | `make pnr-unit UNIT=<module> PNR_CORES=2` for each, `make pnr-table`, `make pnr-rtl-check` |
| synthesized netlist of each build from unknown values through reset and a top-level test | every control output known at the end of 32 cycles of reset and in each of the 512 cycles after, scanner and receiver, on the netlists of the RTL of 60030b6; on the scanner's netlist of that RTL `top_smoke` passes with the carrier fed for 429 beats (95,480 cycles, 971 CPU seconds), without search, records or DMA; no top-level test on the receiver's netlist | every control output known; one top-level test passes | `make gate-reset-scanner`, `make gate-reset-receiver`, `make gate-smoke-scanner` |
| proofs | rotator phase exactness from any history in every read order (bounded, depth 11), a loop command's index and phase continuity (bounded, 20), one owner per grid pair and PDP buffer (k-induction, 6), EDF queue deadlines and FFT spacing (bounded, 14) and progress within 6 cycles for jobs admitted 16 cycles ahead (bounded, 14), record ring pointers, slots and accounting (bounded, 20); 7 minutes and 398 CPU-seconds two proofs at a time; the ingress counters' step, saturation and clear (k-induction, 3), proved alone in 1 s | proved | `make -j2 formal`, `make formal-ingress_counts` |
| line and branch coverage of the shipped RTL, both builds, checkers and macro models left out | 96.6 % of lines, 94.3 % of branches over every unit test but the longest and the receiver's top-level run stopped at 100,000 cycles, 1,492 CPU seconds in the last `.ci/run`; every unit test with the same receiver run gives 97.6 % and 94.5 % | at least 90 % each | `make coverage` |
| mutants | 33 rows over twelve unit groups: 29 killed, 2 proved equivalent, 2 waived (two rows left the table when their lines were rewritten), in the last `.ci/run` | each killed, proved equivalent or waived (at most two) | `make mutants` |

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
| Acquisition trial of seed 6 | 7 of 8 trials are right within 25 ms, from runs made one at a time. On seed 6 the cell's delay-Doppler alias leads the list and is confirmed ahead of the cell's own peak, ends in the wrong identity 218, which is tracked, and leaves the cell's first record after 25 ms (`target_cold`). The first record of seed 4's cell differs from the model at 0 dB SINR (`target_cold_4`) |
| Level target on the design | the mean of power, noise and SINR over 20 records against the planted values from 0 to 25 dB is measured in the reference model only; the top-level tests hold the design to the model record by record (`level_target_design`) |
| Alias rule of the peak walk | checked against the model and the control unit tests by its designer only, with no outside review and no synthesis of the cell control after it (`alias_walk_review`) |
| Target runs against the model | every target set of `make measure` ran on the current design without the bound checkers (`MEASURE_CHECKERS=off`), not with them; the frequency run with the offsets swapped meets its target but gives two `last_index` values one sample from the model's where the frame start lies within 1/256 of a whole sample (`target_freq_swapped`), and the closest spacing of the spread sweep (1.7 samples) reaches no lock in two frames in the design or the model (`target_spread_short`); the level target is given by the reference model only |
| Record schedule against a loop frame one off | the record schedule takes a loop result's frame start as it is, so a result naming the frame before its slot replays that frame's slots at successive ticks and releases the slot late, each fire replacing the pending release; the loops no longer do this since the cell load starts a TDD cell on the frame that holds its first downlink slot (`record_frame_behind`) |
| Aligned cells found by search (`make measure`) | a strong cell and a cell 9 dB weaker on another root at the same timing: the search never lists the weaker cell at 15 MHz in the model and lists it in one list of four at 1.4 MHz, which needs the cancellation that the specification leaves to later work (`top_aligned_pairs`, not run) |
| Search levels at 20 MHz (`make measure`) | at the reset two half-frames and `DETECT_THRESHOLD` 0x1D80 with full data load, the band stage of the search decimator lists every sector of three-sector FDD sites, but 2 of 24 sectors of TDD sites at 16 dB backoff and 16 of 36 sectors of two sites 3 dB apart sum below the threshold, because roots 25 and 34 correlate at -8.3 dB and six cells share the window energy (`search_levels`); a TDD record at the 12 dB default backoff clips and spoils most search windows (`top_sectors_20m`) |
| Full load with search (`make measure`) | over two half-frames the seeded cells' energy kept the searched cell below the detection threshold of the time (14 of 16 cells tracked, no drop, latency exact at 1,071 checks, `FFT_BUSY` 36.4 %); the tests sum eight half-frames and have not been run since, because a run to two frames after every cell tracks is at least 40 ms of full load. With the band stage the model lists three of the four searched cells over two half-frames at the reset threshold (0.108 for the fourth against 0.115), and at eight half-frames the reset threshold lies below the noise (`top_load_aligned_search`, `top_load_spread_search`) |
| Low-SINR fields against the model | the spread full load over two frames differs from the model on 3 record powers at -16.6 dB SINR, where the power sits at its R/64 floor, on one frame start at -10 dB SINR (-24/256 sample against a tolerance of 16/256) and on one `last_index` (`make measure-load_spread`); `top_load_aligned` and the search runs show the same kind of differences at -10 to -17 dB; which side is wrong has not been settled |
| Tests written but not run | the same-root pair over four frames, `measure-load_aligned` and `measure-aligned_sites` on the current design, `top_rx_smoke_frame`, `top_rx_search` with the reset `LOCK_SLOTS` |
| Whole-design timing and layout | both builds, synthesized for 2,659 ps, meet 2,959 ps with the closing port budgets and 40 ps setup uncertainty, the scanner by 191.2 ps and the receiver by 78.1 ps, where 20 endpoints of the SSS detector's PSS check sum lie within 150 ps; slack in a whole build moves by up to about 150 ps when other units change, so every RTL change needs both builds run again (`build_margins`). The window scheduler alone misses its output budget at the loop-command ready by 146.9 ps in synthesis and meets it in layout only with a repair margin of 60 ps (`sched_ready_output`). Every unit of both builds is laid out clean with the current constraints. Hold between units rests on the port budgets and is not timed in any run that sees both ends. The synthesized netlist of each build leaves reset with every control output known, and the scanner's netlist passes a shortened `top_smoke`, which writes no record, while the receiver's runs no top-level test (`gate_top`) |
| EDF queue | a job admitted one to four cycles before its deadline can win the comparator tree without being started and hold it until it is removed as overdue (`edf_doomed_winner`, found by the queue proof) |
| Confirmed frame start with four CP symbols | the reset `CP_SYMBOLS` is 8, which brings all 64 PSS occurrences within one sample (`cp_frame_start`); firmware that sets 4 gets one occurrence of 64 (1.4 MHz, FDD, extended prefix, 10 dB) 1.234 samples late (`cp_frame_start_k4`) |
| Confirmation placed late with eight CP symbols | the first CP window lies four symbols earlier than with four, so for about 6 % of PSS positions the confirmation starts one occurrence (5 ms) later; the seed-1 acquisition trial of carrier 1 is one, with its record at 21.31 ms (`cp_plan_lead`) |
| SSS windows placed by a wrong prefix | when the CP prefix rule takes one prefix for the other, the SSS and PSS windows lie up to N/8 off; the joint PSS channel estimate removes the phase ramp of a window error below N/21 samples (three aligned sectors at 1.4 MHz confirmed 23 of 24 times at 5 samples in the model) but not beyond, where the model confirms none at 9 or 16 samples (`confirm_joint_ramp`) |
| Noise with a strong late path | at 25 dB a second path 3 dB down and 46 samples late still reads the noise 3.9 dB high at 20 MHz and 6.1 dB at 10 MHz (`noise_delay_spread`) |
| Delay spread at low SINR | the spread is specified against the model only from 5 dB SINR (channel-estimator manual), so the full-load tests, whose records lie at -2 to -17 dB, compare no spread |
| CP correlator | one invalid sample spoils up to three of the four CP symbols of an average, because the flag is kept per job |
| First slot after table-ready | the interface manual gives no bound on the delay from table-ready to the scheduler's taking of the timing, so a first slot whose last reference window completes within it may be measured or reported with `NO_MEAS`, the next slot then carrying the first measurement; `top_first_record` accepts either and holds the cell to the model of the case its first record names (`first_record_window`) |
| TDD waveforms | the waveform generator sets its backoff over the whole record, empty uplink subframes included, so TDD downlink clips at the default backoff; the TDD tests raise it by 4 dB |
| Verilator scenarios | Verilator draws other scenarios from the same seed, and `top_load_spread`, `top_soft_reset_load` and `top_rx_seeded` fail on the ones it draws (`verilator_scenarios`), so they and `top_load_reset`, which draws the scenario of `top_load_spread`, run in the main simulator under `TOP_SIMULATOR=verilator`; whether the design, the model or Verilator is at fault has not been found |
| Cover bins not reached | in the last `.ci/run` `make coverage-points` counted 124 of 127 cover bins hit over 107 runs; the other three (all four PDP buffers busy, a drop meeting a confirmation's pass or failure, a seed meeting a confirmation of its identity on another entry) are legal cases that no test lines up, each listed with its reason in `dv/coverage/unreached_bins.txt` (`cover_points_unreached`) |
| CI on two cores | `.ci/run` was timed on 8 cores only (1,793 s); the figure of at least 62 minutes on two cores is half the CPU time of `make test`, `make formal` and `make coverage`, not a run on a two-core machine |
| Checkers at the end of reset | the bound checkers gate their assertions by the sampled reset instead of a disable clause, which cost about half of a top-level run, so no assertion is checked at the clock edge where reset, clear or a soft reset ends (`checker_reset_edge`) |
| Carrier stopped without a soft reset | a plain disable and restart at another bandwidth in mid-slot once left unknown values in the channel estimator in an earlier version of `top_cover_walk`; the bandwidth fault behind it is fixed and tested, but the first symptom was not reproduced (`carrier_restart_estimator`) |
| Gate-level top-level test | the scanner's netlist passes `top_smoke` with the carrier fed for 429 beats, which feeds no PSS, so no search, record or DMA write has run on a netlist; the netlist simulates about 100 cycles a CPU second, and the receiver's netlist runs no top-level test (`gate_top`) |
| Rule exceptions | some combinational constant multiplies in the cell control, CORDIC and channel-estimator adders wider than 32 bits remain |
| Tests written by designers | the unit testbenches' models, the estimator changes to the reference model, `top_rx_evm_sinr_15m`, `top_late_command` (whose case runs in `top_load_reset`), `top_rx_evm_sinr_wrap` and the per-symbol SINR check of the receiver tests were written by the units' designers; the other top-level tests were written without reading the RTL |
| Masked slots stepped in order | a masked slot is stepped only after the cell's update for the slot before it, so a downlink slot with neither a measurement nor a drop report would leave the masked slots after it unstepped; no such case is known (`coast_chain`) |
| Element SINR in deep fades | the element SINR code is held to its formula only from -2.4 to 28.3 dB; a top-level element in a deep fade read -20.6 dB against -14.2 dB from the planted channel, not yet traced to the estimate or the SINR path (`element_sinr_low`) |
| Equalizer element input | synthesized alone with the whole build's trade-off of area against speed, the solver's element input had 137.3 ps of slack, under the 150 ps margin, in a run not repeated since (`eq_element_input`) |
| Drop clear in the estimator store | with the store's clear on a drop report of the entry's own generation removed in a copy, `chanest_dr5_stale_pairs` still passes, because the consecutive-symbol rule and the need for both antennas to pair already break the chain there; no test shows a case in which the clear changes a result (`store_drop_clear_unobserved`) |
| Job check at the index wrap | the confirmation sequencer forms both halves of its job check from one index, and no directed test puts a check on the cycle in which the index's lower 24 bits wrap (`confirm_check_wrap`) |
| Whole layout run | `make synth` passes on the current tree; `make pnr` has not passed in one run on it: in the one run made, the channel estimator's proof ran out of its 1,800 s wall budget on a loaded machine and a full disk stopped the units after it, so every layout row comes from its own `make pnr-unit` and the netlist runs date from an older RTL (`pnr_whole_run`) |
| Memory above the plan | the FFT holds about 404 kbit against the plan's 330 kbit (reason in `doc/fft.rst`) |
