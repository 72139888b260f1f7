Test plan
=========

Verification is written from the interface and architecture manuals. One
floating-point reference model of the chain, a class-based constrained-random
testbench with a scoreboard, four unit testbenches and a set of small unit
tests check the design. Expected values always come from the model, from NumPy
or SciPy, or from the planted truth, never from the design. Every result is
reported with the make target that produced it.

Every test is a make target ``test-<name>``. A test passes only when its log
holds ``TEST PASSED`` and no error. ``make test`` runs all of them on fixed
seeds with assertions on and fails when a test fails that is not listed in
``dv/known_issues.txt``. ``make measure`` runs the full seeded sets of the targets in
parallel, and its run time is given in the README once measured. A testbench
fails through ``$fatal`` or ``$error`` on any mismatch and has a cycle
watchdog that fails it.

Reference model
---------------

The model (``dv/model``) is NumPy and SciPy in floating point and works on
whole slots. It holds the waveform generator, which builds LTE-structured
frames (PSS and SSS from the standard's definitions, cell reference signals,
random QAM data), applies the planted fractional delay, multipath, frequency
offset, power, noise, gaps and converter overflows, and writes the SSS, sign
and pilot tables that are loaded identically into the design. The chain model
follows the architecture manual step by step: search metric and peak list, CP
estimator, offset split, SSS detection, LS estimation, CIR, first path, delay
spread, loops, lock states, records and equalized elements. Where the manual
fixes a rounding or saturation that is visible at a port, the model uses it.

The generator and the model run before the simulation. A scenario is drawn by
the testbench in a first pass (``+scenario_only``), written to
``build/top/<test>/scenario.json``, turned into sample files, tables and
expected records by the model, and then run in a second pass with the same
seed.

Top-level testbench
-------------------

The top-level testbench and every ``top_*`` test below are planned. The
testbench (``dv/tb``) instantiates ``hoh_scanner_top`` or
``hoh_receiver_top`` and these classes:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Class
     - Function
   * - ``hoh_sample_driver``
     - One per stream. Drives beats from the sample file with random jitter
       within the tolerance, gaps, overruns, overflow flags and ``tvalid``
       patterns. Records the cycle of every accepted beat.
   * - ``hoh_pps_driver``
     - Drives ``pps_i`` away from clock edges at planted cycles.
   * - ``hoh_axil_master``
     - Firmware model. Register access with random delays, the seed, table
       and table-ready sequences, ring service, interrupt handling.
   * - ``hoh_axi_memory``
     - AXI4 write slave with random ready and response delays and error
       injection. Checks the burst format of the interface manual.
   * - ``hoh_eq_sink``
     - Receiver element sink with random backpressure.
   * - ``hoh_scenario`` and subclasses
     - Constrained-random scenarios (below).
   * - ``hoh_scoreboard``
     - Compares records, snapshots and elements with the model and the truth.

Protocol checkers (AXI4-Lite, AXI4 write, AXI4-Stream) are bound to the
ports in every top-level test.

Scenarios
~~~~~~~~~

``hoh_scenario`` randomizes bandwidth per carrier, prefix, duplex and downlink
mask, cell identities and entries, frame timing with fraction, frequency
offset (up to plus or minus 2.2 subcarriers), power, multipath profile, SNR,
gaps and overflow bursts, beat jitter and backpressure. Array sizes and
payloads are filled in ``post_randomize``. Subclasses fix what a test needs:
``hoh_scn_seeded`` (cells seeded by command), ``hoh_scn_search`` (cells found
by search), ``hoh_scn_noise`` (no cell), ``hoh_scn_load`` (16 cells, 20 MHz,
aligned or not), ``hoh_scn_receiver`` (serving cell and neighbours),
``hoh_scn_reset`` (resets in mid-traffic) and ``hoh_scn_corner`` (the corner
cases).

Scoreboard
~~~~~~~~~~

The scoreboard checks every record written to the ring:

- fields against the model's record of the same cell and slot, within the
  tolerances of each test
- ``frame_start`` and ``freq_offset`` against the planted truth
- release time: ``m_axi_awvalid`` of an idle master rises exactly
  D\ :sub:`bw` cycles after the nominal tick of ``last_index``, where the tick
  is computed from the first accepted beat of antenna 0
- sequence numbers without unexplained gaps, and drop counters that explain
  every gap
- ring protocol: address, pointer advance after OKAY only, no write to an
  unread slot

It also checks snapshots tap by tap against the model, the equalized elements
against the model, and every counter and interrupt against the events the
drivers planted.

Unit testbenches
----------------

