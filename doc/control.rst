Control
=======

The control group keeps the cell table, runs the confirmation of new cells,
assembles and releases the slot records, writes them to the host ring and
holds the register block and the interrupt. The register map, the record
layout and the ring protocol are those of the interface manual. This manual
describes how the units implement them and the timing seen at their ports.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``hoh_cell_ctrl``
     - Wrapper of the four cell units below, the initial load of the loops and
       the cell view given to the scheduler.
   * - ``hoh_cell_table``
     - Entries, generations and the command pipeline.
   * - ``hoh_cell_load``
     - Frame of the initial load and the load port to the loops.
   * - ``hoh_peak_match``
     - Peak lists, PSS positions of the entries in use and FREE to CONFIRM.
   * - ``hoh_confirm_seq``
     - Confirmation windows, rotator settings and the confirmation outcome.
   * - ``hoh_record_asm``
     - Record assembly and release.
   * - ``hoh_record_slots``
     - Slot schedule of every tracked entry, inside ``hoh_record_asm``.
   * - ``hoh_report_dma``
     - Record queue, ring and snapshot bursts on the AXI4 master.
   * - ``hoh_regs``
     - AXI4-Lite slave, access engine, table windows.
   * - ``hoh_regs_global``, ``hoh_regs_carrier``, ``hoh_regs_cells``
     - Global registers with the ring, snapshot and interrupt settings,
       carrier registers, cell registers.
   * - ``hoh_irq``
     - Raw status, enables and the interrupt level.
   * - ``hoh_scheduler_link``
     - Backoff limited by bandwidth, serving flag cleared outside TRACK, drops
       by carrier, and the loop-command port shared by the cell control and
       the loops.
   * - ``hoh_measure_link``
     - Serving cell SINR from the record stream, SSS smoothing of the
       requested carrier, pilot table and snapshot requests in table indices.

Types shared by these modules are in ``hoh_ctrl_pkg``, and the window offsets
of the confirmation in ``hoh_confirm_pkg``. A cell number is
``8 * carrier + entry`` at every port, and the tables inside the units are
indexed densely (``NUM_ENTRIES`` entries per carrier).

Cell table
----------

Every entry holds its state, a 4-bit generation, its lock state, the root of
its PSS, the identity, prefix, duplex, downlink mask, frame start with
fraction, the total frequency offset and the integer offset (IFO). The
generation advances when the entry is freed and when its carrier stops
(``ENABLE`` cleared or ``SOFT_RESET`` set), which frees every entry of the
carrier once.

Command pipeline
~~~~~~~~~~~~~~~~

All changes of an entry pass one pipeline of two stages. The first stage
registers one operation per cycle, chosen in this order:

1. internal requests (pending timeout, TRACK to LOST, LOST to TRACK), lowest
   entry first
2. the hardware port (FREE to CONFIRM from the peak lists, CONFIRM to PENDING
   or FREE from the confirmation)
3. the firmware command from ``CELL_CMD``

The second stage checks the operation against the live table and applies it in
the same cycle, so two operations on one entry in successive cycles always see
each other. A firmware command is held back while a hardware request is
offered, so a hardware transition that reaches the pipeline in the cycle of a
command is applied first and the command one cycle later, as the interface
manual requires. Firmware checks run in the order carrier stopped, generation,
state, identity. An identity is held by an entry in PENDING, TRACK or LOST. An
entry in CONFIRM holds none yet.

A hardware operation whose generation no longer matches is discarded. The
outcome (``CELL_CMD_STATUS``) and the counter events are registered one cycle
after the apply, and the B response of the ``CELL_CMD`` write follows them.

Transitions
~~~~~~~~~~~

The pending timeout counts frame wraps of the carrier while the entry is
PENDING and raises its request at the wrap that reaches ``PENDING_TIMEOUT``.
Results of the loops (``track_*``) write the frame start, fraction, frequency
and lock of a TRACK or LOST entry of the same generation. A lock of LOST
requests TRACK to LOST, and a lock of LOCKED on a LOST entry requests LOST to
TRACK. Table-ready sets a load request, and the entry's fraction, frequency,
IFO and the rotator word of its fractional offset are offered to the loops on
the load port until accepted, with the start of the frame that holds the first
slot the scheduler will measure. A shared unit (``hoh_cell_load``, one request
at a time, lowest entry first) forms that frame from the entry's frame start
and a mark one slot after the carrier index. When the entry names a frame start
after the mark, the first frame start after the mark is loaded. Otherwise the
frame around the mark is loaded, and the scheduler skips its slots that have
already passed. The frame after it is loaded instead when the mark lies past
the end of the last downlink slot of the entry's ``DL_MASK`` (interface
manual), because the scheduler makes no window in a masked subframe and the
first measured slot would then lie in the next frame, which the loops would
name one frame early. The mark keeps a load made in that last downlink slot
from starting a frame whose downlink slots have all passed. A request of an
entry that is freed or whose carrier stops before the load is accepted is
withdrawn.

