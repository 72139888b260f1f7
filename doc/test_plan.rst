Test plan
=========

Verification is written from the interface and architecture manuals. One
floating-point reference model of the chain, a class-based constrained-random
testbench with a scoreboard and the unit testbenches in ``dv/unit`` check the
design. Expected values always come from the model, from NumPy or SciPy, or
from the planted truth, never from the design. Every result is reported with
the make target that produced it.

Every test is a make target ``test-<name>``. A test passes only when its log
holds ``TEST PASSED`` and no error. ``make test`` runs all of them on fixed
seeds with assertions on and fails when a test fails that is not listed in
``dv/known_issues.txt``. ``make measure`` runs the long runs and the seed
sets outside CI (see Measurement runs below). A testbench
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
``scenario.json`` in the run folder (``build/tb/<test>``), turned into sample files, tables and
expected records by the model, and then run in a second pass with the same
seed.

Top-level testbench
-------------------

The framework of the top-level testbench is in ``dv/tb`` and is described in
the testbench manual. It instantiates ``hoh_scanner_top`` or
``hoh_receiver_top`` and is checked without the design by
``tb_framework_selftest``. Protocol checkers (AXI4-Lite, AXI4 write,
AXI4-Stream) are bound to the ports in every test of the framework.

``top_smoke`` and ``top_replica_reset`` are directed tests of the scanner top
outside the framework. ``top_smoke`` covers outputs in reset and the reset
release, an access in the first cycle after reset, reset values, SLVERR cases,
the replicas and their interrupt, and a 1.4 MHz carrier with ``tready``, a PPS
capture and the index count. ``top_replica_reset`` soft-resets carrier 0
before the first replica job starts and still expects ``REPLICA_READY`` within
20,000 cycles, and it compares ``FFT_BUSY`` of a 30,000-cycle window with the
cycles counted at the FFT ports from the cycle after each job's first input
beat to its last output beat.

``top_smoke`` also runs on the synthesized netlist of the scanner under
``make pnr`` (timing manual, Gate-level runs). The bench is then compiled with
``HOH_GATE_NETLIST`` defined, which leaves out the two monitors of
``top_replica_reset`` because they read RTL signals, and ``+beats=429`` feeds
the carrier for 429 beats instead of 5,000. The PPS edge comes at three fifths
of the beats in either run. In the shorter run it comes at beat 257 and is
captured with index 0x1_0000_0000, the first past the carry into the upper
word, and 429 is the shortest run that keeps it there. Every other check and
expected value is the same in both runs. The PSS of root 25 starts at beat
3,000 of each half-frame, so the shorter run feeds no PSS to the searcher.

The framework's scanner tests below run as ``make test-<name>`` from
``dv/unit/toptest/test.mk`` on seed 1. Every record is checked by the
scoreboard, including the release time against D\ :sub:`bw`. The cycles are
those simulated, and the wall times are those of the last run of each target,
with four to ten scanner simulations sharing 8 cores, model and compile
included.
Every other ``top_*`` test in this plan is planned, and where a unit test
already checks the same rule it is named beside it.

.. list-table::
   :header-rows: 1
   :widths: 18 42 12 10 18

   * - Test
     - Stimulus
     - Cycles
     - Wall (s)
     - Result
   * - ``top_smoke_1m4``
     - One FDD cell at 1.4 MHz found by search on carrier 0, confirmed, and
       answered with table-ready only after the next search cycle
       (``+hold_pending``). At the cell's second record, one entry only was
       PENDING after that search cycle, and one entry holds the identity.
       The cell is then tracked with ``LOCK_SLOTS`` at its reset value until it has two
       ``LOCKED`` records, in a six-frame waveform. Carrier 1 has no cell
       and is searched as a false-cell run (``+noise_carrier``). Under
       ``make measure``, because ``top_cold_search`` (Targets) makes the same
       checks at 0 dB in ``make test``.
     - 11,728,075
     - 2,637 (machine loaded)
     - passes, no false cell
   * - ``top_seeded_track``
     - One seeded FDD cell at 1.4 MHz, two frames, records against the model
       and after lock against the truth. Under ``make measure``, because
       carrier 1 of ``top_target_freq`` tracks a seeded 1.4 MHz cell to lock
       with the same checks in ``make test``.
     - 6,847,000
     - 739
     - passes
   * - ``top_pending_delay``
     - As ``top_smoke_1m4`` with the held answer, three frames,
       ``LOCK_SLOTS`` at its reset value and no lock, ending at the cell's
       second record. Under ``make measure``, because ``top_smoke_1m4``
       makes the same checks at the same point of its run.
     - 10,147,000
     - 1,727
     - passes
   * - ``top_reset_traffic``
     - A seeded cell on each carrier in the first two slots of a one-frame
       waveform, ``rst_n`` asserted while a record burst is in its data
       beats and register accesses and sample beats flow, then an access and
       a beat in the first cycle after reset, and the run again up to two
       records of each cell.
     - 805,109
     - 480
     - passes
   * - ``top_backpressure``
     - As ``top_seeded_track`` with AW and W ready 10 % and 20 % of cycles,
       B delayed up to 2,000 cycles, a ring of 4 slots read every fourth
       record, so that the ring fills and records are dropped. Under ``make
       measure``, because ``top_dma_ring`` holds six slots of the same
       backpressure in ``make test``.
     - 6,847,000
     - 717
     - passes
   * - ``top_rx_smoke``
     - Receiver top, one seeded FDD serving cell at 1.4 MHz and at least
       25 dB in a one-frame waveform, sink ready 70 % of cycles, stopped
       12 slots after the seed (``+run_slots=12``). Records as in
       ``top_seeded_track``. At least 50 whole symbols in time order, no
       discard, and the data estimates of valid windows within -15 dB EVM
       of the nearest 16QAM point and within 1 dB of unit mean power. A
       symbol cut by the stop at the end of the stream is left out. The
       same test over the whole frame is ``top_rx_smoke_frame``. Both are
       runs of ``make measure``, because ``top_rx_seeded`` shows the same
       sink and the stream against the model in ``make test``.
     - 2,042,000
     - 486
     - passes: 75 symbols, EVM to the grid -18.9 dB, mean power 0.05 dB
   * - ``top_sectors_1m4``
     - Three sectors of one TDD site at 1.4 MHz and 10 dB (one N1, roots 25,
       29 and 34, one timing and offset, equal power, standard SSS), found by
       search with every search and confirmation register at its reset value.
       Every sector must reach PENDING with its planted identity, no other
       identity and no second entry may, and the run ends when all three are
       confirmed (at most four frames). Under ``make measure``, because
       its 12.5 million cycles do not fit the CI budget of ``make test``.
     - 12,472,334
     - 
     - passes at two half-frames and 0x2000: PENDING with identities 394,
       395 and 393 at cycles 5,713,924, 9,093,123 and 12,472,322, three of
       six confirmations rejected
   * - ``top_sectors_20m``
     - As ``top_sectors_1m4`` at 20 MHz, three frames, under ``make
       measure`` rather than ``make test`` because of its run time.
     - up to 11,000,000
     - 
     - fails, known issue

``dv/known_issues.txt`` gives the reason for each failure. ``top_smoke_1m4``
reaches PENDING 6.2 ms after the first peak list and has 5 records after lock
with an RMS frame timing error of 0.0220 sample and an RMS frequency error of
0.00012 subcarrier against the planted cell. After lock
``top_seeded_track`` measured an RMS frame timing error of 0.0032 sample and
an RMS frequency error of 0.00002 subcarrier over 19 records against the
planted cell. These are not target figures, which need the conditions of the
targets table.

DMA, snapshot, interrupt and soft-reset tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These scanner tests run from ``dv/unit/topdma/test.mk`` on seed 1 with one
seeded FDD cell at 1.4 MHz on carrier 0 (and one on carrier 1 where named),
whose first slot starts in the second half of the first slot period of a
one-frame waveform. They run only the slots that show their cases and then
stop the carriers, so every record, counter and drop is still checked by the
scoreboard and the firmware model. The model also writes the four CIRs of
every measured slot (``track --snapshots``) for the snapshot check. The
firmware's interrupt service is written out in ``hoh_test_short``, so that a
test can leave the ring unread or a stopped ring stopped. Wall times are those
of the model and the run pass in the last run of each target, with the machine
loaded about five times over.

.. list-table::
   :header-rows: 1
   :widths: 18 42 12 10 18

   * - Test
     - Stimulus and checks
     - Cycles
     - Wall (s)
     - Result
   * - ``top_dma_ring``
     - The cases of ``top_dma_error``, ``top_ring_full`` and
       ``top_snapshot`` in one run of a three-frame waveform on a ring of four
       slots, each phase counting its bursts and drops from its own start. The
       inactive-carrier snapshot request comes before the carrier starts, then
       the error responses, ring full and wrap (the ring enabled again with
       both pointers at 0 by the error phase), six slots of the AXI4
       backpressure of ``top_backpressure`` with the ring read at every fourth
       record until it fills, and the snapshot cases, the last of which drops
       the cell.
     - 5,759,000
     - 2,148
     - passes: 23 records, 2 snapshots with taps 52.8 dB inside the error
       limit. The run took 1,034 CPU seconds, scenario pass included.
   * - ``top_dma_error``
     - SLVERR to the second record burst, left stopped over two releases:
       ``RING_STATUS`` (``STOPPED``, ``BRESP``, not ``BUSY``), ``RING_WR``
       unchanged, ``RING_STOP_DROPS`` counting the record and every release
       while stopped, no burst while stopped, ``IRQ.DMA_ERROR`` and its W1C
       with the ring still stopped, ``RING_CLEAR`` and the next record in the
       slot the failed one would have taken. DECERR on the fourth burst.
       ``RING_BASE_LO`` and ``RING_SIZE`` refused while enabled, records
       dropped while disabled, and both pointers 0 after enabling again.
     - 1,703,000
     - 419
     - passes
   * - ``top_ring_full``
     - A ring of four slots left unread: three records, ``RING_STATUS.FULL``,
       the fourth dropped with ``RING_FULL_DROPS`` and ``IRQ.RING_FULL``, no
       burst into the full ring, ``RING_RD`` of 4 refused, one slot read and
       compared with its burst, the next record in slot 3 with ``RING_WR``
       wrapping to 0, full again, then normal service.
     - 1,398,000
     - 951
     - passes
   * - ``top_snapshot``
     - A request while the carrier is inactive, cancelled at once. A request
       after a record burst: ``SNAP_*`` writes refused while ``BUSY``, 17
       bursts right after the next record, header against that record, every
       tap of the four CIRs against the model's CIR with the block exponents
       (error at least 40 dB below the model's tap energy), ``first_tap``
       against the model's first path, ``DONE`` and ``IRQ.SNAPSHOT``. The same
       with the ring full, whose dropped record's sequence number is in the
       header. Cancellation by an error response to the record burst, by an
       error response to the third snapshot burst (no burst after it), by a
       disabled ring and by dropping the cell.
     - 2,379,000
     - 812
     - passes
   * - ``top_irq``
     - Carrier 1 running without a cell. ``REPLICA_READY`` in ``IRQ_RAW``
       with every enable clear, ``IRQ_ENABLE`` bits, ``IRQ_STATUS`` as
       ``IRQ_RAW`` and ``IRQ_ENABLE``, W1C of other bits and of the set bit,
       ``irq_o`` against ``IRQ_RAW`` and ``IRQ_ENABLE``. PPS on both carriers
       while masked, then enabled. ``RECORD``, ``RING_FULL``, ``DMA_ERROR``,
       ``SNAPSHOT``, ``CELL_LOST`` (lock after one slot and loss after one,
       with a 600-sample gap in slot 4), ``PENDING_TIMEOUT`` (a second entry
       seeded without table-ready and ``PENDING_TIMEOUT`` of 1, freed at the
       first frame wrap) and ``PPS0`` and ``PPS1`` again. ``EQ_DROP``,
       ``CELL_PENDING`` and ``DEADLINE_DROP`` never raised.
     - 3,473,000
     - 906
     - passes
   * - ``top_soft_reset_each``
     - A seeded cell on each carrier. Each carrier's soft reset alone, right
       after a sample beat: ``tready`` of the carrier low from at most 2
       cycles after the ``CTRL`` response and throughout, ``CAR_STATUS``
       inactive, entry freed with its generation advanced, counters and PPS
       count at zero, and records of the other carrier one per slot without
       a gap. Then a sample beat and an AXI4-Lite read offered in the first
       cycle after the ``CTRL`` write that ends it, the beat taken as the
       carrier's first, and the cell seeded again and checked against the
       model.
     - 1,338,000
     - 476
     - passes
   * - ``top_queue_drops``
     - Eight seeded cells on each carrier at 1.4 MHz on a ring of 64 slots.
       Once every released record is written, ``awready`` is held low until
       at least 37 records have been released. ``RING_QUEUE_DROPS`` must
       count every release beyond the first 33 (one in the master and 32
       queued), read with ``SEQ_NEXT`` unchanged around it. With ``awready``
       back, the 33 kept records must be written next, in order of their
       sequence numbers, and the missing sequence numbers must equal the drop
       counters. The record balance assertion of the core checker is on.
     - 695,000
     - 66
     - passes

Per landing, ``make test`` runs ``top_dma_ring``, ``top_irq``,
``top_soft_reset_each`` and ``top_queue_drops``, and the three runs that
``top_dma_ring`` holds are runs of ``make measure``. The hard reset in mid-traffic is
``top_reset_traffic`` above. ``DEADLINE_DROP``
and ``CELL_PENDING`` are not raised by these tests, because one seeded cell
misses no deadline and a seed raises no interrupt, so their bits are checked
only at the unit level (``ctrl_irq``). A ``RING_RD`` write in the cycle of the
full test and an event meeting a W1C in one cycle are left to the unit tests
as well.

Receiver tests
~~~~~~~~~~~~~~

The receiver tests run on ``hoh_receiver_top`` from ``dv/unit/topeq/test.mk``,
and six of them are in ``make test`` (``TOPEQ_CI``). The serving cell is seeded
as cell 0, alone unless named, at full power on a single path, with its first
slot starting an eighth to a quarter of a slot into the waveform, just after
the bring-up. The model (``python3 -m hoh_model receiver``) equalizes every
downlink symbol with the rules of the interface manual and writes each element
with the values sent on it. The testbench splits the stream into symbols at
``tlast`` and matches each with the model's symbol of the same slot and symbol
number in time order. Every beat is checked for its subcarrier, mode, flags,
reserved bits and ``tlast``, and the EVM of the design over the data elements
(no pilot of either port, nothing in the band of a PSS or SSS) must lie within
0.5 dB of the model's EVM over the same elements. The mean element SINR must
lie within 1 dB of the model's, and its mean over each symbol within 0.2 dB,
because a noise variance taken from another record moves one symbol and hardly
the mean of the run. The design's own error reaches 0.13 dB in a symbol
(``top_rx_lost``, ``top_rx_reset``).

.. list-table::
   :header-rows: 1
   :widths: 24 56 20

   * - Test
     - Case
     - Result
   * - ``top_rx_evm_qpsk_mrc_1m4``
     - QPSK, one layer (MRC), 1.4 MHz, 10 dB, three slots. Under ``make
       measure``, because ``top_rx_irq`` runs the same planted case in
       ``make test``.
     - passes: EVM -11.68 dB against the model's -11.68 dB over 19
       symbols, SINR 0.01 dB from the model's (573,000 cycles, 131 CPU
       seconds)
   * - ``top_rx_evm_64qam_mmse_20m``
     - 64QAM, two layers (MMSE), 20 MHz, 30 dB, three slots. Under ``make
       measure``, because ``top_rx_backpressure`` runs the same planted case
       in ``make test``.
     - passes: EVM -29.99 dB against the model's -29.99 dB over 19
       symbols, element SINR 0.03 dB from the model's (573,000 cycles, 110
       CPU seconds)
   * - ``top_rx_tdd``
     - 16QAM, two layers, TDD with the reset value of ``DL_MASK``
       (subframes 0 and 5), so that the symbols before a masked subframe use
       the last estimate, three slots, which end in the first masked
       subframe, and symbol 6 of slot 1 must be on the stream. The same run
       on through subframe 5 (12 slots) is ``top_rx_tdd_frame``, a run of
       ``make measure``.
     - passes: 10 symbols, slot 1 symbol 6 among them, EVM -13.12 dB
       against the model's -13.13 dB, SINR 0.04 dB from the model's, 3
       records against the model (573,000 cycles, 113 CPU seconds). The
       12-slot run gave 24 symbols, EVM -12.97 dB against -12.97 dB and 12
       records before the serving cell started earlier in the waveform.
   * - ``top_rx_backpressure``
     - The case of ``top_rx_evm_64qam_mmse_20m`` (64QAM, two layers, 20 MHz,
       30 dB) over three slots, so that its EVM target is checked on the
       symbols the sink keeps. Sink ready 60 % of cycles with stalls of 40,000 cycles
       starting with a chance of 1 in 10,000 per cycle, from the first whole
       symbol to a slot before the end, and always ready outside that span,
       so that ``EQ_DROPS`` also counts no symbol lost before the first
       received or after the last: every symbol on the stream whole,
       ``EQ_DROPS`` equal to the model's symbols missing from the stream,
       ``IRQ.EQ_DROP``, no deadline drop and every record on time.
     - passes: every symbol on the stream whole, EVM -30.02 dB against the
       model's -30.02 dB over 11 symbols, SINR 0.04 dB from the model's,
       ``EQ_DROPS`` 8 with 8 symbols missing (573,000 cycles, 109 CPU
       seconds)
   * - ``top_rx_reset``
     - ``rst_n`` inside a symbol on the stream, the element stream quiet in
       reset, an access and a beat in the first cycle after it, the run again
       against the model. Then the carrier's soft reset inside a symbol:
       sample ``tready`` low from two cycles after the ``CTRL`` write's
       response, one drop beat with ``tlast`` and at most two beats after
       that response, then nothing for half a slot. The soft reset ends with a
       sample beat and a ``CTRL`` read offered in the first cycle after the
       write, and the serving cell is seeded again and its elements checked
       against the model. Each run after a reset lasts one and a half slots.
     - passes: 8 symbols against the model after each reset, EVM -19.60 dB
       against the model's -19.60 dB (758,000 cycles, 132 CPU seconds)
   * - ``top_rx_irq``
     - The case of ``top_rx_evm_qpsk_mrc_1m4`` (QPSK, one layer, 1.4 MHz,
       10 dB), so that its EVM target is checked on the symbols the sink
       keeps. Every ``IRQ_ENABLE`` bit written
       and read back, ``REPLICA_READY`` raw with every enable clear, W1C.
       The sink stalls until ``EQ_DROP`` is raised while masked, then drains,
       and the bit is seen at ``irq_o`` once enabled and cleared by W1C.
       ``EQ_DROPS`` must equal the model's symbols missing from the stream,
       a PPS edge sets ``PPS0`` alone with ``PPS1`` enabled, no other source
       is raised and ``RING_RD`` reads back as the firmware wrote it.
     - passes: ``EQ_DROPS`` 6 with 6 symbols missing, EVM -11.73 dB
       against the model's -11.73 dB over 23 symbols, SINR 0.01 dB from the
       model's (764,000 cycles, 116 CPU seconds)
   * - ``top_rx_evm_sinr_15m``
     - 16QAM, two layers, 15 MHz, 20 dB, six slots (``dv/unit/topsinr``).
       At 15 MHz a record is released about 120 samples after the window
       of a symbol 0 closes, and before the symbols that take their noise
       variance from that window are equalized, so the record must not
       apply to them.
     - passes: EVM -18.76 dB against the model's -18.76 dB over 19
       symbols, element SINR of a symbol at most 0.043 dB from the model's
       (573,000 cycles, 145 CPU seconds). An equalizer that takes the SINR when its
       job starts puts six symbols 0.23 to 9.9 dB off and fails.
   * - ``top_rx_evm_sinr_wrap_20m``
     - As ``top_rx_evm_sinr_15m`` at 20 MHz, with the index preloaded so that
       it wraps 200 samples after the serving cell's first symbol-4 window.
       The first measured record lies before the wrap and the windows that
       take its SINR after it (``make measure``).
     - passes: EVM -19.96 dB against the model's -19.95 dB over 19 symbols,
       element SINR of a symbol at most 0.066 dB from the model's
       (2,000,000 cycles, 226 CPU seconds).
   * - ``top_rx_evm_sinr_wrap``
     - The same wrap at 15 MHz, where 2^48 is not a multiple of the
       1536-point transform (``make measure``).
     - passes: EVM -18.74 dB against the model's -18.73 dB over 19 symbols,
       element SINR of a symbol at most 0.084 dB from the model's
       (2,000,000 cycles, 176 s). Before the post-FFT correction counted the
       index wraps, the slot after the wrap had ``freq_error`` -2,921
       against the model's -3 and EVM was -8.95 dB.
   * - ``top_rx_seeded``
     - The serving cell and three neighbours seeded, the neighbours' first
       frames starting in the first two slots so that all four are measured,
       records of all four and the serving cell's elements against the model,
       five slots, with the serving cell's first slot half a slot or more into
       the waveform. The sink is ready in 70 % of cycles, as in
       ``top_rx_smoke``, and ``EQ_DROPS`` must stay 0 with no drop beat and
       no symbol missing. ``top_rx_seeded_early``, a run of ``make measure``,
       starts the serving cell where the other receiver tests do, over four
       slots.
     - passes: 19 of 21 records against the model, each neighbour measured
       in at least one slot, elements EVM 0.62 dB against the model's
       0.61 dB over 33 symbols with the neighbours as interference
       (995,000 cycles, 156 CPU seconds). ``top_rx_seeded_early`` passes
       with 1.11 dB against 1.10 dB over 26 symbols (105 CPU seconds).
       Before the model saturated its estimates at the stream's 16-bit
       range, the neighbours' interference with the 30 dB noise term of the
       first slot pushed a few elements past 4.0 and the model read 1.10 dB
       and 2.76 dB.
   * - ``top_rx_lost``
     - 16QAM, two layers, 1.4 MHz, 20 dB, ``LOCK_SLOTS`` 2 and
       ``UNLOCK_SLOTS`` 1, 16 missing beats on antenna 0 inside the symbol-4
       window of slot 2, at most eight slots. The serving cell must go LOST in the
       slot of the gap (``INVALID`` and ``NO_MEAS``) and LOCKED two slots
       later, with ``IRQ.CELL_LOST``, one record per slot throughout and
       ``CELL_LOST_MAP`` bit 0, read every 2,048 cycles, set from the release
       of the LOST record until the symbol-4 window of the slot that locks
       again and clear before the gap and after the LOCKED record.
       ``FFT_WINDOW`` is set to one slot from 80 samples into the slot after
       the gap, where no job of the cell takes input, and ``FFT_BUSY`` of
       that window (in LOST) must be at least the four reference windows
       (256 cycles) and exactly the ten data windows (640 cycles) below that
       of the third window (in TRACK), and the run ends once that window is
       read. The stream
       must leave out one unbroken run of the model's symbols, which starts
       at symbol 1 to 5 of the lost slot (symbols 1 to 4 are sent when the
       invalid symbol 4 has been read, which may come after the loss) and
       ends with symbol 6 of the slot that locks again, and every symbol sent
       is checked against the model. At 1.4 MHz a record is released 308
       samples after its symbol-4 window and symbol 0 of the next slot ends
       412 samples after it, so symbols 5 and 6 are still held at each
       transition. The core's checker fails the run if a data window of the
       cell starts later than its record budget after the cell left TRACK.
     - passes: LOST in slot 2, LOCKED in slot 4, ``FFT_BUSY`` 512 in LOST
       and 1,152 in TRACK, 19 of the model's symbols left out from slot 2
       symbol 2, 21 symbols against the model, EVM -19.90 dB against the
       model's -19.90 dB (1,077,000 cycles, 172 CPU seconds)

