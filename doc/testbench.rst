Testbench
=========

The top-level testbench is a class-based SystemVerilog framework in ``dv/tb``.
The package ``hoh_tb_pkg`` holds the classes, five interfaces with clocking
blocks connect them to the ports of ``doc/interface.rst``, and the harnesses
``tb_scanner`` and ``tb_receiver`` instantiate ``hoh_scanner_top`` and
``hoh_receiver_top``. It uses no UVM library and runs unchanged in the
simulator and in Verilator 5.052 (``--binary --timing --assert``).

Cycles
------

Every interface counts clock edges from 0. Cycle c is the clock period that
ends at rising edge c + 1, and a clocking block samples at that edge the values
of cycle c. A beat, a handshake or a PPS edge is said to happen in the cycle in
which it is sampled. One clock period is 2,960 simulation time units, read as
picoseconds, so that the PPS and reset drivers can place edges inside a cycle.

Components
----------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Interface or class
     - Function
   * - ``hoh_pins_if``
     - ``rst_n``, ``pps_i`` and ``irq_o``.
   * - ``hoh_sample_if``
     - One AXI4-Stream sample port.
   * - ``hoh_axil_if``
     - AXI4-Lite, with a master and a slave clocking block.
   * - ``hoh_axi_wr_if``
     - AXI4 write channels, with a slave and a master clocking block.
   * - ``hoh_eq_if``
     - Equalized element stream of the receiver.
   * - ``hoh_sample_driver``
     - Plays one stream's sample file on its carrier's tick grid, with the
       faults of its ``hoh_sample_plan``. Logs the cycle of every accepted
       beat.
   * - ``hoh_tick_grid``
     - Nominal ticks of a carrier from the cycle t0 of its first antenna 0
       beat. The record latency is counted from this grid.
   * - ``hoh_pps_driver``
     - Rising edge of ``pps_i`` in a chosen cycle at a chosen fraction of the
       period.
   * - ``hoh_reset_driver``
     - Asserts and releases ``rst_n`` inside a cycle and gives the first
       cycle after the design's reset ends.
   * - ``hoh_axil_master``
     - Register read, write, expected SLVERR, poll, and a write offered in
       one exact cycle. Checks the response times of the interface manual.
   * - ``hoh_axi_memory``
     - AXI4 write slave with random AW, W and B delays and error responses at
       chosen bursts or at random. Checks the burst rules and keeps every
       burst with its cycles.
   * - ``hoh_eq_sink``
     - Element sink with random backpressure and long stalls.
   * - ``hoh_firmware``
     - Tables, ring, carriers, seeds, table-ready on PENDING (with an
       optional delay), interrupt service, snapshot requests and the counter
       checks.
   * - ``hoh_scenario`` and subclasses
     - Constrained-random scenario, written as the generator's JSON.
   * - ``hoh_scoreboard``
     - Record, ring, latency and snapshot checks (below).
   * - ``hoh_tb_log``
     - Named checks and the verdict.
   * - ``hoh_watchdog``
     - Fails the test with ``$fatal`` after a cycle limit.

Register offsets come from ``hoh_tb_regs_pkg``, which
``dv/tb/gen_regs_pkg.py`` writes from ``sw/hoh_ofdmrx_regs.h``. The package is
committed and must be written again when the header changes.

Run flow
--------

A top-level test runs in two passes of the same harness with the same seed.

1. The scenario pass (``+scenario_only``) randomizes the scenario and writes
   ``scenario.json`` into the run folder. In the main simulator it compiles
   the harness without the design (``HOH_SCENARIO_ONLY`` defined, file list
   ``dv/tb/<bench>_scenario.f``), which keeps the drawing process in its
   place and so draws the same scenario.
2. The generator writes the waveform and tables
   (``python -m hoh_model waveform``), the model writes the expected records
   of every carrier (``python -m hoh_model track``) and
   ``dv/tb/truth_table.py`` flattens the truth.
3. The run pass randomizes the scenario again, fails unless it matches
   ``scenario.json`` line for line, loads the files and runs the test.

Randomization differs between simulators, so both passes must run in the same
one.

.. list-table:: Harness plusargs
   :header-rows: 1
   :widths: 24 76

   * - Plusarg
     - Meaning
   * - ``+test=NAME``
     - Test to run (``top_seeded_track``, ``top_smoke_1m4``,
       ``top_pending_delay``, ``top_dma_error``, ``top_reset_traffic``,
       ``top_backpressure``).
   * - ``+run=DIR``
     - Run folder, ``build/tb/NAME`` by default.
   * - ``+seed=N``
     - Seed written into the scenario for the generator.
   * - ``+scenario_only``
     - Scenario pass.
   * - ``+max_cycles=N``
     - Watchdog limit, 200,000,000 by default.
   * - ``+eq_bw=N``, ``+eq_snr=N``, ``+eq_layers=N``, ``+eq_order=N``
     - Bandwidth code, SNR, layers and QAM order of the receiver's element
       tests, given to both passes.

File formats
------------