Rotator words are formed from a frequency f in 1/65,536 subcarrier as
f * 2^16 / N by a shift for the power-of-two sizes and as
floor(f * 43,691 / 1,024) at 1536 points, which is within 8 ppm of 2^16/1536.
Every word removes the offset it is formed for, as the loops' words do, so it
is formed from the negated frequency. The load word takes IFO 65,536 less the
frequency, and the confirmation words take -h 32,768 and -FFO.

Confirmation
------------

Peak lists
~~~~~~~~~~

Each list is held until it has been walked, one peak at a time. The position
of a peak is its index modulo 5 ms (75 N native samples), found by 36 restoring
steps of two cycles each. Every entry in use keeps the same position of its
PSS: for an entry taken by a peak, that of the peak, and for a seeded entry,
that of frame start plus the PSS offset in its frame (6.5 N for FDD, 17.75 N
for TDD extended prefix, 2204 N/128 for TDD normal prefix). A peak matches an
entry that is not FREE, has the same root and lies within two search samples
(2 N/128 native samples) of it modulo 5 ms. An unmatched peak takes the lowest
free entry (never entry 0 of the receiver) while fewer than ``CONFIRM_MAX``
entries have been taken from the list. An entry seeded by firmware while a
peak is walked gets its position before the peak is compared, also when the
seed lands while the walk waits to take the peak. A position is found from
the frame start and generation of one cycle and is kept under that generation,
so an entry dropped and seeded again while its position is found gets the
position of its new seed in a second walk. A list that arrives while
the previous list of the carrier is walked is dropped. The walk of a list
takes at most about 2,500 cycles and lists come a search cycle apart, so this
happens only when firmware restarts the search during a walk.

The list is walked best first, except for peaks on the delay-Doppler ridge of
a cell already held. A strong cell gives ridge peaks of its own root within
128 search positions and often within 6 dB of it (search manual, Peak list),
which rank above a cell 9 dB weaker on another root at the same timing and
would otherwise take every confirmation of every list. An unmatched peak that
lies within N native samples of an entry of its root modulo 5 ms, an entry
taken earlier in the same walk included, is therefore passed over on the
first walk. When the first walk has passed over such a peak and has taken
fewer than ``CONFIRM_MAX`` entries, the list is walked once more, and every
unmatched peak can then take an entry in list order. A true second cell of
the same root within N samples of a held one is thereby confirmed only after
the other candidates of its list.

One pair is exempt from this rule. A Zadoff-Chu sequence moved by k
subcarriers matches the same sequence delayed by (u k mod 63) 128/63 search
samples, so a cell also peaks 2k hypotheses from its own, 10 or 27 search
positions away for k = 2. Each 32-sample segment of the search loses more at a
larger hypothesis (about 2 dB more at 1.5 subcarriers than at 0.5), so for a
cell more than about one subcarrier off, its alias nearer zero can lead the
list with the cell's own peak next. A peak is therefore not passed over for an
entry taken earlier in the same walk when its hypothesis lies an even number
of at least four steps from that entry's and farther from zero. Each entry
keeps the hypothesis of the peak that took it until the next walk starts. The
ridge one subcarrier away and the ridge of an entry held before the list are
passed over as before. The exemption can spend a confirmation on the alias of
a strong cell near zero offset, which then ends in a rejection or, at low
SINR, in a wrong identity.

Windows
~~~~~~~