The EVM sweep of the requirements (QPSK, 16QAM and 64QAM, one and two layers,
1.4 and 20 MHz, 10, 20 and 30 dB, 36 runs named
``top_rx_evm_<order>_<layers>_<bandwidth code>_<snr>``) runs under
``make measure-eq``, and the cold search on the receiver (``top_rx_search``,
four frames at 1.4 MHz, entries 1 to 3 only because search never takes entry
0) under ``make measure-rx-search``, both outside CI.

All 36 sweep runs have been made, each over 19 symbols of three slots, on the
design before the element SINR was taken by the end of the reference window.
Every EVM is within 0.01 dB of the model's, against the limit of 0.5 dB, and
every mean element SINR within 0.06 dB of the model's. Wall times are from a
machine shared with other runs.

.. list-table:: EVM sweep (``make measure-eq``)
   :header-rows: 1
   :widths: 12 10 10 10 14 14 14 16

   * - Order
     - Layers
     - MHz
     - SNR (dB)
     - EVM (dB)
     - Model (dB)
     - SINR from model (dB)
     - Cycles, wall
   * - QPSK
     - 1
     - 20
     - 20
     - -21.33
     - -21.33
     - 0.02
     - 657,552, 503 s
   * - QPSK
     - 2
     - 20
     - 20
     - -19.95
     - -19.95
     - 0.02
     - 657,552, 499 s
   * - 16QAM
     - 1
     - 20
     - 20
     - -21.32
     - -21.32
     - 0.02
     - 657,552, 490 s
   * - 16QAM
     - 2
     - 20
     - 20
     - -19.95
     - -19.95
     - 0.02
     - 657,552, 365 s
   * - 64QAM
     - 1
     - 20
     - 20
     - -21.32
     - -21.32
     - 0.02
     - 657,552, 322 s
   * - 64QAM
     - 2
     - 20
     - 20
     - -19.96
     - -19.96
     - 0.03
     - 657,552, 279 s
   * - QPSK
     - 1
     - 1.4
     - 20
     - -21.16
     - -21.16
     - 0.02
     - 657,436, 213 s
   * - QPSK
     - 2
     - 1.4
     - 20
     - -19.86
     - -19.86
     - 0.03
     - 657,436, 323 s
   * - 16QAM
     - 1
     - 1.4
     - 20
     - -21.20
     - -21.20
     - 0.03
     - 657,436, 317 s
   * - 16QAM
     - 2
     - 1.4
     - 20
     - -19.88
     - -19.88
     - 0.03
     - 657,436, 303 s
   * - 64QAM
     - 1
     - 1.4
     - 20
     - -21.26
     - -21.26
     - 0.02
     - 657,436, 297 s
   * - 64QAM
     - 2
     - 1.4
     - 20
     - -19.90
     - -19.90
     - 0.02
     - 657,436, 294 s
   * - QPSK
     - 1
     - 20
     - 10
     - -11.35
     - -11.35
     - 0.03
     - 657,552, 314 s
   * - QPSK
     - 2
     - 20
     - 10
     - -9.76
     - -9.76
     - 0.02
     - 657,552, 180 s
   * - 16QAM
     - 1
     - 20
     - 10
     - -11.34
     - -11.34
     - 0.03
     - 657,552, 145 s
   * - 16QAM
     - 2
     - 20
     - 10
     - -9.77
     - -9.77
     - 0.01
     - 657,552, 152 s
   * - QPSK
     - 1
     - 1.4
     - 10
     - -11.09
     - -11.09
     - 0.02
     - 657,436, 126 s
   * - QPSK
     - 2
     - 1.4
     - 10
     - -9.75
     - -9.75
     - 0.03
     - 657,436, 229 s
   * - 16QAM
     - 1
     - 1.4
     - 10
     - -11.11
     - -11.11
     - 0.02
     - 657,436, 230 s
   * - 16QAM
     - 2
     - 1.4
     - 10
     - -9.77
     - -9.77
     - 0.02
     - 657,436, 234 s
   * - 64QAM
     - 1
     - 1.4
     - 10
     - -11.15
     - -11.15
     - 0.02
     - 657,436, 227 s
   * - 64QAM
     - 2
     - 1.4
     - 10
     - -9.79
     - -9.79
     - 0.02
     - 657,436, 193 s
   * - 64QAM
     - 1
     - 20
     - 10
     - -11.34
     - -11.34
     - 0.03
     - 657,552, 234 s
   * - 64QAM
     - 2
     - 20
     - 10
     - -9.77
     - -9.77
     - 0.01
     - 657,552, 174 s
   * - QPSK
     - 1
     - 1.4
     - 30
     - -30.67
     - -30.67
     - 0.04
     - 657,436, 225 s
   * - QPSK
     - 2
     - 1.4
     - 30
     - -29.17
     - -29.18
     - 0.04
     - 657,436, 277 s
   * - 16QAM
     - 1
     - 1.4
     - 30
     - -30.82
     - -30.81
     - 0.05
     - 657,436, 177 s
   * - 16QAM
     - 2
     - 1.4
     - 30
     - -29.26
     - -29.27
     - 0.04
     - 657,436, 258 s
   * - 64QAM
     - 1
     - 1.4
     - 30
     - -30.92
     - -30.92
     - 0.03
     - 657,436, 309 s
   * - 64QAM
     - 2
     - 1.4
     - 30
     - -29.35
     - -29.35
     - 0.04
     - 657,436, 238 s
   * - QPSK
     - 1
     - 20
     - 30
     - -31.27
     - -31.27
     - 0.04
     - 657,552, 290 s
   * - QPSK
     - 2
     - 20
     - 30
     - -29.94
     - -29.94
     - 0.03
     - 657,552, 230 s
   * - 16QAM
     - 1
     - 20
     - 30
     - -31.27
     - -31.27
     - 0.06
     - 657,552, 140 s
   * - 16QAM
     - 2
     - 20
     - 30
     - -29.95
     - -29.95
     - 0.04
     - 657,552, 145 s
   * - 64QAM
     - 1
     - 20
     - 30
     - -31.27
     - -31.27
     - 0.05
     - 657,552, 183 s
   * - 64QAM
     - 2
     - 20
     - 30
     - -29.95
     - -29.95
     - 0.04
     - 657,552, 163 s

Over four frames the cold search found, confirmed and answered the cell
(identity 438), and all 48 records after table-ready had the right identity
and latency. The first confirmed frame start was 0.21 sample early. With
``LOCK_SLOTS`` at 8 the cell locked in its 19th
record, and the 30 records after lock have a frame-start RMS of 0.0286 sample
and a frequency RMS of 0.00015 subcarrier against the planted cell
(13,599,000 cycles, 3,062 s on a loaded machine, on the design before
confirmations were bounded). Every later search cycle started two more
confirmations on the carrier, and each that finished was rejected (8 started,
5 rejected, 2 still in CONFIRM at the end). The run has not been made with
``LOCK_SLOTS`` at its reset value of 20.

Scanner feature tests
~~~~~~~~~~~~~~~~~~~~~

The tests below run from ``dv/unit/toptest2/test.mk`` in the same two passes,
with the run folder ``build/toptest2/<name>``. Plusargs set their length:
``+frames`` is the waveform in radio frames, and ``+slots`` stops the run
once every planted cell has that many records in the ring. Each per-landing
run is the shortest that shows its case, and the same test at full length is
a run of ``make measure``. The record latency is checked at every record
against the table of the interface manual, which the test holds apart from
the design's package. The interface manual does not say which slot a seeded
cell reports first, and the design writes a record without a measurement for
the slot before the seeded frame, which the model does not produce. A record
outside the model's slots is therefore accepted only before the seeded frame
start and with ``NO_MEAS``.