The generator's and the model's files are used as they are.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``scenario.json``
     - The generator's scenario: seed, and per carrier bandwidth code,
       prefix, duplex, frames, ``start_index`` (the index preload), SNR,
       gaps and overflow spans as ``[antenna, offset, count]``, and cells.
   * - ``stream<s>.txt``
     - One line per sample index from ``start_index``: I, Q, overflow,
       present (decimal).
   * - ``sss_candidates.hex``, ``sss_signs.hex``
     - Table words in register order, one 32-bit hex word a line.
   * - ``pilots_c<c>_id<id>.hex``
     - The 1,000 pilot table words of a cell.
   * - ``records_c<c>.hex``
     - Expected records, eight 64-bit hex words each, word 0 first.
   * - ``records_unmeasured_c<c>.hex``
     - The same with each cell's first slot unmeasured (model option
       ``--unmeasured 1``), for tests whose first slot can go either way.
   * - ``seed.json``
     - Written by tests that seed a cell off its planted values, as
       ``[carrier, entry, timing offset, frequency offset, first slot]``
       lists. The model seeds the cell that far off and tracks it from that
       slot count after its first frame.
   * - ``truth.txt``
     - Written by ``truth_table.py`` from ``truth.json`` (below).
   * - ``snapshots_c<c>.txt``
     - The model's four CIRs of every measured slot, for the snapshot check
       (model manual).
   * - ``elements_c0.txt``
     - The model's equalized symbols of the serving cell with the values
       sent, for the element checks (model manual).

``truth.txt`` has one line per carrier and one per planted cell, fields
separated by spaces:

.. code-block:: text

   carrier <c> <bw code> <start_index> <samples> <extended_cp> <snr_db>
   cell <c> <cell_id> <extended_cp> <tdd> <tdd_config> <first path index> <first path fraction> <freq_offset> <power_db> <snr_re_db> <serving>

The first path is the frame start plus the smallest tap delay. Its index is
taken modulo 2^48 and written apart from its fraction in [0, 1), so that the
fraction keeps its precision near the index wrap. ``freq_offset`` is in
subcarriers.

Writing a test
--------------

A test is a subclass of ``hoh_top_test`` in ``hoh_top_tests.svh`` or in a
file of its group (``hoh_top_tests_dma.svh`` for the DMA, snapshot, interrupt
and soft-reset tests, ``hoh_top_tests_eq.svh`` for the receiver's element
tests), each with its own function that maps names to classes. It
chooses its scenario class in ``make_scenario``, sets component knobs in
``configure`` (error responses, PENDING delay, backpressure), and runs its
sequence in ``body``, usually ``bring_up``, ``seed_planted_cells`` and
``wind_down``. It declares the checks it depends on with
``hoh_tb_log::require``, and ``hoh_make_test`` maps its name to the class.

Every check has a name. A failed check calls ``$error``. At the end the log
lists every check, and ``TEST PASSED`` is printed only when no check failed,
every required check ran, and every failure planted with
``hoh_tb_log::expect_failure`` happened.

Scoreboard
----------

The scoreboard takes the bursts of the memory model in order. A burst inside
the ring is a record, a burst inside an armed snapshot is a snapshot part, and
any other burst fails. For each record it checks:

- the slot address against its own count of OKAY responses, and that the
  slot does not hold an unread record
- sequence numbers, and at the end that the missing numbers and error
  responses equal the three drop counters
- the release time: ``m_axi_awvalid`` never rises before the nominal tick of
  ``last_index`` plus D\ :sub:`bw`, nor before 4 cycles after the previous B
  handshake. When no burst was outstanding at the release it rises exactly
  then, or 4 cycles after that B handshake if it came 1 to 3 cycles before
- ``last_index`` inside the slot and radio frame that the record names, and
  one entry only for each identity of a carrier
- the lock state against the lock rule of the interface manual, applied with
  the reset values of the lock registers to the cell's earlier records, while
  no slot of the cell is missing. A slot in a masked subframe of a seeded cell
  leaves both runs as they are and reads ``HOLDOVER`` once the cell is locked
- for a record with ``NO_MEAS`` that follows the cell's previous slot, the
  change of the frame start, ``freq_offset`` and ``freq_word`` from that slot
  against the model's change. In such a slot the loops coast, so the change is
  the loop rate, and a value held from the previous slot fails once the rate
  exceeds the tolerance below
- no unknown bits, reserved bits zero, slot range, the flag rules, and
  ``sinr`` against ``rs_power`` - ``noise`` with the saturation rule of the
  interface manual
- the model's record with the same carrier, identity and ``last_index``. For
  cells found by search (``check_model_loops`` off) only the exact fields,
  flags and powers are compared, because the model's loops start from the
  planted truth and the design's from the confirmation
- identity and frame type against the truth, and from the first ``LOCKED``
  record of a cell on, frame start and frequency against the truth

The interface manual allows a cell's first slot to be measured or not when its
last reference window completes shortly after table-ready, so a test can load
``records_unmeasured_c<c>.hex`` beside the usual records. The cell's first
record must then be of the first slot of both sets, and its flags choose the
set for every record of the cell: ``TIMING_VALID`` the model that measures the
slot, ``NO_MEAS`` the model in which the slot coasts from the seed and the next
slot carries the first measurement (``model_alternative``).