An entry in CONFIRM moves through these phases. One engine serves one step of
one entry at a time (a plan, a rotator setting, one job or the report) and
takes the entries that want it in turn, starting after the last one served.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Phase
     - Action
   * - plan CP
     - s = p - (4 + K) S - 5N/16, where p is the peak index, K is
       ``CP_SYMBOLS`` at the plan (kept for the whole average) and
       S = N + N 9/128, moved on by 5 ms until s lies more than 64 samples
       ahead of the index. The plan waits for one of the CP correlator's two
       averaging contexts (see Grants between the carriers).
   * - rotator
     - Loop command for the entry with the word that removes the hypothesis
       frequency (h / 2 subcarrier), effective from s.
   * - CP jobs
     - K ``JOB_CP`` windows at s + j S, j = 0 to K - 1, on antenna 0, with j in
       ``symbol`` and K in ``slot``, each offered while
       ``ctrl_confirm_room_i`` covers every job of the phase not yet offered.
   * - CP result
     - epsilon = h 32,768 + residual of the chosen prefix,
       IFO = floor((epsilon + 32,768) / 65,536),
       FFO = epsilon - 65,536 IFO. The windows are placed by the PSS estimate
       T + 5 (N + L), with T the timing of the prefix the correlator chose
       (``timing[CP_NORMAL_TDD]`` or ``timing[CP_EXTENDED]``) and L that
       prefix. The shift of every average's own PSS estimate (see Frame
       start) from this one is kept for the report. A result with
       ``valid`` = 0 goes to the report as a rejection.
   * - plan FD
     - q = PSS estimate + 5 ms, moved on by 5 ms until q - 15N/4 lies more
       than 64 samples ahead of the index. At most ``CONFIRM_MAX`` entries of
       a carrier are between this phase and the SSS result.
   * - rotator
     - Loop command with the word that removes FFO, effective from
       q - 15N/4.
   * - FD jobs
     - With room for all 2P + 2 jobs of P allowed positions and once the
       earliest allowed SSS window is captured, a detection request to the
       SSS detector (root, IFO, position mask). After it is taken,
       ``JOB_SSS`` windows earliest first, both antennas, then ``JOB_PSS`` at
       q, all with the IFO, each offered while the room covers every job not
       yet offered. When the request can be made only after that window's
       start has fallen more than 4,096 - 64 samples behind the index, the
       plan is made again from q + 5 ms, so that no window is queued whose
       samples the capture store is about to overwrite.
   * - report
     - PENDING request with identity 3 N1 + root, prefix, duplex, the
       carrier's ``DL_MASK`` for TDD (``0x3FF`` for FDD), frame start
       q + shift - (PSS offset in the frame) - (half-frame ? 5 ms : 0), with
       the shift of the average that matches the detected prefix and duplex,
       and frequency 65,536 IFO(SSS) + FFO + d, with d that average's residual
       less the chosen prefix's, modulo one subcarrier, when the SSS result is
       valid and its confidence reaches ``SSS_THRESHOLD``. Otherwise a FREE
       request.

The reset ``CP_SYMBOLS`` is 8. With four symbols the average of a 1.4 MHz
extended-prefix cell at 10 dB can peak two samples from the cell's timing and
put the frame start more than one sample off (``cp_frame_start_k4``). The
average ends five symbols before the PSS whatever K is, so a placed
confirmation takes no longer with eight symbols. Its first window lies four
symbols (about 0.29 ms) earlier than with four, so a list that arrives within
those four symbols of the first window is placed one occurrence later, which
happens for about 6 % of PSS positions. The CP windows of a TDD cell stay
inside subframe 0, which is always downlink, for K up to 11.

Frame start
~~~~~~~~~~~

The prefix rule of the CP correlator can take a normal-prefix cell for
extended, and the normal-prefix timing depends on where the slot starts fall,
which differs between FDD and TDD. The frame start is therefore taken from the
average that the detected prefix and duplex name, with the PSS estimate

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Detected
     - Average
     - PSS estimate
   * - FDD, normal prefix
     - ``CP_NORMAL_FDD``
     - T + 5 (N + 9N/128)
   * - TDD, normal prefix
     - ``CP_NORMAL_TDD``
     - T + 5 (N + 9N/128) + N/128
   * - extended prefix
     - ``CP_EXTENDED``
     - T + 5 (N + N/4)

The extra step for TDD is the longer prefix of symbol 0 of slot 2, which lies
between the last CP symbol and the PSS. The fractional offset is corrected to
the same average's residual, because a prefix the cell does not use reads the
phase over a window that holds mostly uncorrelated samples (0.024 subcarrier
off on one occurrence of the 1.4 MHz smoke-test cell, against 0.001 with the
FDD-aligned normal average), and the loops' first slots would otherwise start with that
error. Each shift is formed on the low 12 bits
at the CP result. Every estimate lies in the correlator's kept range, so a
shift is below N/4 + N/128 in magnitude and 12 signed bits hold it exactly.
The windows stay where the rule's prefix placed them, so the PSS and SSS
windows share one timing error. Both channel estimates remove its phase ramp,
the joint one (``SSS_CFG.SMOOTH``) up to N/21 samples (SSS detector manual,
Channel estimate), which covers the error of the CP average but not the N/8
of a window placed by the wrong prefix (known issues).

The SSS windows start 15N/4, 412N/128, 5N/4 and 137N/128 before q for TDD
extended, TDD normal, FDD extended and FDD normal prefix. ``DUPLEX_HINT`` and
``PREFIX_HINT`` remove positions. Job deadlines are left to the scheduler
(``deadline`` is all ones, ``ready_time`` zero).