.. list-table::
   :header-rows: 1
   :widths: 18 46 12 10 14

   * - Test
     - Stimulus and checks
     - Cycles
     - Wall (s)
     - Result
   * - ``top_bw_1m4_3m``, ``top_bw_5m_10m``, ``top_bw_15m_20m``
     - One seeded FDD cell on each carrier, at 1.4 and 3 MHz, at 5 and 10 MHz,
       or at 15 and 20 MHz (1536-point transform and third-band stage), with
       random timing, offset, power and path profile at 15 to 25 dB, three
       records each.
     - 581,182, 581,182 and 601,182
     - 593, 428 and 380
     - passes
   * - ``top_cover_walk``
     - Both carriers at every bandwidth in turn, four seeded cells each with
       every prefix and duplex, up to the first window of each cell (see
       Coverage). Every command result and every cell in TRACK are checked,
       no record against the model.
     - 308,880
     - 127
     - passes
   * - ``top_restart_soft_reset``
     - Four seeded cells on each carrier at 15 MHz, dropped while the channel
       estimator still takes the elements of their first windows, both
       carriers soft reset and stopped, then started at 20 MHz with four new
       seeds. Every command result is checked and every cell must reach
       TRACK, with the estimator's and the noise stage's checkers on.
     - one run
     - about 95 CPU s
     - passes
   * - ``top_seed_before_start``
     - Four cells on each carrier at 1.4 MHz seeded right after the start,
       with slot 1 starting 200 samples before the first sample, so that its
       first windows must come out invalid. No unknown word may reach the
       transform (FFT checker) and every cell must reach TRACK.
     - one run
     - about 65 CPU s
     - passes
   * - ``top_record_queue_full``
     - Sixteen seeded FDD cells at 1.4 MHz, eight on each carrier, a
       sixteenth of a slot apart, so that a record is released about every
       10,560 cycles, the highest rate the scanner has at any bandwidth.
       With the master idle, ``m_axi_awready`` is held low from 1,000 cycles
       before a release through 36 releases, each predicted from the model's
       ``last_index`` and the latency table. After each release ``SEQ_NEXT``
       has counted it, ``RING_WR`` has not moved, and ``RING_QUEUE_DROPS``
       counts the 34th to the 36th. Once ``awready`` returns, the held record
       and the 32 queued are written in release order with consecutive
       sequence numbers, ``RING_QUEUE_DROPS`` is 3 and ``SEQ_NEXT`` has
       counted the dropped records, and the next release is written in its
       own cycle with the number after them. Eight cells on one 1.4 MHz
       carrier hold each other near -7 dB SINR, where the first-path decision
       of the design and the model can differ, so the records are matched to
       the model by identity and ``last_index`` only.
     - 637,538
     - 85 CPU s
     - passes
   * - ``top_pilot_drop``
     - Two seeded FDD cells of equal power at 1.4 MHz on each carrier. Entry
       0 of carrier 0 is dropped 1,000 cycles and entry 0 of carrier 1 2,000
       cycles after the nominal tick of the last sample of their symbol-4
       window, while its job is in the transform, and from the drop's
       response on (at once, or two cycles later) every word of its pilot
       table is written inverted and read back. The drop must be accepted,
       the cell FREE, every read equal to its write, no record of a dropped
       cell released after its drop, and entry 1 of each carrier must write
       every slot, a record from windows after the drop included, against
       the model.
     - 480,286
     - 68 CPU s
     - passes
   * - ``top_release_drop``
     - Four seeded FDD cells on one frame start on each carrier, at 20 MHz
       on carrier 0 and 1.4 MHz on carrier 1, with every sample a gap, so
       that the four records of each slot fall due in one cycle and carry
       ``NO_MEAS``. In the first slot that every cell tracks, the lowest
       entry of each carrier is dropped halfway between the tick of the
       slot's ``last_index`` and the release, and in the next slot the new
       lowest entry. The records left must be the model's, in order of
       carrier and entry, the first of each group with ``m_axi_awvalid`` in
       the release cycle and each later one 4 cycles after the B handshake
       before it, and no record of a dropped entry may be written.
     - 426,818
     - 41 CPU s
     - passes
   * - ``top_rx_release_drop``
     - The same on the receiver at 10 MHz, with the serving cell (entry 0)
       and three neighbours, dropping the serving cell and then entry 1.
     - 389,490
     - 27 CPU s
     - passes
   * - ``top_reseed_window``, ``top_rx_reseed_window``
     - Two FDD cells at 20 MHz on carrier 0 whose identities are 0 and 2
       modulo 3, so that their pilots lie on other subcarriers. Entry 0
       (the serving entry on the receiver) is dropped three times, 2,314
       cycles (receiver 2,271) after the nominal tick of the last sample of
       its cell's symbol-4 window, and seeded with the other cell, the seed
       command 106 cycles after the drop and one cycle later at each drop, so
       that the change falls on bins of every residue modulo 3. The entry
       must read FREE with its generation advanced after each drop, every
       command must be accepted, every bound checker must hold, no record may
       be released after the drop of its cell, and the cell seeded last must
       match the model from its first slot.
     - 1,073,601
     - 88 and 68 CPU s
     - pass
   * - ``top_reseed_sweep``
     - The same drop and seed at 10 MHz, both cells 10 subcarriers low,
       six times, at 2,150 to 3,400 cycles after the tick of a symbol-0 or
       symbol-4 window, with the seed at once after the drop. The checks of
       the two tests above, without the model.
     - 1,272,153
     - 113 CPU s
     - passes
   * - ``top_offset_half``
     - Seeded cells at +0.5 subcarrier on carrier 0 and -0.5 on carrier 1,
       1.4 MHz, eight records each. The integer part (``freq_offset`` less the
       share of ``freq_word``) is whole, the same in every record and next to
       the planted offset, and the frequency RMS against the truth is at most
       0.01 subcarrier. Under ``make measure``, because ``top_gap_window``
       plants its cells at the same offsets with the same checks in ``make
       test``.
     - 1,420,919
     - 732
     - passes: integer part 1 at +0.5 and 0 at -0.5, RMS 0.00015 and
       0.00021 subcarrier
   * - ``top_gap_window``
     - 1.4 MHz, a seeded cell on each carrier. Three missing beats inside the
       symbol-4 window of slot N on carrier 0 (``+fault_slot=N``, 1 in
       ``make test``), two overflow beats inside the symbol-0 window of slot
       N + 1 on carrier 1, and a gap between reference windows of slot N + 2.
       Only the slot holding a fault is flagged ``INVALID`` and ``NO_MEAS``,
       later indices agree with the model and at least three later slots are
       measured. Stream counters are checked. With ``+half_offsets``, as in
       ``make test``, the cells are planted at +0.5 and -0.5 subcarrier and
       the checks of ``top_offset_half`` are made as well.
     - 1,261,183
     - 907
     - passes, with the offsets: integer part 1 at +0.5 and 0 at -0.5 in all
       seven records, RMS 0.00014 and 0.00034 subcarrier
   * - ``top_wrap_pps``
     - 1.4 MHz, preload 2^48 - 6,746, so that the symbol-4 window of slot 6
       ends on index 2^48 - 1. PPS edges before the first frame start and in
       the last cycle of that window. Captures of both carriers, the PPS fields
       of every record, its PPS-relative time and frame start against the
       planted cell (within 1/4 sample) on both sides of the wrap, 23 records.
     - 3,955,000
     - 708
     - passes
   * - ``top_tdd_coast``
     - 1.4 MHz, one TDD cell (configuration 0, mask 0x021) at 30 dB and 20 dB
       backoff, seeded a quarter sample late and 66/65,536 subcarrier off,
       with table-ready 300 samples before the last index of slot 0. Slots 0
       and 1 are measured (first timing error -64/256 in the model), and the
       uplink records of slots 2 to 5 must move on from the previous slot by
       the model's step in frame start, ``freq_offset`` and ``freq_word``
       (``model_coast``), with the lock rule's masked-slot skip. Six records.
     - 1,169,905
     - 66
     - passes, 12 coasting checks
   * - ``top_first_record``
     - 1.4 MHz FDD, one cell on each carrier at 30 dB, seeded a quarter sample
       late and 66/65,536 subcarrier off. Table-ready is offered in the cycle
       that puts its B response 10 samples before the last index of slot 11
       (carrier 0) and 6 samples before that of slot 14 (carrier 1). The
       model tracks each cell with that slot measured and with it unmeasured,
       and the flags of the cell's first record choose the model for every
       record of the cell (testbench manual, Scoreboard). The first record
       must be of that slot, with the model's ``last_index``, released
       exactly D\ :sub:`1.4` after the tick of that index, and the cell's
       first measurement must be the model's (about -64/256). Three records
       a cell.
     - 3,075,322
     - 153
     - passes. Carrier 0 measures slot 11 (-63/256). Carrier 1 reports
       slot 14 with ``NO_MEAS`` and measures slot 15 (-65/256)
   * - ``top_load_reset``
     - The cases of ``top_load_spread``, ``top_soft_reset_load``,
       ``top_disable_load`` and ``top_late_command`` in one run: three slots
       after all 16 cells are in TRACK with the one-slot occupancy window,
       then carrier 1 soft reset and restarted, three slots, then carrier 1
       disabled and enabled again, three slots, each restart checked as in
       ``top_soft_reset_load``. With ``+late_command``, as in ``make test``,
       the loop command of carrier 0 entry 3 for its slot 1 is held as in
       ``top_late_command``. Carrier 1 replays its slots after each restart,
       which the one late slot of the model does not allow, so the late cell
       is on carrier 0.
     - 2,151,055
     - 2,318
     - passes. No deadline drop, no slot missing on carrier 0, and 11
       measured records of carrier 1 after each restart. The late command
       was held from cycle 418,830 to 483,330, and its record and the 116
       other records against the model agree. ``FFT_BUSY`` 48.5 % in the
       one-slot windows with every cell tracking. The run took 776 CPU
       seconds, scenario pass included, on the loaded machine.
   * - ``top_load_spread``
     - Two 20 MHz carriers, eight seeded FDD cells each at -6 dB, one eighth
       of a slot apart, three slots after all 16 are in TRACK. No
       ``DEADLINE_DROPS``, ``IRQ.DEADLINE_DROP`` or ``DEADLINE`` flag, and
       ``FFT_BUSY`` of every one-slot window printed.
     - 700,561
     - 546
     - passes. No deadline drop. ``FFT_BUSY`` 48.5 % (81,920 input cycles)
       in each one-slot window after the first.
   * - ``top_soft_reset_load``
     - As ``top_load_spread``. After two slots, carrier 1 is soft reset in
       mid-traffic and released half a slot later by a write offered in an
       exact cycle, with a register read and the first sample beat offered in
       the next cycle. Carrier 0 keeps one record per cell and slot, and
       carrier 1, seeded again, writes measured records.
     - 1,256,850
     - 689
     - passes, with every reset check.
   * - ``top_disable_load``
     - As ``top_soft_reset_load``, with carrier 1 disabled rather than soft
       reset, and enabled again half a slot later.
     - 1,256,850
     - 864
     - passes. No slot is missing on carrier 0, no job is dropped, and
       carrier 1 writes 11 measured records after it is enabled again.
   * - ``top_late_command``
     - As ``top_load_spread``, four slots. The loop command of carrier 1
       entry 3 for its slot 1 is held from the scheduler until the
       generator has made that slot's first window, and the model makes the
       slot on the earlier set (``late.json``). The slot's record must have
       ``EARLIER_SET`` and ``TIMING_VALID`` and agree with the model, and
       every other record of the run must match the model's flags. Under
       ``make measure``, because ``top_load_reset`` holds the same case on
       carrier 0 in ``make test``.
     - 889,613
     - 643
     - passes. The command was held from cycle 420,530 to 484,426, and all
       42 records against the model agree, the late one included. The run
       took 373 CPU seconds, model and compile included.

The cycles are those simulated and the wall times those of the make target,
model and compile included, measured while the machine ran 40 to 50 other
processes on its 8 cores. ``top_record_queue_full`` and ``top_pilot_drop``
run from ``dv/unit/topdrop/test.mk``, ``top_release_drop`` and
``top_rx_release_drop`` from ``dv/unit/toprelease/test.mk`` and the reseed
tests from ``dv/unit/topreseed/test.mk``, and these give the CPU time of their
run pass.
``make test`` runs ``top_load_reset`` in place of
the four runs it holds and ``top_gap_window`` in place of
``top_offset_half``, which are runs of ``make measure``. ``top_wrap_pps`` ends four slots after its records
stop.

In the load runs (``+no_deadline_drop``), ``hoh_deadline_checker`` also
asserts on the AXI4 write channel that the first beat of no burst carries the
``DEADLINE`` flag, so that a dropped job fails the run in the cycle its record
is written. These runs request no snapshot, whose bursts use the same channel.

``FFT_BUSY`` counts every cycle in which the FFT holds data of a job, its
latency of 2,116 cycles included, while the architecture's budget of 48.5 %
counts input cycles only. The register therefore reads above the budget when
jobs do not follow each other back to back.

Aligned cells found by search
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests run from ``dv/unit/aligned/test.mk`` on seed 1, in ``make measure``
only, because a cold search with the reset registers needs two peak lists
before the third sector of a site can be confirmed, about 12 million cycles.
Every search and confirmation register is at its reset value. The sector
tests search carrier 0 alone, and the other tests search both carriers at
once, each carrier with its own case. Every cell is on a single path at 10 dB
with full two-layer data. A TDD carrier is scaled 16 dB below full scale rather
than 12 dB, because its silent uplink subframes lower the RMS of the record and
its downlink would otherwise clip. The model tracks a TDD carrier with the
reset ``DL_MASK`` (0x21), which cells found by search report.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Test
     - Carrier 0
     - Carrier 1
   * - ``top_aligned_20m``
     - Three sectors of one site (one N1, roots 25, 29 and 34, one timing and
       offset, equal power), extended-prefix TDD, 20 MHz.
     - Not started.
   * - ``top_aligned_1m4``
     - Three sectors of one site, normal-prefix TDD, 1.4 MHz.
     - Not started.
   * - ``top_aligned_pairs``
     - A strong cell and a cell 9 dB weaker on another root at the same
       timing, normal-prefix FDD, 15 MHz.
     - A strong and a 9 dB weaker cell as above, extended-prefix FDD,
       1.4 MHz.
   * - ``top_aligned_sites`` (``make measure-aligned_sites``)
     - Two sites of three sectors, 3 dB apart, the weaker site 12 search
       samples later, normal-prefix TDD, 20 MHz.
     - The same, extended-prefix FDD, 5 MHz.

A pair never puts roots 25 and 34 together. Their sequences correlate at
-8.3 dB at zero lag, which alone can cancel a cell 9 dB down at the same
timing. The weaker cell takes root 29 beside a root 25 or 34 cell, and root 34
beside a root 29 cell.

The firmware model answers every PENDING entry at once. Every 20,000 cycles
the test reads all 16 cell entries, and an entry past CONFIRM must hold an
identity planted on its carrier, each identity in one entry only
(``search_identity``, ``search_one_entry``). The scoreboard checks every
record as in the other cold-search tests, so identity, prefix and duplex
against the truth and the exact fields, flags and powers against the model. A
run ends as soon as every planted cell has a measured record beside the
model's record of the same slot. The model's record is found by
``last_index``, which follows from the integer frame start, so every cell is
planted half a sample after a whole sample, and a confirmed frame start
within half a sample of the planted one lands on the model's slots.

The run's limit follows from the reset ``HALF_FRAMES`` (H) and
``CONFIRM_MAX`` of the register header. A list starts at most ``CONFIRM_MAX``
confirmations, so the last cell of a carrier with n cells comes from list
L = ceil(n / ``CONFIRM_MAX``). That confirmation gets three PSS occurrences
(the CP average, the SSS windows and one occurrence lost to the other
carrier) and its first measured record 6 ms more, because a TDD cell found by
search is measured in subframes 0 and 5 only. The limit is therefore
(L H + 3) x 5 ms + 6 ms after the search starts, 41 ms for the two lists of
a site and 31 ms for a pair at the reset H of 2, and the waveform is that long
rounded up to whole frames. A cell that is not confirmed and measured by then
fails ``aligned_confirmed``. The limit leaves no room for a confirmation that
misses and is tried again from the next list. The harness watchdog
(``+max_cycles``) stands at 21 million cycles, 62 ms.

Both sector tests pass on the current design, on seed 1. In each, the third
sector came from the second peak list, 6 confirmations were started and 1
rejected, and no wrong identity or second entry appeared.

.. list-table::
   :header-rows: 1
   :widths: 16 12 10 62

   * - Test
     - Cycles
     - CPU (s)
     - Result
   * - ``top_aligned_1m4``
     - 10,541,623
     - 2,050
     - passes. Sectors 393, 394 and 395 held 16.9, 26.9 and 16.9 ms after
       the search started. All 59 records beside the model exact, latency
       right at all 96 checks, first measured frame starts 0.32 to 0.46
       sample before the planted ones.
   * - ``top_aligned_20m``
     - 12,265,356
     - 2,518
     - passes. Sectors held 31.9, 21.9 and 16.9 ms after the search
       started. All 77 records beside the model exact, latency right at all
       116 checks, first measured frame starts 0.35 to 0.39 sample before the
       planted ones.

The CPU time is that of the simulation, without the waveform and the model.
The earlier runs below were made with the pairs on carrier 1 of the sector
tests, before the cell control confirmed the ridge peaks of a held cell last
and before the joint PSS channel estimate removed the timing ramp. The
``top_aligned_20m`` run used an earlier version of the test, at four
half-frames, with a six-frame waveform, planted fractions left random and a
57 ms limit. ``top_aligned_pairs`` and ``measure-aligned_sites`` have not
been run.