Tests marked planned do not exist yet. The others exist in ``dv/unit``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - ``fft_sqnr``
     - Full-scale random input at every size and direction against
       ``numpy.fft``. SQNR at least 65 dB.
   * - ``fft_mixed``
     - Back-to-back jobs of random sizes and directions with no gap. Tags,
       exponents, no output stall.
   * - ``fft_latency``
     - One fixed latency for every size and direction.
   * - ``fft_exponent``, ``fft_tag``, ``fft_reset``
     - Block exponent, tag and invalid flag passed through, reset in
       mid-job.
   * - ``fft_speed`` (planned)
     - Simulator cycles per second on the FFT testbench.
   * - ``sched_edf_deadlines`` (planned)
     - Random jobs. Earliest deadline first, ties to the lower place, drop at
       deadline, no overlapping beats.
   * - ``sched_reservations`` (planned)
     - Grids and PDP buffers reserved at start, released on result, drop and
       stale generation.
   * - ``sched_soft_reset_release`` (planned)
     - Late release from a soft-reset carrier does not free the other
       carrier's grid.
   * - ``sched_queue_places`` (planned)
     - Confirmation jobs fill their 32 places. CIR and forward jobs still
       enqueue and start.
   * - ``sched_invalid_window`` (planned)
     - Invalid symbol-4 window. Grids and PDP buffer come back, slot
       unmeasured.
   * - ``sched_rotator_phase`` (planned)
     - Phase of every sample equals fw n + offset modulo 2^32 in any serving
       order, across index wrap and parameter changes.
   * - ``sched_loop_cmd`` (planned)
     - Loop command accepted only when no window uses the old set, effective
       exactly at m.
   * - ``pss_search_roots`` (planned)
     - Three roots, nine hypotheses, peak list against the model.
   * - ``pss_search_gaps`` (planned)
     - Gaps and overflow bursts in the first half-frame. No stale sums.
   * - ``chan_est_first_path`` (planned)
     - Planted CIRs. First path, fraction within 1/64 sample, delay spread,
       power, noise.
   * - ``chan_est_fll_pairs`` (planned)
     - Pairs only from consecutive valid reference symbols.

Small unit tests of the other units:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - ``frontend_tick``, ``frontend_frame``
     - Tick phase from the first beat, 15 MHz pattern, frame wrap.
   * - ``frontend_jitter``
     - Beats up to the jitter tolerance keep their index.
   * - ``frontend_faults``
     - Gap, overrun and overflow words and counters.
   * - ``frontend_pps``, ``frontend_wrap``
     - PPS index and phase with the delay removed, index wrap.
   * - ``frontend_reset``, ``frontend_soft_reset``
     - Reset and soft reset in mid-traffic.
   * - ``frontend_capture``
     - Capture store banks, read latency, write buffer.
   * - ``lib_*``
     - RAM wrappers, FIFO, synchronizers, CORDIC, divider, square root, dB
       converter.
   * - planned
     - ``decim_response``, ``pss_gen_replicas``, ``cp_corr_ml``,
       ``post_fft_shift``, ``sss_detect_candidates``, ``track_loop_steps``,
       ``cell_ctrl_commands``, ``regs_access``, ``report_dma_ring``,
       ``irq_w1c``, ``equalizer_mmse``.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 34 22 24 20

   * - Target
     - Figure
     - Test
     - Make target
   * - Frame timing, 20 MHz, single path, 10 dB SNR per element, 60 records
       after lock
     - RMS error at most 1/16 sample
     - ``top_timing_single_20m``
     - ``measure-timing``
   * - Frame timing, three paths, first path 3 dB below the strongest
     - RMS error at most 1/4 sample
     - ``top_timing_multipath_20m``
     - ``measure-timing``
   * - Frequency, 5 dB, planted offsets up to 2.2 subcarriers
     - Residual RMS at most 0.01 subcarrier
     - ``top_freq_5db``
     - ``measure-freq``
   * - Acquisition, 1.4 MHz, 0 dB, 8 seeded trials (two per run, one per
       carrier)
     - Correct identity and frame start within one sample, PENDING within
       25 ms, in at least 7 trials
     - ``top_acq_1m4``
     - ``measure-acq``
   * - False cells, eight 20 ms noise-only runs
     - At most one cell reaches TRACK
     - ``top_false_alarm``
     - ``measure-acq``
   * - Load, two 20 MHz carriers, 16 cells, two frames
     - No deadline drop, ``FFT_BUSY`` reported
     - ``top_load_full``
     - ``measure-load``
   * - FFT
     - SQNR at least 65 dB
     - ``fft_sqnr``
     - ``test-fft_sqnr``
   * - Equalized elements
     - EVM within 0.5 dB of the model
     - ``top_eq_evm``
     - ``measure-eq``

``make test`` runs one seed of each target test. The full sets run under
``make measure``, which depends on every ``measure-*`` target.

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Case
     - Test
   * - Offset exactly half a subcarrier
     - ``top_offset_half``
   * - Two cells on one root, three samples apart, 6 dB apart
     - ``top_same_root_close``
   * - Extended-prefix TDD cell on one carrier, normal-prefix FDD cell on the
       other
     - ``top_mixed_carriers``
   * - Gap inside an FFT window
     - ``top_gap_window``
   * - Sample index wrap with PPS in the cycle a window closes
     - ``top_wrap_pps``