A confirmation that has not reached its report by the fourth frame wrap of
its carrier after it entered CONFIRM is reported as a rejection. A job dropped
by the scheduler, a CP average that lost its context or a detection that
never received its windows therefore ends within 40 ms, and the rejection
frees the CP context and the detector through the generation.

Grants between the carriers
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The CP correlator's two averaging contexts and the SSS detector serve both
carriers. While another carrier is active, a carrier holds at most one CP
context, so neither carrier waits for the other's averages. A carrier alone
may hold both. A plan that finds no context waits, and its carrier then waits
at most until one of its own averages ends, which is placed on the first PSS
occurrence after its plan.

The detector runs one detection at a time and is held from the request to its
result. The request is therefore made only when the entry's earliest allowed
SSS window is captured, so that a detection holds the detector for the span of
its own windows (at most 15N/4 samples) and the sweep, and never while another
entry's windows pass. Requests are served in the order in which the engine
reaches the entries. An entry whose windows move to the next occurrence while
the detector's last grant went to the other carrier is owed the next grant.
From six symbols before the owed entry's earliest possible window (15N/4
before its q) until it is served or leaves the FD phases, the other carrier
makes no request. A detection started earlier ends before those windows, so
the owed entry finds the detector free, and a carrier loses at most one PSS
occurrence to the other.

The checker ``hoh_confirm_seq_chk`` asserts the CP grant rule at every plan, a
wait of at most 7 ms for a CP context by a carrier that holds none, and a wait
of at most 11 ms (two occurrences and a window span) from the time a carrier
has an entry in the FD phases that has not been granted the detector to the
next grant to that carrier.

A job is offered only once the carrier index has reached its window start plus
its span (N, or 5N/2 for ``JOB_CP``), and until then the engine turns to other
entries. The scheduler holds a confirmation job in one register until its
window is captured, so a job offered earlier would stop the engine and every
other confirmation behind it. Two confirmations started from one list (a cell
and an ambiguity peak of it, for example) therefore place their windows on the
same PSS occurrences.

Records
-------

Slot schedule
~~~~~~~~~~~~~

When an entry enters TRACK (or LOST) the assembler takes the carrier index of
that cycle as the command index. The entry's records start with the first slot
whose ``last_index`` is at or after the command index, which is the first slot
whose last reference window is not yet complete at the command, and no later
slot is skipped. The scheduler measures no slot before that one, so every
measurement has a record. It takes the entry's timing after the command and
starts with a slot whose last reference window is not yet complete at that
time (scheduler manual). The slot it can be made to measure late, the last
downlink slot of the loaded frame, ends more than half a slot after the
command, because the cell load marks its frame one slot ahead of the index.

A shared unit reduces the entry's frame start to the base of the frame around
the command index (33 restoring steps of two cycles on a 52-bit value, a
negative distance taking 2^32 frames added first). Three stages then count the
slots of that frame that end before the command index. The offset o of the
command index from the base is below one frame, so it is formed on 19 bits, and
slot s counts when o - (start + N - 1 - backoff) exceeds s N 15/2. The count is
the first slot, where 20 stands for slot 0 of the next frame. The entry then
keeps a frame base, the next slot and the target, the ``last_index`` of that
slot:

    target = base + slot N 15/2 + start + N - 1 - backoff

with start = 558 N/128 (symbol 4, normal prefix) or 4N (symbol 3, extended
prefix) and the effective backoff of the carrier. Targets are recomputed by a
five-stage pipeline after every slot and after every loop result, which moves
the base of the next slot to the loop's frame start.

At every tick each armed entry compares the tick's index with its target, the
48-bit difference split over two cycles. A target reached exactly releases the
slot. The release cycle is the tick cycle plus D\ :sub:`bw` less ``ASM_LEAD`` =
8, and the record leaves the assembler exactly ``ASM_LEAD`` cycles after it is
selected.

A target can be found passed, most often the first one when the command comes
less than about 80 cycles before its ``last_index`` (longer when several entries
are armed at once). Its slot is released three cycles after the compare, and
its release cycle is moved back by the cycles from the tick of its
``last_index`` to that release, so that it is the release cycle of an exact
find. For a distance of d samples these are d P, with P cycles a sample, and
at 15 MHz 15 d less the 14-cycle periods among the last d, counted from the
position of the latest 14-cycle period that the unit has seen. The distance
must be below 256 samples, which ``hoh_record_slots_chk`` asserts.

Assembly
~~~~~~~~