.. list-table::
   :header-rows: 1
   :widths: 16 12 10 62

   * - Test
     - Cycles
     - CPU (s)
     - Result
   * - ``top_aligned_20m``
     - 19,288,889
     - 2,542
     - fails. Sectors held 37.0 and 51.9 ms after the search started, the
       third never. The 15 MHz strong cell held at 30.1 ms, the weaker cell
       never. No wrong identity or second entry.
   * - ``top_aligned_1m4``
     - 13,872,886
     - 2,749
     - fails. Sectors held 16.9 and 21.9 ms after the search started, the
       third never. The strong cell held at 25.0 ms, the weaker cell never.
       No wrong identity or second entry. One sector record 1.8 dB above
       the model's power.

The CPU time of ``top_aligned_1m4`` includes its waveform and model. In the
``top_aligned_20m`` run and the run of ``top_aligned_1m4`` before this one,
every measured record of the first sector confirmed on the TDD carrier named
the frame before the one holding its ``last_index`` and was released about
9,000 cycles after D\ :sub:`bw`. The cell load now starts such a cell on the
frame that holds its first downlink slot, and the latest ``top_aligned_1m4``
run has every record's frame start, slot and latency exact. The known issues
give the details and the model's search sums of the cells that were not
confirmed.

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

Unit tests
----------

Every test below exists in ``dv/unit`` and runs as ``make test-<name>``,
unless it is marked planned. The unit manuals describe each test's stimulus
and give its measured results.

.. list-table::
   :header-rows: 1
   :widths: 18 44 38

   * - Unit
     - Tests
     - Checks
   * - Library
     - ``lib_ram_sp``, ``lib_ram_1r1w``, ``lib_fifo``, ``lib_sync_2ff``,
       ``lib_reset_sync``, ``lib_cordic``, ``lib_divider``, ``lib_sqrt``,
       ``lib_db_conv``
     - RAM wrappers, FIFO, synchronizers, CORDIC, divider, square root, dB
       converter
   * - Front end
     - ``frontend_tick``, ``frontend_frame``, ``frontend_jitter``,
       ``frontend_faults``, ``frontend_pps``, ``frontend_wrap``,
       ``frontend_reset``, ``frontend_soft_reset``, ``frontend_capture``
     - Tick phase, 15 MHz pattern, frame wrap, jitter limit, gap, overrun
       and overflow words and counters, PPS index and phase, index wrap,
       reset and soft reset in mid-traffic, capture banks and read latency
   * - Search
     - ``search_decim_response``, ``search_pss_gen_replicas``,
       ``search_pss_planted``, ``search_noise_only``,
       ``search_dr7_invalid_first_half_frame``, ``search_soft_reset``,
       ``search_pss_wrap``, ``search_pss_side_peaks``, ``search_pss_band``
     - Decimator response with the band stage, replicas, metric, hypotheses
       and peak list against the model, invalid windows in the first
       half-frame, soft reset, cells at the half-frame wrap, side peaks of a
       strong cell removed while a cell 9 dB weaker on another root keeps its
       entry, the metric behind the band stage at 20 MHz
   * - FFT
     - ``fft_sqnr``, ``fft_mixed``, ``fft_exponent``, ``fft_latency``,
       ``fft_tag``, ``fft_reset``
     - SQNR against ``numpy.fft``, back-to-back mixed jobs, block exponent,
       one latency, tag and invalid flag, reset in mid-job
   * - Scheduler
     - ``sched_edf_deadlines``, ``sched_drop_deadline``,
       ``sched_dr3_aligned_16_cells``, ``sched_sr3_confirm_fill``,
       ``sched_sr1_invalid_grid_release``, ``sched_sr2_late_release``,
       ``sched_invalid_propagation``, ``sched_gen_discard``,
       ``sched_reset_mid_traffic``, ``sched_loop_cmd``,
       ``sched_serving_extended``, ``sched_timing_cmd``,
       ``sched_timing_frame_wrap``, ``sched_catch_up``,
       ``sched_catch_up_tdd``, ``sched_lost_windows``,
       ``sched_rotator_phase_exact``,
       ``sched_rotator_sfdr``, ``sched_loop_cmd_wrap_near``,
       ``sched_loop_cmd_wrap_across``, ``sched_loop_cmd_wrap_window``
     - EDF order and drops against a reference, aligned 16-cell burst,
       queue places, reservations and their release, invalid flag, stale
       jobs, loop and timing commands at m, passed slots skipped after a
       load up to the last downlink slot, windows of a LOST entry, exact rotator phase, spurs, and the set
       number on every window of a cell with a set history (a command held
       past its slot's first window in ``sched_loop_cmd_late``, commands
       100, 5,000 and 1,000 samples before the index wrap in the three wrap
       cases), the index wraps modulo 3 of every started window's start,
       with a symbol-0 window across the wrap in ``sched_loop_cmd_wrap_window``,
       and the pilot shift of every started track and data window
   * - Post-FFT
     - ``post_shift``, ``post_half``, ``post_pilots``, ``post_inverse``,
       ``post_mixed``, ``post_wrap``, ``post_reseed``
     - Relabelling, common phase and ramp, both splits of a half
       subcarrier, pilot extraction, inverse pass-through, mixed jobs,
       common phase of 1536-point windows on both sides of the index wraps,
       pilots of a window whose entry takes another identity in mid-window
   * - CP correlator
     - ``cp_snr``, ``cp_half``, ``cp_average``, ``cp_invalid``, ``cp_prefix_1m4``,
       ``cp_metric``, ``cp_frame_start``, ``cp_frame_start_k4``
     - Timing of the three averages, prefix and residual against a NumPy
       reference and the planted truth, averaging contexts, invalid and stale
       jobs, result metric, the frame start of every PSS occurrence of
       reference-model waveforms (FDD and TDD, both prefixes, 1.4 and 20 MHz,
       10 and 30 dB) within one sample
   * - SSS detector
     - ``sss_all_candidates``, ``sss_noise``, ``sss_reset``,
       ``sss_dr2_three_roots``, ``sss_sectors``, ``sss_sectors_late``
     - Every candidate against the model, noise only, cut detections, three
       time-aligned roots with the joint and the element-wise channel
       estimate at 1.4 and 20 MHz, a lone cell, two cells on one root and
       sectors of unequal power, and aligned sectors confirmed with the
       windows up to 3.5 samples off
   * - Channel estimator
     - ``chan_est_first_path`` (planned), ``chan_est_fll_pairs`` (planned)
     - First path within 1/64 sample, delay spread, power and noise, pairs
       only from consecutive valid reference symbols
   * - Tracking loops
     - ``loop_step``, ``loop_ramp``, ``loop_lock``, ``loop_holdover``,
       ``loop_hold``, ``loop_reset``, ``loop_wrap``, ``loop_late``,
       ``loop_masked``
     - Loop steps and ramps against the model, lock and loss, slots without
       a measurement, refused commands, stale measurements and soft reset,
       slots measured one or two sets behind the latest, masked TDD slots
       stepped without a measurement
   * - Equalizer
     - ``eq_mmse``, ``eq_mrc``, ``eq_extended``, ``eq_held``,
       ``eq_bandwidth``, ``eq_backpressure``, ``eq_rounding``, ``eq_reset``,
       ``eq_scale``, ``eq_gain``, ``eq_half``, ``eq_reach``,
       ``eq_cell_change``, ``eq_change_queued``
     - Every element and its SINR against a NumPy implementation of the
       interface manual's equalization and held-symbol rules: MMSE and MRC,
       both prefixes, 1.4 to 20 MHz, TDD mask with an invalid, a dropped and
       an early dropped reference symbol, whole-symbol discard under sink
       backpressure with every discard counted, a flat channel that steps
       by one code between reference symbols, a soft reset in mid-stream
       with the symbol it cuts ended by a drop beat, a channel 2^22 times
       stronger so that the block exponents are positive as at the top
       level, and a flat channel whose power sits in the middle of a step of
       the reciprocal table, where the least-squares gain of the stream
       against the model must be within 1e-5, a reference and a data
       symbol whose antenna-0 window never came, left out as if dropped, and
       windows at index 0x12_3456_7000 whose only record is 2^24 - 2^12
       samples older, which must count, and the serving entry dropped with
       three data symbols held and seeded with an extended-prefix cell whose
       first window, symbol 3, is a data symbol of the first cell and a
       reference symbol of the second, and once more in the cycle in which
       the reader ends a symbol with two more queued, which are not sent
   * - Control
     - ``ctrl_regs``, ``ctrl_shadow``, ``ctrl_irq``, ``ctrl_cmd_meet``,
       ``ctrl_drop_meet``, ``ctrl_pending_timeout``, ``ctrl_confirm_flow``,
       ``ctrl_dr6_pending_match``, ``ctrl_dr8_confirm_room``,
       ``ctrl_record_20m``, ``ctrl_record_1m4``, ``ctrl_record_15m``,
       ``ctrl_record_borrow``, ``ctrl_record_first``, ``ctrl_drop_group``,
       ``ctrl_ring_backpressure``, ``ctrl_ring_full``, ``ctrl_ring_error``,
       ``ctrl_snapshot``,
       ``ctrl_reset_traffic``, ``ctrl_load_frame``, ``ctrl_load_frame_tdd``,
       ``ctrl_confirm_pair``, ``ctrl_confirm_expiry``,
       ``ctrl_confirm_carriers``, ``ctrl_cp_symbols``, ``ctrl_confirm_owed``,
       ``ctrl_confirm_order``, ``ctrl_confirm_sectors``, ``ctrl_confirm_alias``,
       ``ctrl_seed_during_walk``, ``ctrl_reseed_walk``, ``ctrl_cover_states``
     - Register map, shadows, interrupts, command meetings, pending
       timeout, confirmation windows and rotator words against the model,
       confirmation expiry, both carriers confirming at once, the order in
       which a list's peaks take confirmations, a seed during a walk, a drop
       and a new seed while the entry's position is found,
       record release and fields (with a slot one set behind and one on a
       set the loops no longer keep), the first record after table-ready a
       few samples before its slot ends, a drop within a group of records
       due in one cycle, ring, snapshot, reset during a burst,
       frame of the initial load with and without a downlink mask, every
       command in every state and the meetings of the cover points
   * - Model and framework
     - ``model_selfcheck``, ``tb_framework_selftest``,
       ``tb_framework_speed``
     - The model on its own waveforms, the testbench framework without the
       design, framework speed
   * - Scanner top
     - ``top_smoke``, ``top_replica_reset``, ``top_smoke_1m4``,
       ``top_seeded_track``, ``top_pending_delay``, ``top_reset_traffic``,
       ``top_backpressure``
     - See above

Targets
-------

The timing and frequency targets are measured on cells seeded by firmware at
their planted frame start and offset (design review, DR9), and the acquisition
and false-cell targets on cold search at 1.4 MHz with two half-frames a search
cycle. Every record is also checked by the scoreboard against the model. A
tracking run ends when each cell has the wanted number of measured records
from its first ``LOCKED`` record on, or shortly after the model's last record,
because the model leaves out the last slots of the waveform. All runs are in
``dv/unit/targets/test.mk``.

.. list-table::
   :header-rows: 1
   :widths: 30 22 24 24

   * - Target
     - Figure
     - ``make test`` run (cycles)
     - ``make measure`` runs
   * - Frame timing, 20 MHz, single path, 10 dB SNR per element, 60 records
       after lock
     - RMS error against the planted first path at most 1/16 sample
     - ``top_target_timing``, carrier 0, 3 records after lock (5,221,187
       with carrier 1)
     - ``measure-target_timing``, 30 records after lock on each carrier
   * - Frame timing, three paths at 0, s and 3s samples (-3, 0 and -6 dB),
       s = 3.3
     - RMS error at most 1/4 sample
     - ``top_target_timing``, carrier 1, 3 records after lock
     - ``measure-target_multipath``, 30 records after lock on each carrier
   * - Frequency, 5 dB, planted offsets of ±2.2 subcarriers (±563/256), and
       +1.5 and -0.5, 20 MHz on carrier 0 and 1.4 MHz on carrier 1
     - Residual RMS at most 0.01 subcarrier per cell
     - ``top_target_freq``, 3 records after lock (4,021,189)
     - ``measure-target_freq_ends``, ``-freq_swapped``, ``-freq_half``, 30
       records after lock
   * - Acquisition, 1.4 MHz, 0 dB, one trial per carrier
     - Right identity and a frame start within half a sample in a record
       written within 25 ms of the first sample, in at least 7 of 8 trials
     - carrier 0 of ``top_cold_search``, the trial of seed 1
     - ``measure-target_cold``: ``test-top_target_acquisition`` (two
       trials), ``test-top_target_false_cells`` and six more runs of one
       trial and one noise carrier each
   * - False cells, 20 ms of noise on a carrier
     - At most one cell confirmed over eight runs
     - carrier 1 of ``top_cold_search``, which leaves PENDING entries
       unanswered
     - ``measure-target_cold``, with ``test-top_target_false_cells`` (two
       noise carriers, 6,780,006)
   * - Delay spread sweep, s = 1.7 to 6.5 samples
     - Timing RMS reported, no target
     - none
     - ``measure-target_spread_short``, ``-spread_middle``, ``-spread_long``

The short runs hold the scenario of each target and its threshold, over
fewer records. ``test-top_target_pair``, a run of ``make measure``, holds
the single-path timing cell on carrier 0 at 10 dB and the 1.4 MHz frequency
cell on carrier 1 at 5 dB, each carrier at the SNR of its own target
(``snr_below_db`` of the scenario), so that one run could show both targets
in place of the two runs of ``make test``, whose three-path cell and 20 MHz
frequency cell would then run only in ``make measure``. Its one run so far
was stopped by the simulator's wall-clock limit at 4,001,150 cycles, with
46 records and no check failed, on a machine running about 30 other
simulations, and it has not yet run to its end. The
cold run cannot be made shorter without losing its case: a noise run is
20 ms (6,758,400 cycles) by definition, and an acquisition trial takes two
search cycles and a confirmation, about 19 ms, and one more search cycle
with the held answer.

``top_cold_search`` runs the scenario of ``measure-target_cold_1`` (seed 1,
``+kinds=TN``) with the checks of ``top_smoke_1m4`` that hold at 0 dB.
Carrier 0 holds the acquisition trial and carrier 1 noise alone, whose
PENDING entries are left unanswered and counted as false cells when they come
within 20 ms of its first sample. The trial's PENDING entry is answered only
once the half-frame count of ``CAR_STATUS`` has dropped, which ends the next
search cycle, and 1 ms later, so that its list's peak of the cell meets the
entry while it is PENDING. At that answer ``CELL_PENDING_MAP`` must hold one
entry of carrier 0, and at the end exactly one entry holds the planted
identity. The answer still comes within 25 ms when PENDING comes before the
second peak list, as on seed 1. The run ends at the trial's first right
record once the noise run has lasted 20 ms, or at the end of its waveform.
It used to wait also until carrier 0 had no confirmation left, but
``CAR_STATUS`` showed one at every read after the answer, so it ran out its
waveform (10,220,196 cycles, 2,043 CPU seconds), with the trial right in a
record at 22.16 ms (0.375 sample). On seed 1 it now ends in cycle 7,340,048
(1,303 CPU seconds on the loaded machine). PENDING came at 16.16 ms, the
answer at 21.09 ms with four confirmations started, the trial was right in
the cell's first record at 21.66 ms (0.125 sample), and no false cell came.
Every record is checked for its lock state, but the run does not wait for
``LOCKED``: at 0 dB the record SINR lies about the reset ``LOCK_SINR`` of
0 dB, and in a first version of the run that waited for two ``LOCKED``
records with ``LOCK_SLOTS`` 4 none came within the three-frame waveform
(10,220,184 cycles), while every other check passed. Lock and the frame start
and offset after lock against the planted cell are checked in ``make test``
on the seeded target runs, and for a cell found by search in ``make
test-top_smoke_1m4`` at 30 dB.