Timing and frequency errors after lock are summed per carrier for the RMS
figures of the targets. Firmware reads of the ring are checked word by word
against the bursts.

A snapshot's 17 bursts must follow the record of its slot, or stand in its
place when the full ring dropped the record, in which case the header's
sequence number must be one that no written record carries. The header must
match the record, and each of the four CIRs must match the model's taps
``first_tap`` + j (modulo M) with its block exponent applied, with an error
energy at least 40 dB below the energy of those taps. ``first_tap`` must be
floor(first path) - 8 of the model's first path, or one away from it where
that first path lies within 0.1 of a whole tap.

Tolerances
----------

.. list-table::
   :header-rows: 1
   :widths: 36 24 40

   * - Field
     - Tolerance
     - Against
   * - ``cell_id``, ``slot``, ``bw``, prefix, duplex, ``last_index``
     - exact
     - model
   * - ``lock``, flags [5:0]
     - exact
     - model
   * - ``frame_start`` with ``frame_frac``
     - 16/256 sample
     - model
   * - ``freq_offset``, ``freq_error``
     - 656/65,536 subcarrier
     - model
   * - ``freq_word``
     - 2^20 of 2^32
     - model
   * - ``rs_power``
     - 1 dB
     - model
   * - ``noise``, ``sinr``
     - 1.5 dB
     - model
   * - ``delay_spread``
     - 64/256 sample
     - model, where the model's ``sinr`` is at least 5 dB
   * - ``timing_error``
     - 16/256 sample
     - model, when both have ``TIMING_VALID``
   * - Change of frame start, ``freq_offset`` and ``freq_word`` in a slot
       with ``NO_MEAS``
     - 2 field units, plus 1/32 of the sum over the cell's earlier measured
       slots of one unit more than the difference of the errors
     - model
   * - ``pps_offset`` minus ``frame_start``
     - exact
     - model
   * - Release of the record burst
     - 0 cycles
     - D\ :sub:`bw` table
   * - Frame start after lock
     - 1 sample
     - truth
   * - Frequency after lock
     - 0.05 subcarrier
     - truth

The bound on the coasting change follows from the loop form. Both loops add
KI e to the rate in a measured slot, so the design's and the model's rates can
part by at most KI times the difference of the errors they reported, and 1/32
is the largest integral gain of the reset gain registers. The word's bound is
the frequency bound, one unit wider, scaled by 2^16 / N.

The other model tolerances are those of ``dv/model/hoh_model/record.py``. The
target figures (RMS timing at most 1/16 and 1/4 sample, RMS frequency at most
0.01 subcarrier) are compared by the target tests, not per record.

Sample driver
-------------

Sample j of a start is due at tick(j) + h, where the period of sample 0 opens
h cycles before t0. Sample 0 of both antennas is offered in the same cycle
and held until taken, which fixes t0. The plan adds:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Plan entry
     - Effect
   * - ``jitter_mode``
     - ``JITTER_RANDOM`` moves a share of the beats uniformly within the
       tolerance, ``JITTER_EDGE`` moves them to exactly plus or minus the
       tolerance. The tolerance is the floor(P/2) - 1 cycles of the interface
       manual, not the wider period bound.
   * - ``forced_jitter``
     - A given offset for one sample, for example h + 1 to land in the next
       period.
   * - ``gap``
     - No beat for the sample.
   * - ``overrun``
     - A second beat in the same period, one cycle after the first, with
       inverted data.
   * - ``overflow``
     - ``tuser[0]`` set on the sample's beat.
   * - ``early_beats``
     - Beats on antenna 1 before the first antenna 0 beat.

Samples next to a forced, overrun or beyond sample are sent without jitter,
so beats never swap order.

Self-test
---------

``tb_framework_selftest`` (``dv/unit/tb``) runs the framework without the
design. A register file responder with SLVERR at chosen addresses answers the
AXI4-Lite master, a monitor with its own tick grid checks the sample drivers
at all six bandwidths, a burst generator writes records packed from the
header's field positions into the memory model, and the scoreboard's decoder
must return every field. The generator's and model's files of the case
``dv/tests/cases/tb_selftest_scenario.json`` are read through the framework,
and the model comparison is shown to pass on the model's own record and to
fail on shifted copies. Planted failures show that the SLVERR, register,
strobe, latency, scenario and model checks can fail.

``tb_framework_speed`` runs the same testbench with one million cycles of
plain traffic (two sample drivers at 20 MHz with jitter, back-to-back register
reads, the memory and the sink) and prints the simulated cycles per second.
Its figures are in the "Simulator speed" table of the test plan. The design is
absent from them, so they are upper bounds for the top-level tests.

Status
------

The scanner tests run as ``make test-<name>`` from ``dv/unit/toptest``, with
the run folder ``build/toptest/<name>``. Each target runs the scenario pass,
the generator and the model for both carriers (60 slots), and the run pass.
The run pass writes ``ring_records.txt`` with every ring record beside the
model's record of the same slot. Their results are in the test plan. The
receiver harness has no make target yet.