Measurements (``meas_i``), loop results and deadline drops are held per entry
with their slot and generation and used when they match the released slot.
Entries due in one cycle form a batch and are assembled in ascending cell
order, one per cycle. A later due cycle waits for the batch. A pending release
whose entry's generation has changed is left out of the due set, the batch and
the waiting set in the first cycle the table shows the new generation, and is
cleared in the next, so a dropped entry takes no selection cycle and the rest
of its batch moves up. The fields are filled as follows.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Field
     - Source
   * - ``INVALID``, ``DEADLINE``
     - Measurement flag, a drop of the slot from the scheduler.
   * - ``NO_MEAS``
     - No measurement, an invalid or dropped window, a deadline drop, a
       measurement without a first path (``meas_i.timing_valid`` low), or a
       loop result with ``EARLIER_SET`` whose measurement the loops did not
       use (its ``TIMING_VALID`` low).
   * - ``EARLIER_SET``
     - The loop result's flag.
   * - frame start, fraction, frequency, word, lock, errors
     - The loop result of the slot. Without it the frame of the schedule,
       the entry's fraction and frequency, the coasting word and the entry's
       lock, HOLDOVER for a locked entry.
   * - ``TIMING_VALID``, ``FREQ_VALID``
     - The loop result's flags, cleared with ``NO_MEAS``.
   * - PPS fields
     - The later of the two captures whose index is at or before the frame
       start, by the sign of the 48-bit difference. The count of the earlier
       capture is the latest count less one.
   * - ``seq_number``
     - The block counter in the release cycle.

The coasting word of an entry is the word of its latest loop result. Until
the first result of the entry's current generation it is the word offered on
the load port (``ctrl_load_freq_word_o``), which the assembler takes while the
load is offered. Loop results and loads of an older generation are ignored, so
a new occupant never reports the word of the entry it replaced.

A record already selected when the drop is applied stays in the assembly
pipeline. In the release cycle the record is discarded when its entry's
generation has changed or its carrier has stopped, and that cycle passes with
no record. A drop applied in the release cycle itself does not discard it.

Report DMA
----------

A released record goes straight to the master when the queue is empty and the
master is idle in the sense of the interface manual, so ``m_axi_awvalid``
rises in the release cycle. A record released while the queue is empty but
the master is busy or settling waits in a hold register, which the master takes
as soon as it is idle, because the RAM queue delivers its first word three
cycles after the write. Any other record enters the queue (``hoh_fifo``, RAM
based), which holds 31 records beside a full hold register and 32 otherwise,
and a record that finds it full is counted in ``RING_QUEUE_DROPS``. The master takes one record
at a time and applies the ring rules of the interface manual. It issues AW
first and the W beats only after the AW handshake, and starts nothing before
the B handshake of the previous burst (``bready`` as the interface manual
gives). After every burst
the master waits three cycles while the next burst address (base + 64 wr,
added in two halves) settles.

A record marked by the assembler as carrying a snapshot is followed by 17
bursts at ``SNAP_ADDR``. Their data is the 136-beat image streamed by the
channel estimator, in which beats 0 and 1 are replaced by the header words
taken from the record. A snapshot whose bursts cannot start is drained from
the stream and cancelled.

Registers
---------

The slave holds one address and one data word for writes and one address for
reads, and performs one access per cycle, the write first. A register read
answers two cycles after its AR handshake, a write two cycles after its later
handshake. A ``CELL_CMD`` write answers after the command's status is written,
four cycles after the access when no hardware request is waiting.

``CP_CFG`` is not shadowed and reaches the CP correlator as written
(``regs_cp_rho_o``, ``regs_cp_prefix_bias_o``). ``SSS_CFG.SMOOTH`` has a
written and an active copy like the other RW/S fields, and the active copy of
every carrier is given on ``regs_sss_smooth_o``. It is kept out of
``regs_shadow_o`` so that the 16 shadowed words keep their 4-bit index.

An access to the SSS tables is offered to the detector with valid and ready
and answered by its done pulse. An access to a pilot table is a one-cycle
request to the channel estimator, and a read is answered by its read valid. A
table that has not answered 12 cycles after the access gets SLVERR with read
data zero.

Latencies
---------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Path
     - Cycles
   * - Tick of ``last_index`` to record valid at the DMA
     - D\ :sub:`bw` exactly
   * - Record valid to ``m_axi_awvalid`` (queue empty, master idle)
     - 0
   * - B handshake to the next AW of a waiting record
     - 4
   * - AR handshake to ``s_axil_rvalid`` (registers)
     - 2
   * - Last of AW and W handshake to ``s_axil_bvalid`` (registers)
     - 2
   * - Hardware or firmware request to the table change
     - 2
   * - Event to ``IRQ_RAW`` and ``irq_o``
     - 1

Ports
-----