.. list-table::
   :header-rows: 1
   :widths: 30 30 20 20

   * - Run
     - Figure
     - Cycles
     - Design
   * - ``measure-target_timing``, seed 2
     - 0.0031 sample over 60 records after lock (0.0033 and 0.0029 for the
       two cells)
     - 8,601,191
     - the current design without the bound checkers, and with the same
       figure an earlier design, before the later first-path and loop
       changes
   * - ``measure-target_multipath``, seed 2
     - 0.0782 sample over 60 records after lock (0.1077 and 0.0251)
     - 9,541,189
     - as above
   * - ``measure-target_freq_ends``, seed 2
     - 0.00003 subcarrier at +2.2 (20 MHz) and 0.00046 at -2.2 (1.4 MHz),
       30 records after lock each
     - 8,581,191
     - the current design without the bound checkers
   * - ``measure-target_freq_swapped``, seed 3
     - 0.00016 subcarrier at -2.2 (20 MHz) and 0.00072 at +2.2 (1.4 MHz),
       30 records after lock each. The run fails on two records whose
       ``last_index`` is one sample from the model's
       (``target_freq_swapped``).
     - 8,561,073
     - as above
   * - ``measure-target_freq_half``, seed 4
     - 0.00005 subcarrier at +1.5 (20 MHz) and 0.00018 at -0.5 (1.4 MHz),
       30 records after lock each
     - 8,781,135
     - as above
   * - ``measure-target_spread_short``, seed 3
     - three paths, s = 2.5: 0.0965 sample over 10 records after lock. The
       cell with s = 1.7 reaches no lock in its 37 records, in the design
       and the model, so the run fails (``target_spread_short``).
     - 6,549,510
     - the current design without the bound checkers
   * - ``measure-target_spread_middle``, seed 4
     - three paths, s = 4.1 and 4.9: 0.0210 and 0.0668 sample over 10
       records after lock each
     - 5,101,087
     - as above
   * - ``measure-target_spread_long``, seed 5
     - three paths, s = 5.7 and 6.5: 0.0426 and 0.0118 sample over 10
       records after lock each
     - 5,141,121
     - as above
   * - ``test-top_target_timing``, seed 2
     - 0.0039 sample single path, 0.1511 sample three paths, 6 records after
       lock each
     - 5,741,190
     - an earlier design
   * - ``test-top_target_timing``, seed 2
     - 0.0039 sample single path, 0.1523 sample three paths, 3 records after
       lock each
     - 5,221,187
     - the current design
   * - ``measure-target_cold_1``
     - carrier 0's trial of the seed-1 pair correct in a record at 18.66 ms
       (0.094 sample), no false cell on the noise carrier. The run was made
       with the same plusargs and ``+good_wanted=1``.
     - 6,780,007
     - an earlier design

``make measure-target_cold MEASURE_CHECKERS=off`` ran the whole set on the
design before the peak walk's alias rule, two runs at a time, in 2,526 CPU
seconds (251 to 377 a run, waveforms and models not counted), and gave 6 of
8 trials right within 25 ms. With the rule its runs were made one at a time,
the seed-1 runs and seeds 2, 3, 4 and 6 before the SSS detector's ramp
removal was merged and seeds 5 and 7 after it (304 to 380 CPU seconds a
run). They give 7 of 8 trials right within 25 ms, which meets the target,
and no false cell in the 8 noise runs.
The table gives the runs with the rule.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Run
     - Figure
     - Cycles
   * - ``test-top_target_acquisition``, seed 1
     - both trials right, in records at 16.66 ms (carrier 0, 0.129 sample)
       and 21.31 ms (carrier 1, 0.059 sample)
     - 7,220,006
   * - ``test-top_target_false_cells``, seed 1
     - no cell confirmed on either noise carrier
     - 6,780,006
   * - ``measure-target_cold_2``
     - right at 20.11 ms (0.035 sample), no false cell
     - 6,820,003
   * - ``measure-target_cold_3``
     - right at 24.72 ms (0.324 sample) from the second entry of the
       first list, no false cell
     - 8,380,005
   * - ``measure-target_cold_4``
     - right at 19.28 ms (0.070 sample), no false cell. The run fails on
       the power, noise and SINR of the cell's first record against the
       model (``target_cold_4``).
     - 6,780,006
   * - ``measure-target_cold_5``
     - right at 17.56 ms (0.332 sample), no false cell
     - 6,780,006
   * - ``measure-target_cold_6``
     - missed: the alias of cell 314 (+1.41 subcarriers), confirmed
       first, PENDING at 19.69 ms as the wrong identity 218 and tracked
       with 11 records, cell 314 PENDING at 24.69 ms with no record
       within 25 ms, no false cell
     - 8,476,151
   * - ``measure-target_cold_7``
     - right at 21.20 ms (0.301 sample), no false cell
     - 7,000,095 to PENDING, 7,180,005 in all

Before the rule, seeds 3 and 6 missed for one reason, found with the
reference model's search and confirmation stages on the runs' waveforms. The
best peak of each list is the cell's delay-Doppler alias, 27 (seed 3) or 10
(seed 6) search positions from the cell's own peak, with a frequency
hypothesis two subcarriers nearer zero. The cell's own peak, second in the
list, lay within N samples of the entry that the alias had just taken, so the
peak walk passed it over as a ridge peak, and the second confirmation allowed
by the reset ``CONFIRM_MAX`` went to a noise peak. The model's SSS stage
decodes the planted identity from that peak with confidence 1,106 (seed 3)
and 1,582 (seed 6). The alias rule (control manual, Peak lists) gives the
own peak the second entry. Its confirmation follows the alias's, because
while the other carrier is active a carrier holds one CP context, which
brings seed 3 in at 24.72 ms and leaves seed 6 late. In the model's lists of
carrier 0 of seed 1 and of seeds 2, 4, 5 and 7 the cell's own peak is the
best.

.. list-table::
   :header-rows: 1
   :widths: 34 22 24 20

   * - Other target
     - Figure
     - Test
     - Make target
   * - Load, two 20 MHz carriers, 16 cells, two frames after every cell
       tracks, one cell per carrier found by search
     - No deadline drop, ``FFT_BUSY`` reported beside the budget of 48.5 %
     - ``top_load_spread_search``, ``top_load_aligned_search``
     - ``measure-load_spread_search``, ``measure-load_aligned_search``
   * - FFT
     - SQNR at least 65 dB
     - ``fft_sqnr``
     - ``test-fft_sqnr``
   * - Equalized elements
     - EVM within 0.5 dB of the model
     - ``top_eq_evm``
     - ``measure-eq``

The load target has a short run in ``make test`` (``top_load_reset``) and its
full runs in ``make measure``.

Measurement runs
----------------