Bring-up
--------

``top_smoke_1m4`` runs the scanner end to end on one cell at 1.4 MHz, found
by search, confirmed, seeded with its pilot table and tracked for 20 slots.
Its records are checked against the model with loose tolerances.

Interface tests
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - ``top_axil_errors``
     - Every SLVERR case of the register map, byte strobes, group reads.
   * - ``top_shadow_wrap``
     - RW/S writes before, in and after the wrap cycle.
   * - ``top_cmd_races``
     - Every row of the command meeting table, commands timed against
       hardware transitions.
   * - ``top_ring_full``
     - Full ring, drops, counters, interrupt, ``RING_RD`` write in the full
       test cycle.
   * - ``top_dma_error``
     - Error responses, stop, records while stopped, clear and resume.
   * - ``top_snapshot``
     - Snapshot format and order with records, cancellation cases.
   * - ``top_pps_capture``
     - Capture index and phase at every phase of a period, both carriers.
   * - ``top_sample_jitter``
     - Jitter up to the tolerance, overrun beyond it.
   * - ``top_irq``
     - Every source, enable, W1C against a same-cycle event.
   * - ``top_latency_all_bw``
     - D\ :sub:`bw` at every bandwidth with reader traffic and jitter.

Design-review tests
-------------------

Every row of the design review names its covering test, and each of those
tests is in this plan. Tests that appear only there are
``top_confirm_tdd_fdd``, ``top_three_roots``, ``top_load_aligned``,
``top_soft_reset_phases``, ``top_tdd_fll_residual``, ``top_pending_delay``,
``top_search_gap_noise``, ``top_startup_aligned_search`` and
``top_eq_ref_missing``.

Reset tests
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - ``top_reset_traffic``
     - ``rst_n`` asserted in mid-traffic on every port. All ready and valid
       outputs low in reset. An AXI4-Lite access in the first cycle after
       reset ends completes normally.
   * - ``top_soft_reset_each``
     - Each carrier's soft reset alone in mid-traffic, the other carrier's
       records unchanged against the model, a seed and a register access in
       the first cycle after it ends.
   * - ``top_disable_each``
     - ``ENABLE`` cleared and set in mid-traffic, counters kept.
   * - ``top_random_init``
     - Start from a random register state. Every control output known after
       reset.

Coverage
--------

Line and branch coverage is measured in Verilator on the same tests, with a
goal of 90 %. Every exclusion is listed with its reason. The functional cover
points are:

- bandwidth, prefix and duplex of every carrier, crossed
- every cell state transition and every command in every state
- every row of the meeting tables of the interface manual
- queue occupancy reaching the 32 shared places and all 64 places
- all eight grids and all four PDP buffers in use
- each interrupt source, ring full, DMA error and snapshot cancel
- equalizer drop, MMSE and MRC
- each period length of the 15 MHz pattern at a beat and at a PPS edge
- index wrap inside a window

Formal
------

SymbiYosys proves these properties at small sizes (queue of 4 places, 2 grids,
1 PDP buffer, 2 entries). Each is also a concurrent assertion in the unit's
checker module and runs in every simulation. A bounded proof states its depth
in the result.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``rot_phase``
     - The rotator phase of sample n is fw n + offset modulo 2^32 for the set
       in force at n.
   * - ``sched_deadline``
     - No job starts after its deadline. No two jobs' FFT beats overlap.
   * - ``sched_owner``
     - A grid or PDP buffer has at most one owner, and only its owner
       releases it.
   * - ``sched_progress``
     - A job with its reservations free starts or is dropped within a bound.
   * - ``ring_integrity``
     - ``RING_WR`` advances only after OKAY, never onto ``RING_RD``, and no
       burst targets an unread slot.

Mutants
-------

Thirty one-line faults are drawn once with ``shuf`` across the units, half of
them in control logic, and a script picks each one's fault from a fixed list
of operators. The table of old text, new text and catching test is committed
before any run. These are deliberate test bugs. Each is applied to a copy of
the RTL and run against its test, and a survivor gets a new test or is shown
equivalent, with at most two waived for a stated reason. ``make mutants`` runs
them.

Simulator speed
---------------

The plan's run times depend on these figures, which have not been measured.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Testbench
     - Simulator
     - Cycles per second
     - Make target
   * - FFT unit testbench
     - main simulator
     - not yet measured
     - ``test-fft_speed``
   * - FFT unit testbench
     - Verilator
     - not yet measured
     - ``coverage``
   * - Scanner, one cell at 1.4 MHz
     - main simulator
     - not yet measured
     - ``test-top_smoke_1m4``
   * - Scanner, 16 cells at 20 MHz
     - main simulator
     - not yet measured
     - ``test-top_load_full``
   * - Receiver, serving cell at 20 MHz
     - main simulator
     - not yet measured
     - ``test-top_eq_evm``