Port names follow the units they connect to at the core. Widths are those of
``hoh_pkg`` and ``hoh_ctrl_pkg``.

.. list-table:: ``hoh_cell_ctrl``
   :header-rows: 1
   :widths: 34 8 58

   * - Ports
     - Dir
     - Function
   * - ``carrier_active_i``, ``carrier_bw_i``, ``regs_shadow_i``
     - in
     - Carrier state and the active copies of the shadowed registers.
   * - ``timebase_tick_i``, ``timebase_index_i``, ``timebase_frame_wrap_i``,
       ``timebase_pps_*``
     - in
     - Time base of every carrier.
   * - ``regs_cmd_*``, ``table_cmd_*``
     - in, out
     - Firmware command with valid and ready, its status one cycle after the
       apply.
   * - ``search_ctrl_peaks_*``
     - in
     - Peak lists.
   * - ``ctrl_job_*``, ``ctrl_confirm_room_i``, ``ctrl_loop_cmd_*``,
       ``ctrl_cell_cfg_o``, ``sched_drop_*``
     - out, in
     - Confirmation jobs and rotator settings to the scheduler, the cell view,
       deadline drops.
   * - ``ctrl_sss_req_*``, ``sss_req_ready_i``
     - out, in
     - Detection request.
   * - ``cp_result_*``, ``sss_result_*``
     - in
     - Confirmation results.
   * - ``meas_valid_i``, ``meas_i``, ``track_*``
     - in
     - Accepted measurements and loop results.
   * - ``ctrl_load_*``, ``load_ready_i``
     - out, in
     - Initial load of a tracked entry into the loops.
   * - ``chest_snap_capture_*``
     - in
     - Slot of a captured snapshot.
   * - ``asm_dma_rec_*``, ``asm_regs_seq_next_o``
     - out
     - Released records and ``SEQ_NEXT``.
   * - ``table_entries_o``, ``table_freed_o``, ``table_irq_*``, counter events
     - out
     - Table view, frees and events for the registers.

.. list-table:: ``hoh_regs``
   :header-rows: 1
   :widths: 34 8 58

   * - Ports
     - Dir
     - Function
   * - ``s_axil_*``, ``irq_o``
     - in, out
     - AXI4-Lite slave and interrupt.
   * - ``regs_enable_o``, ``regs_soft_reset_o``, ``regs_active_o``,
       ``regs_bw_o``, ``regs_preload_o``, ``regs_shadow_o``
     - out
     - Carrier control and settings.
   * - ``regs_sss_smooth_o``
     - out
     - Active ``SSS_CFG.SMOOTH`` of every carrier, for the SSS detector.
   * - ``regs_cp_rho_o``, ``regs_cp_prefix_bias_o``
     - out
     - ``CP_CFG.RHO`` and ``CP_CFG.PREFIX_BIAS``, for the CP correlator.
   * - ``timebase_*``, ``search_*``, ``ingress_counts_i``, ``sched_*``,
       ``pssgen_replica_ready_i``, ``eq_drop_i``
     - in
     - Status, counters and events.
   * - ``table_*``, ``regs_cmd_*``
     - in, out
     - Cell table view and the command port.
   * - ``regs_sss_tbl_*``, ``sss_regs_tbl_*``, ``regs_pilot_*``,
       ``chest_regs_pilot_*``
     - out, in
     - Table windows.
   * - ``regs_dma_*``, ``dma_*``, ``asm_*``, ``regs_snap_*``
     - out, in
     - Ring and snapshot settings, DMA status and events.

.. list-table:: ``hoh_report_dma``
   :header-rows: 1
   :widths: 34 8 58

   * - Ports
     - Dir
     - Function
   * - ``asm_dma_rec_valid_i``, ``asm_dma_rec_i``
     - in
     - Released records, no ready.
   * - ``regs_dma_cfg_i``, ``regs_dma_start_i``, ``regs_dma_clear_i``
     - in
     - Ring settings, ``ENABLE`` rising and ``RING_CLEAR``.
   * - ``dma_regs_*``, ``dma_irq_*``, ``dma_snap_*``
     - out
     - Ring status, drop counters and events.
   * - ``chest_dma_snap_valid_i``, ``chest_dma_snap_ready_o``,
       ``chest_dma_snap_data_i``
     - in, out
     - Snapshot image, 136 beats of 64 bits.
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - out, in
     - AXI4 master write channels.