``make measure`` runs the long runs and the seed sets outside CI, with
``MEASURE_JOBS`` simulations at once (all cores by default). It then prints
each run's verdict, simulated cycles and wall time, and under it every
``FIGURE`` line of the run's log, which gives the figure beside its
requirement and whether it is met. A make fragment adds a run by appending
``measure-NAME`` (or a test's ``test-NAME``) to ``MEASURES``. The run must leave its log and verdict in
``build/sim/NAME`` and its start time (seconds since the epoch) in
``build/sim/NAME/started``, as the runs of ``dv/unit/toptest2/test.mk`` do. A
test prints a figure with ``hoh_figure``. ``make measure`` fails when a run
does not pass. With ``MEASURE_CHECKERS=off`` the target runs
(``dv/unit/targets/test.mk``) compile the scanner without the design's bound
checkers (``dv/tb/tb_scanner_unchecked.f``), which takes about two thirds off
their CPU time (Simulator speed). The testbench's checks and the scoreboard
still run, and a figure measured this way says so.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Run
     - Test and length
     - Figures
   * - ``measure-bw_1m4_3m``, ``measure-bw_5m_10m``, ``measure-bw_15m_20m``
     - The bandwidth tests on seed 2, two frames.
     - Record latency at each bandwidth
   * - ``measure-offset_half``, ``measure-offset_half_wide``
     - ``top_offset_half`` and ``top_offset_half_wide`` (+2.5 and -1.5
       subcarriers), two frames, so that the cells lock.
     - Integer part, toggles and frequency RMS per cell
   * - ``measure-gap_window_locked``
     - ``top_gap_window`` with the faults in slot 25, after lock, so that the
       faulty slot reads ``HOLDOVER``.
     - Flagged records and measured records after the fault
   * - ``measure-wrap_pps``
     - ``top_wrap_pps`` over both frames.
     - Records on each capture
   * - ``measure-same_root_close``
     - ``top_same_root_close``, 20 MHz, two cells of one root three samples
       apart and 6 dB apart, found by search, four frames.
     - Stronger cell confirmed and its timing RMS after lock against 1/16
       sample, weaker cell with its own identity or none
   * - ``measure-mixed_carriers``
     - ``top_mixed_carriers``, an extended-prefix TDD cell at 20 MHz on
       carrier 0 and a normal-prefix FDD cell at 15 MHz on carrier 1, both
       found by search, four frames. The RMS of the TDD carrier's record is
       16 dB below full scale rather than 12 dB, because its empty uplink
       subframes lower the RMS and the downlink would otherwise clip.
     - Records with the planted prefix and duplex
   * - ``measure-aligned_sites``
     - ``top_aligned_sites``, two aligned sites of three sectors 3 dB apart
       on each carrier, found by search (aligned cells above).
     - Sites confirmed and tracked per carrier
   * - ``measure-load_spread_search``, ``measure-load_aligned_search``
     - Full load with seven seeded cells and one searched cell per carrier,
       cells spread or all on one frame timing, eight half-frames a search
       cycle, eight frames. The short runs ``test-top_load_spread_search``
       and ``test-top_load_aligned_search`` end four slots after every cell
       tracks, with a one-slot occupancy window.
     - Deadline drops, mean and peak ``FFT_BUSY``
   * - ``measure-load_spread``, ``measure-load_aligned``
     - Full load with 16 seeded cells, two frames.
     - Deadline drops, mean and peak ``FFT_BUSY``
   * - ``measure-soft_reset_load``, ``measure-disable_load``
     - ``top_soft_reset_load`` and ``top_disable_load`` with 40 slots after
       the restart.
     - Slots missing on the other carrier, measured records after the
       restart
   * - ``test-top_pending_delay``, ``test-top_seeded_track``,
       ``test-top_sectors_1m4``,
       ``test-top_smoke_1m4``, ``test-top_target_acquisition``,
       ``test-top_backpressure``, ``test-top_dma_error``,
       ``test-top_ring_full``, ``test-top_snapshot``,
       ``test-top_load_spread``, ``test-top_soft_reset_load``,
       ``test-top_disable_load``
     - The tests that left ``make test`` (see Cost of make test), at their
       lengths there.
     - Their own checks
   * - ``measure-target_cold_1``
     - Carrier 0's trial of the seed-1 pair, with noise on carrier 1, outside
       the eight trials of ``measure-target_cold``.
     - Acquisition trial and false cells

``make measure-load_aligned`` was run once (6,869,569 cycles, 3,956 s on the
loaded machine). It dropped no job over the 6,758,400 cycles of tracking after
all 16 cells were in TRACK, and ``FFT_BUSY`` read 51.9 % in the one 10 ms window
that opened after that. ``FFT_BUSY`` then counted each job's pipeline latency
as well. It now counts input beats only and has not been read at this load
since. The run fails against the model on 83 delay spreads, 4
powers and 1 timing error of records at -10 to -17 dB SINR, and on 2 records
whose burst started 3 cycles after their release.

``make test-top_load_aligned_search`` ran once with two half-frames a search
cycle (11,123,894 cycles), too few for the searched cells, so 14 seeded cells
of one frame timing ran the whole time. No job was dropped, the record
latency was exact at all 1,071 checks, and ``FFT_BUSY`` read 36.4 % of each
one-slot window. Against the model, 8 ``rs_power`` and 1 ``sinr`` near the
R/64 floor (record SINR about -16 dB) were up to 1.52 dB high with the same
noise, and one cell's frame start parted from the model's by 212/256 sample
after a first-path measurement at -12 dB that differed.

``make measure`` has not been run in full yet. Its 15 runs simulate about 130
million cycles: about 6.9 million for each bandwidth, offset and wrap run,
5.6 million for the locked gap run, 7 million for each seeded load and reset
run and 13 to 14 million for each run with cells found by search. On the
loaded machine above, where the feature tests ran at 600 (20 MHz, 16 cells)
to 1,900 (1.4 MHz) cycles per second, the longest run would take about six
hours and the set about 40 CPU-hours. An idle machine runs the scanner top 20
to 25 times faster (47,000 cycles per second for ``top_seeded_track``), which
gives about 20 minutes for the longest run and about half an hour for the set
on 8 cores. These are estimates from the cycle counts, not a measured run
time.

The target runs (Targets) were made with ``MEASURE_CHECKERS=off``, two at a
time on a machine shared with about 20 other jobs. They simulated 20,000 to
31,000 cycles per CPU second, 5.1 to 9.5 million cycles in 187 to 377 CPU
seconds a run, and the 16 runs took 4,775 CPU seconds.

Cost of make test
-----------------

The whole CI run must end within 100 minutes on two cores, so ``make test`` is
held to 150 CPU-minutes in all. The top-level tests take most of it, and
their cost follows the clock cycles that their run pass simulates, because the
simulator evaluates the whole design at every clock. Each top-level test also
draws its scenario in a first pass of the simulator, and the waveform
generator and the model run before it, so cases that can share a run share
one. A test that does not test search starts from seeded cells, and every run
stops once its case is shown.

The table gives every top-level test of ``make test``, the cycles of its run
pass as last recorded in this plan (the run's log does not print them) and its
CPU seconds, those of the run and scenario passes that the summary of ``make
test`` prints, from the last ``.ci/run`` on a clean clone on an 8-core
machine that two other jobs shared.

.. list-table::
   :header-rows: 1
   :widths: 36 30 18 16

   * - Test
     - Kind
     - Cycles
     - CPU (s)
   * - ``top_cold_search``
     - cold search, 1.4 MHz
     - 7,340,048
     - 439
   * - ``top_dma_ring``
     - seeded, 1.4 MHz
     - 5,759,000
     - 323
   * - ``top_target_timing``
     - seeded, 20 MHz
     - 5,221,187
     - 316
   * - ``top_wrap_pps``
     - seeded, 1.4 MHz
     - 3,954,638
     - 253
   * - ``top_target_freq``
     - seeded, 20 and 1.4 MHz
     - 4,021,189
     - 252
   * - ``top_load_reset``
     - full load, 20 MHz
     - 2,151,055
     - 237
   * - ``top_irq``
     - seeded, 1.4 MHz
     - 3,473,000
     - 228
   * - ``top_soft_reset_each``
     - seeded, 1.4 MHz
     - 1,338,000
     - 123
   * - ``top_gap_window``
     - seeded, 1.4 MHz
     - 1,261,183
     - 121
   * - ``top_reset_traffic``
     - seeded, 1.4 and 3 MHz
     - 805,109
     - 104
   * - ``top_bw_15m_20m``
     - seeded, 15 and 20 MHz
     - 601,182
     - 93
   * - ``top_rx_seeded``
     - receiver
     - 995,349
     - 87
   * - ``top_rx_lost``
     - receiver
     - 1,076,521
     - 84
   * - ``top_rx_irq``
     - receiver
     - 763,595
     - 81
   * - ``top_bw_5m_10m``
     - seeded, 5 and 10 MHz
     - 581,182
     - 80
   * - ``top_bw_1m4_3m``
     - seeded, 1.4 and 3 MHz
     - 581,182
     - 73
   * - ``top_rx_reset``
     - receiver
     - 757,896
     - 71
   * - ``top_rx_evm_sinr_15m``
     - receiver
     - 573,209
     - 67
   * - ``top_rx_backpressure``
     - receiver
     - 573,226
     - 63
   * - ``top_rx_tdd``
     - receiver
     - 573,095
     - 62
   * - ``top_cover_walk``
     - seeded, every bandwidth
     - 308,880
     - 54
   * - ``top_smoke``
     - directed
     - -
     - 47
   * - ``top_restart_soft_reset``
     - seeded, 15 and 20 MHz
     - -
     - 47
   * - ``top_seed_before_start``
     - seeded, 1.4 MHz
     - -
     - 32
   * - ``top_replica_reset``
     - directed
     - -
     - 14
   * - ``top_record_queue_full``
     - seeded, 1.4 MHz
     - 637,538
     - 87
   * - ``top_pilot_drop``
     - seeded, 1.4 MHz
     - 480,286
     - 70

The last two rows come from their own make targets (run and scenario
passes, on a loaded machine) and were added after that run. The latest
``.ci/run``, with these two, the release and reseed tests and their unit
tests added, took 5,652 CPU-seconds (94 CPU-minutes) for ``make test``, in
844 s on 8 cores shared with layout runs, with 198 passed and the listed
``cp_frame_start_k4`` failed.

In an earlier run with fewer tests the top-level tests took 3,351 CPU-seconds, the unit tests
799 and the mutants 1,013, and ``make test`` took 5,624 CPU-seconds (93
CPU-minutes) with the models and compiles, in 1,074 s on 8 cores, within the
150 CPU-minutes allowed. The largest saving came from the bound checkers'
assertions, whose disable clauses took about half of a top-level run in the
main simulator (Simulator speed). The rest came from shared and shorter runs:
the cold-search run ends at the acquisition trial's first right record, the
bandwidth runs stop at three records a cell, the receiver's ten runs are seven
shorter ones, and the late loop command and the half-subcarrier offsets run
inside ``top_load_reset`` and ``top_gap_window``.

The runs below left ``make test`` for a shared run that holds their checks.
Each keeps its make target ``test-<name>`` and runs in ``make measure``.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Run in ``make measure``
     - Its case in ``make test``
   * - ``top_smoke_1m4``, ``top_pending_delay``
     - ``top_cold_search``, at 0 dB and up to tracking
   * - ``top_target_acquisition``
     - ``top_cold_search``, carrier 0 (one trial of the pair)
   * - ``top_target_false_cells``
     - ``top_cold_search``, carrier 1 (one noise run of the pair)
   * - ``top_dma_error``, ``top_ring_full``, ``top_snapshot``
     - ``top_dma_ring``
   * - ``top_backpressure``
     - ``top_dma_ring``, six slots of backpressure
   * - ``top_seeded_track``
     - ``top_target_freq``, carrier 1
   * - ``top_load_spread``, ``top_soft_reset_load``, ``top_disable_load``,
       ``top_late_command``
     - ``top_load_reset``
   * - ``top_rx_smoke``
     - ``top_rx_seeded``, with the sink ready 70 % of cycles and the stream
       against the model
   * - ``top_rx_evm_qpsk_mrc_1m4``
     - ``top_rx_irq``, on the same planted case
   * - ``top_rx_evm_64qam_mmse_20m``
     - ``top_rx_backpressure``, on the same planted case
   * - ``top_rx_tdd_frame``
     - ``top_rx_tdd``, up to the first masked subframe
   * - ``top_offset_half``
     - ``top_gap_window``, whose cells are planted at +0.5 and -0.5
       subcarrier
   * - ``top_sectors_1m4``
     - none, for its length

``test-top_target_pair`` (the single-path timing cell and the 1.4 MHz
frequency cell in one run) could stand for ``top_target_timing`` and
``top_target_freq``, but has not yet run to its end.

Around its run pass every top-level test pays for a scenario pass (about 1.2
CPU-seconds), the waveform generator, one model run per carrier and the truth
table (0.2). The model imports SciPy only for search and the decimator, which
alone need it, writes the sample files without ``savetxt`` and builds the
channel estimator's single-path tables in one batched transform, so the
waveform and model of a 1.4 MHz receiver test take about 3.3 CPU-seconds
where they took 10.5, and those of a two-carrier scanner test 3.5 where they
took 10.8. The 16-cell waveform of the full-load tests still takes about 14,
most of it in the channel of each cell and the compressed copy of the
streams. The output files are bitwise the same as before on four scenarios
(two receiver tests, ``top_bw_1m4_3m`` and the 16 cells of
``top_soft_reset_load``), and so are the channel estimator's tables at every
bandwidth.

Features in make test
---------------------

Every feature that the README lists as working at the top level keeps at
least one top-level test in ``make test``. Features shown only by unit tests
are named with them.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Feature
     - ``make test`` test
   * - Cold search at 1.4 MHz, confirmation, table-ready held for one search
       cycle with no second entry, tracking to ``LOCKED`` against the
       planted cell
     - ``top_cold_search`` up to tracking, and ``top_target_freq`` and
       ``top_target_timing`` for ``LOCKED`` against the planted cell
   * - Every confirmation ends in PENDING or a rejection
     - ``ctrl_confirm_expiry``, ``cp_invalid`` (unit), and the confirmations
       of ``top_cold_search``
   * - Both carriers confirming at once
     - ``ctrl_confirm_carriers``, ``ctrl_confirm_owed``, ``ctrl_cp_symbols``
       (unit); the seed-1 acquisition pair is ``make
       test-top_target_acquisition``
   * - Loop commands that come after their slot has begun, and slots
       measured on an earlier parameter set
     - ``top_load_reset``, with ``sched_loop_cmd_late``,
       ``sched_loop_cmd_behind`` and ``loop_late`` (unit)
   * - Seeded tracking to ``LOCKED`` against the model and the planted cell
     - ``top_target_freq`` (carrier 1 at 1.4 MHz, carrier 0 at 20 MHz),
       ``top_target_timing``
   * - Reset in mid-traffic, AXI4 backpressure on the records
     - ``top_reset_traffic``, ``top_dma_ring``
   * - One cell at every bandwidth
     - ``top_bw_1m4_3m``, ``top_bw_5m_10m``, ``top_bw_15m_20m``
   * - Offsets of exactly half a subcarrier, a gap and an overflow inside an
       FFT window, index wrap with PPS in the cycle a window closes
     - ``top_gap_window`` (the offsets and the faults), ``top_wrap_pps``
   * - Full load without a deadline drop, soft reset and disable of one
       carrier under it
     - ``top_load_reset``
   * - DMA error, ring full, interrupts, a LOST cell measured again, CIR
       snapshot, each carrier's soft reset
     - ``top_dma_ring``, ``top_irq``, ``top_soft_reset_each``
   * - Receiver element stream, EVM and SINR, TDD, resets, interrupts,
       sink backpressure, neighbours, LOST serving cell
     - ``top_rx_seeded`` (stream and neighbours), ``top_rx_irq`` (QPSK MRC
       EVM and interrupts), ``top_rx_backpressure`` (64QAM MMSE EVM and
       backpressure), ``top_rx_tdd``, ``top_rx_reset``,
       ``top_rx_evm_sinr_15m``, ``top_rx_lost``
   * - Acquisition and false-cell targets, short runs
     - ``top_cold_search`` (one trial and one noise run)
   * - Timing and frequency targets, short runs
     - ``top_target_timing``, ``top_target_freq``

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - Case
     - Top-level test
     - Unit tests
   * - Offset exactly half a subcarrier
     - ``top_gap_window``, ``top_offset_half``
     - ``cp_half``, ``post_half``
   * - Two cells on one root, three samples apart, 6 dB apart
     - ``top_same_root_close``
     - none
   * - Extended-prefix TDD cell on one carrier, normal-prefix FDD cell on the
       other
     - ``top_aligned_20m``, ``top_mixed_carriers``
     - ``cp_frame_start``, ``ctrl_confirm_carriers``, ``ctrl_confirm_owed``
   * - Gap inside an FFT window
     - ``top_gap_window``
     - ``sched_invalid_propagation``, ``sched_sr1_invalid_grid_release``
   * - Sample index wrap with PPS in the cycle a window closes
     - ``top_wrap_pps``
     - ``frontend_wrap``

``top_same_root_close`` and ``top_mixed_carriers`` find their cells by search,
which takes a search cycle and a confirmation at 20 MHz, about one and a half
radio frames, before the first record. They run in ``make measure`` only, at
four frames and in a short run of three frames that ends at the second record
of every cell (``test-top_same_root_close`` and ``test-top_mixed_carriers``),
because 6 to 10 million cycles is too long for ``make test``. The short run
of ``top_same_root_close`` passes (5,848,341 cycles, 1,603 s on the loaded
machine). The stronger cell is confirmed with its identity and writes its
records, and the weaker cell takes no entry. The short run of
``top_mixed_carriers`` passes (7,410,135 cycles, 1,553 CPU seconds). It
confirms both cells with the right prefix and duplex at once and tracks them,
and the TDD cell, made ready late in a frame (its first record is slot 18)
with the reset ``DL_MASK`` of subframes 0 and 5, is measured first in slot 0
of the next frame, with every record's frame start, slot and latency exact. Both carriers confirming at once are tested
at unit level in ``ctrl_confirm_carriers`` and ``ctrl_confirm_owed``.
``top_disable_load`` runs in ``make test`` beside ``top_soft_reset_load``.

Bring-up
--------

``top_smoke_1m4`` runs the scanner end to end on one FDD cell at 1.4 MHz and
at least 20 dB on carrier 0, found by search with two half-frames a cycle and
confirmed. The firmware model answers with the pilot table and table-ready
only after the next search cycle, and keeps serving interrupts meanwhile. At
the cell's second record the test checks that one entry alone was PENDING
after that cycle and that one entry holds the identity, which is the case of
``top_pending_delay``. The cell is then tracked until it has two ``LOCKED``
records. Its records are checked against the model's exact fields, flags and
powers, against the lock rule and, after lock, against the planted frame
start and frequency. The model's loop fields are not compared, because its
loops start from the planted truth. Carrier 1 has no cell and is searched as
a false-cell run. The firmware model leaves its PENDING entries unanswered,
and at most one may come within 20 ms of its first sample. At seed 1 the cell
is PENDING at 16.2 ms and answered at 26.2 ms, the run ends at 34.7 ms
(11,728,075 cycles) of its six-frame waveform, and the noise carrier has no
PENDING entry.

The confirmed frame start can be a few samples from the planted one (3.5 to
4.9 samples at seed 1 in earlier runs), and the delay loop then takes about
30 slots to bring the error under 1/16 sample. With the reset ``LOCK_SLOTS``
of 20 the cell would lock about 50 slots after table-ready, so the test sets
``LOCK_SLOTS`` to 8. In the run above the cell locked 15 records after
table-ready.

Interface tests
---------------

``top_ring_full``, ``top_dma_error``, ``top_snapshot`` and ``top_irq`` run as
described above, the first three as phases of ``top_dma_ring`` in ``make
test``, and the other top-level tests are planned. The unit tests
beside them check the same rules at the ports of the control or front-end
units.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Checks
     - Unit tests
   * - ``top_axil_errors``
     - Every SLVERR case of the register map, byte strobes, group reads,
       ``CP_CFG`` and ``SSS_CFG`` reset values and ranges.
     - ``ctrl_regs`` (without ``CP_CFG`` and ``SSS_CFG``)
   * - ``top_shadow_wrap``
     - RW/S writes before, in and after the wrap cycle.
     - ``ctrl_shadow``
   * - ``top_cmd_races``
     - Every row of the command meeting table, commands timed against
       hardware transitions, a rejection during soft reset not counted.
     - ``ctrl_cmd_meet``, ``ctrl_drop_meet``, ``ctrl_pending_timeout``
   * - ``top_ring_full``
     - Full ring, drops, counters, interrupt, ``RING_RD`` write in the full
       test cycle.
     - ``ctrl_ring_full``
   * - ``top_dma_error``
     - Error responses, stop, records while stopped, clear and resume.
     - ``ctrl_ring_error``
   * - ``top_snapshot``
     - Snapshot format and order with records, header sequence number of a
       dropped record, every cancellation case.
     - ``ctrl_snapshot``
   * - ``top_pps_capture``
     - Capture index and phase at every phase of a period, both carriers,
       ``PPS1_COUNT``.
     - ``frontend_pps``
   * - ``top_sample_jitter``
     - Jitter up to the tolerance, beats up to the period bound, overrun
       beyond it, an antenna 1 beat in cycle t0.
     - ``frontend_jitter``, ``frontend_faults``
   * - ``top_irq``, ``top_rx_irq``
     - Every source, enable, W1C and the ``irq_o`` level, on the scanner and
       on the receiver, enables of absent sources. ``IRQ.DEADLINE_DROP``
       cannot be raised at the top without overloading the scheduler, and a
       W1C in the cycle of an event cannot be timed from the ports, so both
       are checked in the unit tests only.
     - ``ctrl_irq``, ``sched_drop_deadline``
   * - ``top_latency_all_bw``
     - D\ :sub:`bw` at every bandwidth with reader traffic and jitter, and
       records released in the 4 cycles after a B handshake.
     - ``ctrl_record_20m``, ``ctrl_record_1m4``, ``ctrl_record_15m``

Design-review tests
-------------------

Every row of the design review names its covering tests, and each of those
tests is in this plan. Planned top-level tests that appear only there are
``top_confirm_tdd_fdd``, ``top_three_roots``, ``top_load_aligned``,
``top_soft_reset_phases``, ``top_tdd_fll_residual``,
``top_search_gap_noise``, ``top_startup_aligned_search`` and
``top_eq_ref_missing``.

Reset tests
-----------

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Checks
     - Unit tests
   * - ``top_reset_traffic``
     - ``rst_n`` asserted in mid-traffic on every port. All ready and valid
       outputs low in reset. An AXI4-Lite access in the first cycle after
       reset ends completes normally, and a sample beat offered in that cycle
       is not taken.
     - ``top_smoke`` (reset from idle), ``frontend_reset``, ``fft_reset``,
       ``sched_reset_mid_traffic``, ``ctrl_reset_traffic``
   * - ``top_soft_reset_each``
     - Each carrier's soft reset alone in mid-traffic, the other carrier's
       records unchanged against the model, a sample beat and a register
       access in the first cycle after it ends, and a seed after it.
     - ``frontend_soft_reset``, ``search_soft_reset``, ``sss_reset``,
       ``loop_reset``, ``sched_sr2_late_release``
   * - ``top_soft_reset_load``
     - Soft reset of carrier 1 at full load in mid-traffic, carrier 0's
       records without a missing slot and checked against the model, a
       register read and the first sample beat in the cycle after the write
       that ends it, and carrier 1 seeded and tracking again.
     - ``top_soft_reset_each``
   * - ``top_disable_load``
     - As ``top_soft_reset_load`` with ``ENABLE`` cleared and set.
     - none
   * - ``top_load_reset``
     - ``top_soft_reset_load`` and then ``top_disable_load`` in one run, the
       form in ``make test``.
     - none
   * - ``top_disable_each`` (planned)
     - ``ENABLE`` cleared and set in mid-traffic, counters kept.
     - none
   * - ``top_random_init`` (planned)
     - Start from a random register state. Every control output known after
       reset.
     - none

Coverage
--------

Line and branch coverage of the RTL is measured in Verilator by ``make
coverage``. It runs the unit tests of ``COVERAGE_UNIT_TESTS`` whole and
the top-level tests of ``COVERAGE_TOP_TESTS`` up to ``COVERAGE_STOP_CYCLES`` clock cycles, counts
every run that passed, or that reached the stop with no error, and merges
their counts with ``verilator_coverage``. A top-level run that is stopped
(``+stop_cycles``) ends with ``$finish`` and no verdict, so its counts are
written, and only the checks made up to the stop have run. The runs use a
folder of their own under the build folder, because Verilator draws other
scenarios than the main simulator from the same seed. The testbenches and
the files matched by ``dv/coverage/exclusions.txt`` are built without
counters (a ``coverage_off`` configuration made from that file), and the
exclusions are left out of the figure, each for the reason given there.

A line is one that Verilator's line coverage counts, merged over every
instance of its module. A branch is one arm of an ``if``, ``else`` or
``case`` (Verilator's branch points), also merged over instances. Packages
and modules that hold only instances and continuous assignments have no
countable line and are listed as such. Every other file of the two shipped
builds must have counts, every run named must count, and lines and branches
must each reach 90 %, or the target fails (a missed goal listed as a known
issue excepted, below). ``dv/coverage/report.py`` reads
the merged counts and fails on a missing file or a line it does not parse,
and the figure of each file is in ``coverage/summary.txt`` of the build
folder.

Every bench is built once for all of its tests. The simulator's run-time
library is compiled once for the whole target and linked into every bench,
which would otherwise compile it again (about 25 CPU seconds a bench). The
design is compiled at ``-O1`` (``COVERAGE_DESIGN_OPT``), at which the
receiver bench simulated about 4,500 cycles a CPU second against 630 without
optimization, so the long unit tests pay for the build. The files of the
bench module itself are compiled at ``-O0`` (``COVERAGE_BENCH_OPT``,
``dv/coverage/verilated_opt.mk``), because the initial processes of the
cell-control bench make one coroutine of about 100,000 lines of C++, which
takes the compiler minutes at ``-O1``. Built so, in the measured run of
``make coverage`` below, a bench cost 10 to 40 CPU seconds for the library
units, the search, the equalizer, the FFT, the SSS detector and the CP
correlator, 60 to 80 for the scheduler and the channel estimator, 164 for
the cell control, 245 for the smoke bench of the scanner top and 318 for the
receiver's top-level bench. The scanner's top-level bench took 462 in an
earlier run.

Tests listed in ``dv/known_issues.txt`` are left out, as is
``ctrl_ring_settle``, which fails in Verilator only
(``verilator_ring_settle``). Within the CPU budget of CI, ``make coverage``
also leaves out the tests of ``COVERAGE_LONG_TESTS``: the longer
confirmation and record cases of the cell control and most search cases,
which run for 20 to 270 CPU seconds each in Verilator and add few lines to
the short cases of their benches, and ``top_smoke`` (about 200 CPU
seconds). The scanner top is built by the smoke bench for its short
``top_replica_reset``, and only the receiver runs a top-level test, because
the scanner's top-level bench costs more to build and needs a scenario pass
and a waveform of its own. ``make coverage-full``, outside CI, runs every
unit test and both top-level tests to 600,000 cycles.

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 16 32

   * - Runs
     - Lines
     - Branches
     - CPU seconds
     - Make target
   * - ``make coverage``: every unit test but those of
       ``COVERAGE_LONG_TESTS``, and ``top_rx_evm_qpsk_mrc_1m4`` to 100,000
       cycles
     - 96.4 % (11,510 of 11,938)
     - 94.2 % (3,080 of 3,270)
     - 1,664 in the last ``.ci/run`` (two jobs, builds and models
       included)
     - ``make coverage``
   * - ``make coverage`` with every unit test, ``top_smoke`` and
       ``top_replica_reset`` included (``COVERAGE_ALL_UNIT_TESTS``), and
       ``top_rx_evm_qpsk_mrc_1m4`` to 100,000 cycles
     - 97.6 % (11,185 of 11,459)
     - 94.5 % (2,927 of 3,096)
     - not measured cleanly (3,887 counted with the unit tests' vector
       generation, without the builds of four unit benches)
     - ``make coverage`` with ``COVERAGE_UNIT_TESTS`` set to every unit test
   * - ``top_bw_1m4_3m`` and ``top_rx_evm_qpsk_mrc_1m4``, 100,000 cycles
       each, benches at ``-O0``, no unit test (the earlier configuration)
     - 64.6 % (7,402 of 11,453)
     - 53.6 % (1,656 of 3,092)
     - 728 in the last ``.ci/run``
     - ``make coverage``

``make coverage`` meets the goal. Its builds take most of its time, about
1,230 CPU seconds in a run on a loaded machine, the receiver's top-level
bench, the scanner's smoke bench and the cell-control bench 727 of them. In the
latest ``.ci/run`` it took 1,664 CPU seconds, and ``make test``, ``make
formal`` and ``make coverage`` together about 7,190, about 60 % of the 12,000
that two cores give in 100 minutes (Cost of make test).

``make coverage-full`` itself, with ``top_bw_1m4_3m`` and 600,000
cycles, has not been run to the end. Over every unit test the files with the
most lines not reached are these:

* ``hoh_pss_gen_rom`` (52.5 % of lines): 15 of the 32 entries of the
  table of exp(-j 2 pi q / 63) that the PSS replicas are built from, and
  its default arm, are never addressed. The phases u n (n + 1) / 2 modulo 63
  of the roots 25, 29 and 34, with the upper half folded onto the lower,
  never fall on entries 1, 4, 5, 8, 10, 13, 14, 16, 17, 19, 22, 23, 26, 28
  and 31, so the table holds entries that no root can read.
* ``hoh_cordic`` (72.3 % of lines, 75.7 % of branches): the lines not
  reached are the constant functions that derive the gain's signed
  digits, which run at elaboration only.
* ``hoh_regs_carrier`` (83.1 % of lines): the lines not reached are the
  bodies of the functions that map an offset to its shadow register and
  check a shadowed field's range. Both serve every shadowed access of
  ``ctrl_shadow``, and Verilator counts no line in a function called from
  a continuous assignment.
* ``hoh_report_dma`` (89.1 % of lines): the snapshot drain state, which
  discards a pending CIR snapshot when the ring has no room for it, and
  an error response to a snapshot burst, are reached by no test.
* ``hoh_cell_table`` (82.5 % of branches).

No test reaches the snapshot drain yet. The unread table entries and the
lines of the other two files are not left out of the figure but counted as
not reached.

The functional cover points are counted by the cover modules of
``dv/tb/hoh_cover.f``, each bound into the unit whose requests it watches.
They count every bin themselves, because the simulators' coverage totals
read zero, and print each bin as a ``COVER`` line at the end of a run. The
unit benches of the cell control, the front end, the scheduler and the CP
correlator compile the modules of their units, so that their tests count
the same bins as the top-level runs. ``make coverage-points`` sums those
lines over every run in the build folder, unit and top-level, so nothing is
simulated again. It lists every bin by name as hit, with its count and the
runs that hit it, as not hit with the reason given for it in
``dv/coverage/unreached_bins.txt``, or as not hit with no reason listed, and
it names the runs it read. The count therefore depends on which runs the
build folder holds.

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Cover point
     - Module, bound into
     - Bins
   * - Carrier configuration
     - ``hoh_cover_points``, core
     - Carrier, bandwidth, prefix and duplex, crossed
       (``config_c<carrier>_<bandwidth>_<prefix>_<duplex>``). A cell counts
       once the window reader starts its first ``JOB_TRACK`` or ``JOB_DATA``
       window after it entered TRACK, so that the carrier ran at that
       bandwidth with a cell of that prefix and duplex.
   * - Cell table
     - ``hoh_cover_cell_table``, cell table
     - Every transition between the cell states of the interface manual
       (``cell_<from>_to_<to>``, ten bins) and every firmware command in
       every state (``command_<command>_in_<state>``, fifteen bins). A
       transition outside the ten is counted as a bin of its own.
   * - Cell-table meetings
     - ``hoh_cover_cell_table``, cell table
     - One bin a row of the interface manual's table of commands meeting
       hardware transitions. A command meets a transition when it waits in
       the cycle in which the transition enters the command pipeline.
   * - Register meetings
     - ``hoh_cover_regs``, register block, and ``hoh_cover_regs_carrier``,
       carrier registers
     - An AXI4-Lite write and read ready in one cycle, a W1C clear and an
       event on one bit, two interrupt events in one cycle, a ``RING_RD``
       write in the cycle in which ``RING_WR`` advances, a pilot table access
       in the cycle before FREE to CONFIRM or PENDING to FREE of its entry,
       a command to a carrier held in soft reset, a ``RW/S`` write in the
       cycle of a frame wrap, a counter read in the cycle of its increment,
       and the first word of a ``PPS`` group read in the cycle a new capture
       shows.
   * - Other meetings
     - ``hoh_cover_records``, record assembly, ``hoh_cover_cp``, CP
       correlator, and ``hoh_cover_points``, core
     - Records of several cells due in one cycle, a drop applied in the
       release cycle of its entry's record, a change of the ``CP_CFG``
       fields while a ``JOB_CP`` job runs, and a sample beat accepted in the
       cycle in which a ``CTRL`` write clears the carrier's ``ENABLE`` or in
       the two cycles after it.
   * - 15 MHz tick pattern
     - ``hoh_cover_timebase``, time base
     - Each of the three periods of the 15, 15, 14 pattern at an accepted
       beat and at a captured PPS edge, the edge counted in the period that
       the capture assigns it to (``pattern_15m_period<n>_beat``,
       ``pattern_15m_period<n>_pps``).
   * - Interrupts and ring
     - ``hoh_cover_regs``, register block, and ``hoh_cover_dma``, report DMA
     - Every interrupt source of the build (``irq_<source>``), a record
       dropped on a full ring, a DMA error response and a snapshot cancel
       of any cause (``SNAP_STATUS.CANCELLED`` set).
   * - Queue and reservations
     - ``hoh_cover_sched``, window scheduler
     - EDF queue occupancy of 32 places or more and of all 64 places, all
       eight grids busy, all four PDP buffers busy.
   * - Index wrap
     - ``hoh_cover_sched``, window scheduler
     - A capture window whose samples cross the 48-bit index wrap.
   * - Equalizer (receiver)
     - ``hoh_cover_points``, core
     - Elements sent in MMSE and in MRC mode, a dropped symbol.

Every row of the table of meeting requests that can occur has a bin. The two
rows that cannot meet (pilot table access and hardware read, SSS or sign
table access and detection) have none.

Two tests were written for the bins. ``top_cover_walk`` starts both carriers
at each bandwidth in turn, seeds four cells on each with every prefix and
duplex and runs until the first window of each cell has been read. Slot 1 of
every cell starts 3,000 cycles after the carrier start, so that no window of
the first measured slot reads a sample from before it (known issue
``seed_before_start``). At 20 MHz the window of carrier 0 crosses the index
wrap. Between bandwidths every cell is dropped, the channel estimator is
given 4 N + 2,000 cycles to finish its jobs, and the carriers are soft reset,
then disabled, because a quicker or plain stop failed the estimator's
checkers at the next bandwidth (known issue ``carrier_restart_estimator``).
At the end carrier 1 is stopped 22 times, each stop written one cycle later
after a beat than the one before, for a stop meeting a beat. The run plays
the scenario's 1.4 MHz waveform at every bandwidth and compares no record
with the model. It checks the result of every command and that every seeded
cell is in TRACK before its drop.

``ctrl_cover_states`` issues every command in CONFIRM, TRACK and LOST and
brings a LOST entry back to TRACK. It reads ``DEADLINE_DROPS`` while the
counter counts a drop every cycle and a ``PPS`` group while a capture
arrives every cycle. It sweeps pilot writes and seeds one cycle at a time
across the cycle in which a peak list takes an entry, pilot writes across a
PENDING timeout, and ``RING_RD`` writes across the cycle in which a record's
write completes. It requests a snapshot for a cell of a stopped carrier, and
last it aims a drop at the release cycle of a record of the entry, moving it
by the distance each attempt missed by, and checks that a record released at
or before the drop's cycle is written.

The last count was made with ``make coverage-points`` over the unit tests of
the cell control, the front end, the scheduler and the CP correlator, and
``top_cover_walk``, ``top_rx_smoke``, ``top_rx_evm_qpsk_mrc_1m4`` and
``top_rx_backpressure``, all in one build folder, not over a whole ``make
test``. It counted 123 of 127 bins hit over 73 runs, and four not hit, each
listed with a reason. They are legal cases that no test aligns or loads
enough to reach: all four PDP buffers busy, a drop meeting a confirmation's
pass or failure, and a seed meeting a confirmation of its identity on
another entry.

``top_cover_walk`` runs 308,880 cycles. On a shared machine at a load
average of 15 to 21 on 8 cores, its run pass took 139 CPU seconds and its
scenario pass one. ``ctrl_cover_states`` took 9 CPU seconds.

Formal
------

SymbiYosys proves each property below on one unit, read through Yosys's
SystemVerilog front end, and ``make formal`` runs every proof of
``dv/formal``. A proof passes only when every engine returns PASS, so an
undecided or failed proof fails the target. Each proved property is also a
concurrent assertion in the unit's checker module (named in the table) and
runs in every simulation.

The bounded proofs start from reset, except ``rot_phase``, which starts from
any register state so that whatever windows the rotator served before, in
whatever order, count as its history. Wide operands are limited to a few free
bits placed around the points where the design splits its sums (the 16-bit
product halves, the 14-bit window span and the 32-bit index halves), because
the solvers do not finish with full-width products. Words are free in bits 0,
1 and 16, indices in bits 0 to 3, 13, 16, 31, 32 and 46, and offsets in bits
0, 1, 16 and 31.

.. list-table::
   :header-rows: 1
   :widths: 14 46 16 24

   * - Proof
     - Statement
     - Kind
     - Checker assertions
   * - ``rot_phase``
     - A job of any read order (linear, the 1536-point stride order, CP
       pairs) and size, started from any rotator state, with its switch index
       m anywhere within 2^46 samples of the window: every lane of the first
       five beats carries fw n + offset modulo 2^32 of the set in force at
       sample n (old set before m, new set from m on).
     - bounded, depth 11
     - ``hoh_rotator_chk``: ``lane0_phase_a``, ``lane1_phase_a``,
       ``first_after_setup_a``
   * - ``loop_word``
     - A loop command's word takes effect at its named index, or, while its
       cell is being visited, at the latest of that index, the open slot's
       start and the end of the last window made. The new set's phase at that
       index equals the old set's, and the first command of a cell loads its
       own word and offset. Two commands, two cells, one carrier.
     - bounded, depth 20
     - ``hoh_loop_params_chk``: ``named_index_a``, ``word_at_index_a``,
       ``first_set_a``, ``phase_continues_a``
   * - ``sched_owner``
     - A grid pair and a PDP buffer have one owner each, and a grid is freed
       only by its owner or its carrier's soft reset (``hoh_reservations``).
     - k-induction, depth 6
     - ``hoh_reservations_chk``
   * - ``sched_deadline``
     - On the EDF queue at its 64 places, with jobs admitted any number of
       cycles before their deadlines: no job starts on or after its
       deadline, an FFT job starts only when the last job's input beats have
       all been given, and a capture job only when the reader is free.
     - bounded, depth 14
     - ``hoh_edf_queue_chk``: ``start_before_deadline_a``;
       ``hoh_window_sched_chk``: ``fft_input_apart_a``
   * - ``sched_progress``
     - The same queue and statements, with every job admitted at least 16
       cycles before its deadline, and also: while a job that could start
       waits (current generation, more than 12 cycles to its deadline,
       executor and reservations free, cell not held), some job starts
       within 6 cycles.
     - bounded, depth 14
     - ``hoh_edf_queue_chk``: ``progress_a`` (bound 16)
   * - ``ring``
     - On the report DMA with ring sizes of 2 to 5 records and a firmware
       model that frees written records in order: the unread count equals
       ``RING_WR`` - ``RING_RD`` modulo the size and stays below it, so
       ``RING_WR`` never reaches ``RING_RD``. A record burst goes to
       ``RING_BASE`` + 64 ``RING_WR`` and never into a full ring.
       ``RING_WR`` moves only on an OKAY to a record burst, by one slot. Once
       the master is idle with nothing waiting, every released record has
       been written or counted in one drop counter.
     - bounded, depth 20
     - ``hoh_report_dma_chk``: ``record_slot_a``, ``never_past_rd_a``,
       ``pointer_moves_on_okay_a``, ``pointer_advance_a``,
       ``release_order_a``, ``release_order_seq_a``, ``taken_once_a``,
       ``written_record_a``
   * - ``ingress_counts``
     - Every statistics counter of the ingress holds or steps by one, holds
       at ``0xFFFF_FFFF``, and reads zero after a soft reset. Its held next
       value and full flag agree with the count in every cycle.
     - k-induction, depth 3
     - ``hoh_ingress_chk``: ``a_count_ahead``, ``a_count_step``,
       ``a_count_full_hold``, ``a_count_clear``

The proofs assume what the units' neighbours guarantee. The rotator gets one
job start at a time and the first beat of a job only after its start phase
is set (five cycles). The loop parameters see the visited cell's open slot
and last window end held while a command is placed. The EDF queue gets a job
only where a place is free, and its executors, reservations and cell states
hold still over the run, because the progress bound is stated for a job
whose executor and reservations stay free. The executors may still hold a
job from before the run. The ingress proof assumes only that it starts in
reset. It shows no event being counted, which the front-end tests check.

The depth of each bounded proof is the longest run the solver finished within
a few minutes, and it limits what the proof reaches. In ``rot_phase`` a
1536-point job does not reach its second stride sequence. In the queue proofs
the queue holds at most 13 jobs. ``sched_progress`` takes every job to enter
at least 16 cycles before its deadline, because a job that wins the tree with
four cycles or fewer left is not started and holds the tree until it is
removed (known issues, ``edf_doomed_winner``). In ``ring`` one record is
written and answered and the next one's burst is issued, so records leaving
in release order and each written once are shown by the checker's assertions
in simulation only (the ring and DMA unit tests and every top-level test), not
by the proof. The 32-record queue does not fill, so its drop is not reached.

Each proof except ``sched_owner`` was also run once against a deliberate
fault in a copy of its unit, and each fault failed the proof: the CP pair
phase of the rotator, the loop parameters' offset sum and placement choice, the
queue's check of the winner's time left, a ring that never reads full, and
in the ingress a full flag formed from the old count, a held value reloaded
from the count plus three and a counter without its full check.
The depth of ``ring`` is the least at which the last of these fails.

Results of the last ``make -j2 formal``, two proofs at a time on a machine
loaded about four times over, 7 minutes of wall time and 398 CPU-seconds in
all:

.. list-table::
   :header-rows: 1
   :widths: 24 20 20 36

   * - Proof
     - Result
     - Wall time
     - Make target
   * - ``rot_phase``
     - proved
     - 169 s
     - ``make formal-rot_phase``
   * - ``loop_word``
     - proved
     - 42 s
     - ``make formal-loop_word``
   * - ``sched_owner``
     - proved
     - 5 s
     - ``make formal-sched_owner``
   * - ``sched_deadline``
     - proved
     - 151 s
     - ``make formal-sched_deadline``
   * - ``sched_progress``
     - proved
     - 208 s
     - ``make formal-sched_progress``
   * - ``ring``
     - proved
     - 211 s
     - ``make formal-ring``

``ingress_counts`` was added after that run and was proved alone in 1 s of
wall time (``make formal-ingress_counts``).

Mutants
-------

Thirty one-line faults are drawn once with ``shuf`` across the units, half of
them in control logic, and a script picks each one's fault from a fixed list
of operators. The table of old text, new text and catching test is committed
before any run. These are deliberate test bugs. Each is applied to a copy of
the RTL and run against its test, and a survivor gets a new test or is shown
equivalent, with at most two waived for a stated reason. ``make mutants`` runs
them, and ``make test`` runs the same script as its test ``mutants``.

``dv/mutants/mutants.tsv`` holds 33 rows drawn over the twelve unit groups of
``dv/mutants/enabled.txt`` (M012 and M034 left it because their files do not
build, M022 and M035 because the timing changes rewrote their lines). The script first runs every named test on an unmutated copy, because a
failure there would pass for a kill, and then each mutant on its own copy. A
row whose line is gone, whose test does not pass unmutated, which times out
or whose proof fails makes the run fail.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Outcome
     - Rows
   * - killed
     - 29 (M001 to M005, M007 to M011, M014 to M020, M023 to M030, M032,
       M033, M036, M037)
   * - proved equivalent
     - 2: M006 and M013, each by its proof in ``dv/mutants/eqy`` (M035 left the
       table when the timing changes rewrote its line)
   * - waived
     - 2: M021 (a product register overwritten before any read, whose
       equivalence proof left one partition undecided) and M031 (a parameter
       default that every instance overrides)

The last ``make mutants`` run (one simulation at a time, with the 26
unmutated baseline runs first) took 22 minutes of wall time and 1,023
CPU-seconds.

Simulator speed
---------------

A top-level run in the main simulator spent most of its time in the bound
checkers' concurrent assertions, and within them in their disable clauses,
not in the design or the testbench. The first table, taken while every
checker but the RAM checkers still had a disable clause, compares runs of the first 120,000 to 300,000 cycles of
``top_bw_1m4_3m`` (seed 1, the plusargs of ``make test-top_bw_1m4_3m`` with
``SIM_PLUSARGS=+max_cycles=N``) on copies of the tree from which a part was
left out. These copies were made by hand for the measurement and are not in
the project. Each pair of runs ran at the same time, because the machine was
shared with 25 to 45 other jobs and the CPU time of one run changed by up to
a third from one pair to the next, so only the figures within a pair compare.

.. list-table::
   :header-rows: 1
   :widths: 40 12 16 16 16

   * - Left out of the run
     - Cycles
     - CPU s, whole bench
     - CPU s, without it
     - Share of the run
   * - every checker list (``rtl/*/chk.f``)
     - 300,000
     - 98.8
     - 29.9
     - 70 %
   * - every assertion, checkers compiled
     - 150,000
     - 65.5
     - 23.7
     - 64 %
   * - cover statements of the checkers
     - 150,000
     - 76.5
     - 82.6
     - none
   * - the library checkers
     - 150,000
     - 118.5
     - 70.2
     - 41 %
   * - the front-end checkers
     - 150,000
     - 116.6
     - 56.8
     - 51 %
   * - the estimator checkers
     - 150,000
     - 109.0
     - 85.0
     - 22 %
   * - the FFT, scheduler, post-FFT, control and core checkers
     - 150,000
     - 86.4
     - 74.4
     - 14 %
   * - the FIFO checker (12 instances)
     - 120,000
     - 82.9
     - 73.0
     - 12 %
   * - the two-port RAM checker (81 instances)
     - 120,000
     - 81.9
     - 82.6
     - none
   * - the single-port RAM checker (40 instances)
     - 120,000
     - 70.7
     - 68.1
     - 4 %
   * - the CORDIC, divider, square-root, dB and synchronizer checkers
     - 120,000
     - 106.6
     - 95.1
     - 11 %
   * - the cover points module (``hoh_cover_points``), runs not paired
     - 300,000
     - 98.8
     - 90.3
     - under 10 %

The shares do not add up, and folding the 565 assertions of the RAM checkers
into 121 saved nothing. The RAM checkers were the only ones without a
disable clause, and every other assertion read ``disable iff (!rst_n)`` or a
wider condition. With the clause taken out of every checker and nothing else
changed, 120,000 cycles of ``top_bw_1m4_3m`` took 30.9 CPU-seconds against
57.4 in one pair, and with the clause turned into a term of the antecedent,
29.0 against 66.0 in another. Changes to one checker at a time could not
be told apart from the spread of the pairs. Leaving out the PSS peak list
checker (about 70 assertions in each of its two instances) saved 24 % in one
pair and 8 % in another, and folding its per-entry assertions into four
vector assertions saved 7 %.

The checkers therefore have no disable clause. The reset, and the clear
where the unit has one, is the first term of the antecedent, and a
consequent one cycle later also holds when that term has fallen:

.. code-block:: systemverilog

   assert property (@(posedge clk) rst_n && valid && !ready |=>
       !rst_n || (valid && $stable(data)));

A fixed delay (``##N``) became a delay line of the antecedent that the reset
or clear empties, and a repetition (``[*N]``) became a count of the cycles
since the last event, which the reset or clear sets to its idle value. The
two forms differ in one place. The clause reads the present value of its
condition and the gate reads the value sampled at the clock edge, like every
other operand, so an assertion is now off at the edge where reset or clear
ends, at which the clause still checked the values sampled during reset.
The PSS generator's checker also fails on a first beat inside a 64-beat
block at that beat, where the sequence failed at the end of the block.

The FIFO checker's ``$stable`` of the whole output word cost about a tenth
of a run before the clauses went (120,000 cycles, 75.7 CPU-seconds without
that assertion against 85.2 without another of the same checker, in one
pair), so the FIFO and estimator checkers compare a stalled word with its
registered copy in a continuous assignment, and the assertion reads the
one-bit result. The checkers' other ``$stable`` and ``$past`` terms on wide
words (loop command, record DMA write data, element stream, and those of the
testbench's interfaces) and the checkers that step a counter of every entry
each cycle were not measured once the clauses were gone.

The testbench itself is cheap. The framework alone ran at 166,000 to
185,000 cycles per second in the last table of this section, a few percent
of a top-level cycle, and formatting a check message took about 0.2
microseconds in a small bench, so the per-cycle and per-beat checks now
format theirs only on a failure.

Around the run pass, a top-level test pays a fixed cost, measured on
``top_bw_1m4_3m`` by the user and system time of each step.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Step
     - CPU s, before
     - CPU s, now
   * - compile-only pass ahead of each simulation
     - 0.3 to 0.6
     - none
   * - scenario pass
     - 3.2 to 3.8
     - 1.0 to 1.5
   * - compile of the run pass
     - 3.3
     - 3.3
   * - waveform generator
     - 4.1
     - 4.1
   * - model, each carrier
     - 3.5 to 3.7
     - 3.5 to 3.7
   * - truth table
     - 0.2
     - 0.2

The scenario pass compiles the bench without the design
(``dv/tb/tb_scanner_scenario.f``, ``dv/tb/tb_receiver_scenario.f``), which
draws the same scenario because the process that draws it keeps its place
in the bench. Both ways gave the same scenario file for every one of the
87 top-level runs of ``make test`` and ``make measure`` that have a scenario
pass, and the run pass still draws the scenario with the whole bench and
fails when it differs. A design that does not build is told apart
from a failing test by the simulator's status file, so the compile-only pass
is gone.

The next table gives the run pass of the two measured tests on the tree
before and after these changes, each pair of runs at the same time on the
machine shared with 25 to 30 other jobs. The whole target adds the scenario
pass, the waveform generator, the model and the truth table, which were
already made for the pair of ``top_bw_1m4_3m`` runs.

.. list-table::
   :header-rows: 1
   :widths: 26 12 14 14 14 20

   * - Test
     - Cycles
     - Run pass, CPU s
     - Cycles per CPU second
     - Whole target, CPU s
     - Make target
   * - ``top_bw_1m4_3m``, before
     - 1,441,304
     - 339.3
     - 4,250
     - run pass only
     - ``test-top_bw_1m4_3m``
   * - ``top_bw_1m4_3m``, after
     - 1,441,304
     - 322.1
     - 4,470
     - run pass only
     - ``test-top_bw_1m4_3m``
   * - ``top_rx_evm_qpsk_mrc_1m4``, before
     - 657,436
     - 201.0
     - 3,270
     - 217.3
     - ``test-top_rx_evm_qpsk_mrc_1m4``
   * - ``top_rx_evm_qpsk_mrc_1m4``, after
     - 657,436
     - 154.1
     - 4,270
     - 167.6
     - ``test-top_rx_evm_qpsk_mrc_1m4``

An earlier pair of ``top_bw_1m4_3m``, with the stalled words compared
inside the assertions, took 421.2 CPU-seconds for the run pass against
395.4 before, so that form was given up. These changes made the scanner
run about 5 % and the receiver run about 30 % faster a cycle. Both pairs
predate the removal of the disable clauses, which the end of this section
measures.

The comparison with Verilator below was measured on an earlier version of
the design, with the checkers' disable clauses, and has not been repeated. Every test runs in the main simulator
by default. Verilator runs the same top-level benches (``tb_scanner``, ``tb_receiver``) with their concurrent
assertions, 1.3 to 1.4 times as fast per CPU second over the first 300,000
cycles of a test, but only 5 to 10 % faster over the whole tests in the
second table. Its build of a bench takes about nine CPU-minutes and
serves every run of that bench in one ``make test``, which the top-level
runs at their present lengths do not win back. A unit testbench compiles in
a few seconds in the main simulator. ``TOP_SIMULATOR=verilator`` runs the
top-level benches in Verilator, ``SIMULATOR_<test>`` sets one test's
simulator, and ``SIMULATOR=verilator`` runs every test in Verilator. The two
simulators draw different scenarios from one seed, so a top-level test's
scenario and model files are made by the simulator that runs it, and the
build folder's scenario files must be removed when the simulator changes.
``top_load_spread``, ``top_soft_reset_load`` and ``top_rx_seeded`` fail on
the scenario that Verilator draws (``dv/known_issues.txt``), so they stay in
the main simulator under ``TOP_SIMULATOR=verilator``.

The table gives user and system CPU seconds of the first 300,000 cycles of
one scanner and one receiver test at seed 1, and the rate after the build,
on a machine loaded with 25 to 30 other jobs on 8 cores. The runs of each
pair in the two simulators ran at the same time. ``SIM_PLUSARGS`` puts the
watchdog limit ahead of the test's own, so the watchdog ends each run, and
``BUILD=build/main`` keeps the two simulators' scenario files apart. The
main simulator's compiled mode is not run by make and was measured by hand,
as ``tools/README.rst`` describes.

.. list-table::
   :header-rows: 1
   :widths: 18 20 12 14 36

   * - Test
     - Simulator
     - CPU seconds
     - Cycles per CPU second
     - Make target
   * - ``top_seeded_track``
     - main simulator
     - 66
     - 4,700
     - ``test-top_seeded_track BUILD=build/main
       SIM_PLUSARGS=+max_cycles=300000``
   * - ``top_seeded_track``
     - main simulator, compiled mode
     - 154
     - 1,950
     - none
   * - ``top_seeded_track``
     - Verilator
     - 50
     - 6,050
     - ``test-top_seeded_track TOP_SIMULATOR=verilator
       SIM_PLUSARGS=+max_cycles=300000``
   * - ``top_rx_smoke``
     - main simulator
     - 77
     - 4,000
     - ``test-top_rx_smoke BUILD=build/main
       SIM_PLUSARGS=+max_cycles=300000``
   * - ``top_rx_smoke``
     - main simulator, compiled mode
     - 145
     - 2,070
     - none
   * - ``top_rx_smoke``
     - Verilator
     - 53
     - 5,670
     - ``test-top_rx_smoke TOP_SIMULATOR=verilator
       SIM_PLUSARGS=+max_cycles=300000``

The second table gives CPU seconds of whole tests at their ``make test``
length, scenario pass included and build left out. The runs of a test in
the two simulators did not run at the same time.

.. list-table::
   :header-rows: 1
   :widths: 34 16 16 34

   * - Test
     - Main simulator
     - Verilator
     - Make target
   * - ``top_rx_evm_qpsk_mrc_1m4``
     - 129
     - 122
     - ``test-top_rx_evm_qpsk_mrc_1m4``, with ``BUILD=build/main``
       or ``TOP_SIMULATOR=verilator``
   * - ``top_rx_backpressure``
     - 169
     - 155
     - ``test-top_rx_backpressure``, as above
   * - ``top_disable_load``
     - 263
     - 240
     - ``test-top_disable_load``, as above

Fifteen top-level tests have passed in Verilator on its own scenarios, at
120 to 380 CPU seconds each: ``top_rx_backpressure``,
``top_rx_evm_64qam_mmse_20m``, ``top_rx_evm_qpsk_mrc_1m4``,
``top_rx_evm_sinr_15m``, ``top_rx_irq``, ``top_rx_tdd``, ``top_rx_reset``,
``top_rx_lost``, ``top_disable_load``, ``top_bw_1m4_3m``, ``top_bw_5m_10m``,
``top_bw_15m_20m``, ``top_offset_half``, ``top_gap_window`` and
``top_dma_error``. The other scanner and receiver tests have not been run
there.

Verilator evaluates the bound checkers' assertions at every clock in both
builds, and no single block of the design or the testbench dominates its
profile. It simulates in two states, so when the top-level benches run
there, the checkers' ``$isunknown`` assertions and the unknown read data of
the RAM macro models are exercised by the unit tests only.

The unit-level figures below are simulated cycles per second of wall time,
measured by the make targets named, with the vectors already written. The
FFT figures include the simulator's compile and the reading of the vector
files, and the FFT manual gives each run. The framework figures are for the
testbench alone, without the design.

.. list-table::
   :header-rows: 1
   :widths: 30 16 20 34

   * - Testbench
     - Simulator
     - Cycles per second
     - Make target
   * - FFT unit testbench
     - main simulator
     - 14,600 to 18,600
     - ``test-fft_sqnr``, ``test-fft_mixed``
   * - FFT unit testbench
     - Verilator
     - 48,000 to 81,000
     - ``test-fft_sqnr``, ``test-fft_mixed`` with ``SIMULATOR=verilator``
   * - Framework, no design
     - main simulator
     - 166,000 to 185,000
     - ``test-tb_framework_speed``
   * - Framework, no design
     - Verilator
     - 15,000 to 16,400
     - ``test-tb_framework_speed`` with ``SIMULATOR=verilator``

A 1.4 MHz acquisition trial of 25 ms is 8.4 million cycles, about 23
CPU-minutes in Verilator at 6,000 cycles per CPU second and 30 in the main
simulator. One seed per target therefore stays in ``make test``, and the full seeded sets
(eight acquisition trials, eight noise runs, 60 records after lock for the
timing and frequency targets, two frames of full load) run in parallel under
``make measure``, outside the per-landing test.

The last table gives whole runs of the two measured tests with the disable
clauses (before) and without them (after), each pair of runs at the same
time on the machine shared with other jobs. The run before is the run pass of
the same plusargs on a copy of the tree without the change, and the run
after is the make target. All four runs passed. The tree after also has the
job generator's narrowed visit record.

.. list-table::
   :header-rows: 1
   :widths: 30 12 14 14 30

   * - Test
     - Cycles
     - Run pass, CPU s
     - Cycles per CPU second
     - Make target
   * - ``top_bw_1m4_3m``, before
     - 1,441,304
     - 399.8
     - 3,600
     - run pass of ``test-top_bw_1m4_3m``
   * - ``top_bw_1m4_3m``, after
     - 1,441,304
     - 107.1
     - 13,460
     - ``test-top_bw_1m4_3m``
   * - ``top_rx_evm_qpsk_mrc_1m4``, before
     - 657,436
     - 113.5
     - 5,790
     - run pass of ``test-top_rx_evm_qpsk_mrc_1m4``
   * - ``top_rx_evm_qpsk_mrc_1m4``, after
     - 657,436
     - 63.6
     - 10,340
     - ``test-top_rx_evm_qpsk_mrc_1m4``

Without the disable clauses a cycle of the scanner run ``top_bw_1m4_3m``
costs 73 % fewer CPU-seconds, and a cycle of the receiver run
``top_rx_evm_qpsk_mrc_1m4`` 44 % fewer.