Checkers
--------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Checker
     - Properties
   * - ``hoh_regs_chk``
     - Ready low in reset, B and R held stable until taken, at most two
       writes and two reads in flight with one response each, one access per
       cycle, zero read data on a read error, and a read sent to a table
       exactly when it has no error in a table region.
   * - ``hoh_report_dma_chk``
     - AW and W held stable until ready, burst shape and alignment, nothing in
       reset, one burst outstanding, W after AW, ``wlast`` on beat 7,
       ``RING_WR`` moving only by one on an OKAY, no record burst into a full
       ring.
   * - ``hoh_cell_table_chk``
     - At most one entry changed per cycle, firmware held while hardware is
       offered, generation moving only to FREE.
   * - ``hoh_confirm_seq_chk``
     - CP contexts granted by the rule of Grants between the carriers, the
       waits of each carrier for a CP context and for the detector within
       their bounds.
   * - ``hoh_record_slots_chk``
     - Exact slot end found two cycles after its tick.
   * - ``hoh_record_asm_chk``
     - Release cycle set D\ :sub:`bw` after the tick of every slot end found,
       fixed assembly latency.
   * - ``hoh_irq_chk``
     - Every event recorded, absent sources never set, the level output.
   * - ``hoh_scheduler_link_chk``
     - Each accepted loop command taken by exactly one source and equal to
       its offer, and after a refused offer with both sources waiting, the
       other source offered next.

Verification
------------

One testbench, ``tb_ctrl``, connects the register block, the cell control and
the report DMA as the core does and drives every other unit's side. Its
expected values come from a register map model, a ring model and the window
and record formulas written from the interface manual and this manual. Every
test also runs in Verilator with assertions.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Target
     - Checks
   * - ``test-ctrl_regs``
     - Reset value, read-back and access type of every register, ranges,
       strobes, absent addresses, table windows, a read and a write in one
       cycle, an access in the first cycle after reset.
   * - ``test-ctrl_shadow``
     - Shadows following while stopped, loaded at the wrap, a write in the wrap
       cycle, the other carrier's wrap, also for ``SSS_CFG.SMOOTH`` at its
       port. ``CP_CFG`` reaching its ports without a wrap.
   * - ``test-ctrl_irq``
     - W1C, enables, two events in one cycle, event and clear in one cycle.
   * - ``test-ctrl_cmd_meet``
     - Command rules and meetings with a timeout and TRACK to LOST in the same
       cycle, simultaneous timeouts, soft reset.
   * - ``test-ctrl_drop_meet``
     - A drop meeting a PENDING timeout of its entry: entry free, generation
       advanced once, drop rejected on generation.
   * - ``test-ctrl_pending_timeout``
     - Timeout after the programmed wraps, none after table-ready.
   * - ``test-ctrl_confirm_flow``
     - Every confirmation window, offered only once captured, rotator words
       against the reference model's formula, IFO split and outcome at 20, 15
       and 10 MHz, pass and rejection, a negative fractional offset, and the
       frame start from the average of the detected prefix and duplex with
       the rule choosing either prefix (TDD and FDD normal, FDD extended).
   * - ``test-ctrl_dr6_pending_match``
     - Peaks of the next search cycle against a confirmed PENDING entry, a
       seeded PENDING and a TRACK entry. A peak three search samples from the
       PENDING entry is confirmed after the peak of another position listed
       below it.
   * - ``test-ctrl_confirm_order``
     - A strong root-0 cell with two ridge peaks within 6 dB and a cell 9 dB
       weaker on root 1 at the same timing, listed last: the weaker cell takes
       a confirmation ahead of the ridge when the strong cell is taken from the
       same list and when it is tracked, and a root-0 peak 300 search positions
       away keeps its place in the list. Each entry is checked against the
       testbench's model of the walk by its root and its CP rotator command.
   * - ``test-ctrl_confirm_sectors``
     - The first two peak lists of the reference model's search of three
       time-aligned sectors at 1.4 MHz, ridge peaks included. The first list
       confirms roots 0 and 2, and the second, arriving while both are in
       CONFIRM, gives the root-1 sector (sixth in the list) the next entry.
   * - ``test-ctrl_confirm_alias``
     - The reference model's first list for a 1.4 MHz cell at 0 dB and +1.53
       subcarriers, led by its alias at hypothesis -1 with the cell's own
       peak (hypothesis +3, 27 search positions away) next: the own peak takes
       the second entry. With the two swapped, the alias stays a ridge peak
       and a noise peak of root 2 takes the second entry.
   * - ``test-ctrl_seed_during_walk``
     - A firmware seed landing at each of 64 cycles after a one-peak list,
       while the walk steps, compares and waits to take the peak: the seeded
       entry gets its position and the peak is confirmed every time.
   * - ``test-ctrl_reseed_walk``
     - An entry seeded, then dropped and seeded again at another timing 0 to
       15 cycles later, while the walk finds its first position: a peak at
       the position of the second seed takes no entry every time.
   * - ``test-ctrl_dr8_confirm_room``
     - CP and FD jobs held until the room covers all of them, also when their
       windows are captured, FD windows moved to the next occurrence when
       room comes only after the earliest SSS window is half the store old,
       at most two confirmations per list.
   * - ``test-ctrl_record_20m``, ``_1m4``, ``_15m``
     - Release exactly D\ :sub:`bw` after the tick, ascending order in one
       cycle, first slot after table-ready, last index, slots in sequence,
       measured and unmeasured fields, coasting word before and after the
       first loop result and after a new occupant, PPS selection.
   * - ``test-ctrl_record_first``
     - Table-ready placed 4 to 12 samples before the ``last_index`` of slots
       0 to 19 at 1.4, 20 and 15 MHz, the first of each bandwidth across the
       index wrap: the first record is of that slot, at exactly D\ :sub:`bw`
       after its tick, with the slot's measurement. At least one first slot is
       found passed at its tick.
   * - ``test-ctrl_drop_group``
     - Entries 0 to 3 on one timing at 20 MHz, their records of a slot due in
       one cycle. Each record's release cycle for the whole group, with entry
       0 dropped between the tick and the hand-out of the first release cycle,
       and with entry 1 dropped inside the 8-cycle lead, against the rule of
       the interface manual.
   * - ``test-ctrl_record_borrow``
     - The same at 20 MHz with the frame base 5,000 samples below a multiple
       of 2\ :sup:`24` and the index above it, so that the split subtractions
       of the frame base and the targets borrow and carry across the halves.
   * - ``test-ctrl_ring_backpressure``, ``_full``, ``_error``
     - Random AW, W and B backpressure, full ring and queue drops, error
       stop, clear and disable.
   * - ``test-ctrl_ring_settle``
     - A record released 0 to 6 cycles after the previous B raises
       ``m_axi_awvalid`` at b + 4 or in its release cycle, whichever is later.
   * - ``test-ctrl_snapshot``
     - 17 bursts after the snapshot's record and before the next record.
   * - ``test-ctrl_reset_traffic``
     - Reset during a burst, an access in the first cycle after it.
   * - ``test-ctrl_confirm_pair``
     - Two confirmations of one list with a detector that takes one request
       at a time: the FD windows of the entry being detected are all offered,
       the other entry follows after the result, and both reach PENDING.
   * - ``test-ctrl_confirm_carriers``
     - Both carriers confirming at 1.4 MHz, each with a cell and a rejected
       peak 10 samples earlier, carrier 1's PSS 685 samples ahead of carrier
       0's, with a CP correlator and a one-request detector answering after
       fixed delays: each carrier's cell takes a CP context on the list's first
       occurrence, both cells reach PENDING with the expected frame start,
       each is detected on the first PSS occurrence whose windows lie ahead
       of its CP result, and both rejected peaks end in FREE.
   * - ``test-ctrl_confirm_owed``
     - Both carriers at 20 MHz, carrier 1's PSS 0.1 ms after carrier 0's:
       carrier 1's cell, refused while carrier 0's cell is detected, moves one
       occurrence and is detected there ahead of carrier 0's second cell,
       whose windows come first, and that cell on the occurrence after.
       Without the hold-off the checker's detector wait bound fails.
   * - ``test-ctrl_cp_symbols``
     - ``CP_SYMBOLS`` changed from 8 to 4 at a frame wrap inside an average:
       the average keeps eight jobs with K = 8, the next plan places four with
       K = 4.
   * - ``test-ctrl_confirm_expiry``
     - Two confirmations on each carrier with no results: two CP averages at
       a time, a CP result with ``valid`` = 0 rejects its entry and lets a
       third average start, the rest end in FREE at the fourth frame wrap
       and not before.
   * - ``test-ctrl_load_frame``
     - Frame loaded for named frame starts long past, within the next slot,
       later in the frame, several frames ahead and in slot 19 of the frame in
       progress.
   * - ``test-ctrl_load_frame_tdd``
     - The same with downlink masks: the frame in progress while the mark
       lies before the end of the last downlink slot (slots 9 and 11 with
       subframes 0 and 5, slot 18 with subframes 0, 4, 5 and 9, slot 3 with
       subframe 1 alone, slot 19 with an empty mask), the next frame once it
       lies past it (slots 12 and 16 with subframes 0 and 5).

Limitations
-----------

- CP windows are spaced by the normal-prefix symbol (architecture manual),
  so for an extended prefix cell only the first window lines up with the
  correlator's average.
- The position of a tracked entry used for peak matching is taken when it
  enters use and does not follow the loops.
- The receiver parameters are elaborated by lint only, and no test runs them.
