Window scheduler, reader and rotator
====================================

The scheduling path turns each tracked cell's symbol timing into FFT jobs,
queues them with the jobs of the other sources, and starts the earliest
deadline whose executor and downstream buffers are free. Capture jobs are read
from the capture store by the window reader, rotated by the cell's rotator and
delivered to the FFT or, for ``JOB_CP``, to the CP correlator.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Function
   * - ``hoh_window_sched``
     - Top of the scheduler: source ports, queue places, executor occupancy,
       start pulses, drops and counters.
   * - ``hoh_job_gen``
     - Walks the cell table and makes ``JOB_TRACK`` and ``JOB_DATA`` jobs.
   * - ``hoh_job_entries``
     - The generator's write-back stage and the cursor, timing and state of
       every entry.
   * - ``hoh_edf_queue``
     - 64 places, comparator tree, eligibility, deadline and stale removal.
   * - ``hoh_reservations``
     - Staging grids and PDP buffers with their owners.
   * - ``hoh_loop_params``
     - Loop commands and the rotator parameter sets of every cell.
   * - ``hoh_window_reader``
     - Capture reads in linear, stride-3 and CP order, invalid flag, beats.
   * - ``hoh_rotator``
     - Phase generation, sine and cosine, complex multiply.
   * - ``hoh_fft_in_mux``
     - Registered OR of the executors' FFT input buses.
   * - ``hoh_cycle_count``
     - Cycle count of the deadlines and release times, shared by the core.

The bound checkers in ``rtl/sched`` are listed under Checkers.

Ports of ``hoh_window_sched``
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 58

   * - Port
     - Dir
     - Meaning
   * - ``clk``, ``rst_n``, ``soft_reset_i[carrier]``
     - in
     - Clock, reset, per-carrier soft reset
   * - ``cell_cfg_i[cell]``
     - in
     - ``hoh_cell_cfg_t`` of every entry
   * - ``carrier_bw_i``, ``carrier_backoff_i``
     - in
     - Bandwidth and backoff into the prefix (samples) per carrier
   * - ``carrier_index_i[carrier]``
     - in
     - Index of the newest sample written to both antennas' stores
   * - ``carrier_wraps_i[carrier]``
     - in
     - Wraps of that index since the carrier started, modulo 3
   * - ``ctrl_job_*``, ``chest_job_*``, ``pssgen_job_*``
     - in/out
     - Job sources, valid, ready and ``hoh_job_t``
   * - ``ctrl_confirm_room_o``
     - out
     - Confirmation jobs that can still be queued
   * - ``cp_ready_i``, ``chest_ready_i``, ``pssgen_ready_i``
     - in
     - CP correlator, staging reader and PSS generator can take a job
   * - ``sched_reader_start_o``, ``sched_reader_job_o``,
       ``sched_reader_params_o``
     - out
     - Reader start pulse, descriptor and the cell's rotator sets
   * - ``sched_chest_start_o``, ``sched_chest_job_o``
     - out
     - Staging reader start pulse and descriptor
   * - ``sched_pssgen_start_o``, ``sched_pssgen_job_o``
     - out
     - PSS generator start pulse and descriptor
   * - ``chest_grid_release_*``, ``chest_pdp_release_*``
     - in
     - Grid and PDP releases with owner (``hoh_owner_t``)
   * - ``loop_cmd_valid_i``, ``loop_cmd_ready_o``, ``loop_cmd_i``
     - in/out
     - Loop commands and timing loads
   * - ``sched_drop_valid_o``, ``sched_drop_o``, ``sched_irq_drop_o``
     - out
     - Drop report (``hoh_drop_t``) and its interrupt pulse
   * - ``queue_depth_o``, ``drop_count_o[carrier]``, ``start_count_o[type]``
     - out
     - Places in use, drops per carrier, starts per job type
   * - ``fft_busy_o``, ``grid_busy_o``, ``pdp_busy_o``
     - out
     - FFT input scheduled, grids and PDP buffers held

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 42

   * - Parameter
     - Scanner
     - Receiver
     - Meaning
   * - ``NUM_CARRIERS``
     - 2
     - 1
     - Carriers of ``hoh_window_sched``.
   * - ``NUM_ENTRIES``
     - 8
     - 4
     - Cell entries per carrier. Cell number = carrier x entries + entry.
   * - ``NUM_STREAMS``
     - 4
     - 2
     - Capture read ports of ``hoh_window_reader``. Stream = 2 x carrier +
       antenna.

Window generation
-----------------

The generator visits one entry per cycle. The walk has max(cells, 8) steps, so
an entry is visited every 16 cycles in the scanner and every 8 in the
receiver, and one visit finishes before the next visit of the same entry
begins. Each entry keeps a cursor: the FFT start index of its next symbol,
with slot, symbol and the antenna still owed.

A visit passes through four pipeline stages in ``hoh_job_gen`` and is written
back in the fifth, in ``hoh_job_entries``. Only the visit kind moves every
cycle. The fields of a visit load into a stage only behind a visit that is not
idle, and each stage holds only the fields that it or a later stage reads, so
the record narrows from the entry's whole state at the first stage to the
write-back fields at the last. Synthesized alone at 2,659 ps (``make
synth-unit UNIT=hoh_job_gen SYNTH_EFFORT=medium SYNTH_PERIOD=2659``), the
generator with its entry table has 957.9 ps of slack in 26,982 cells.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Quantity
     - Value
   * - First cursor after a timing load
     - frame start + CP\ :sub:`0` (normal prefix) or + CP\ :sub:`ext`
       (extended), slot 0, symbol 0
   * - Cursor step, normal prefix
     - N + CP\ :sub:`other` within a slot, N + CP\ :sub:`0` into the next
       slot
   * - Cursor step, extended prefix
     - N + CP\ :sub:`ext`
   * - Slot wrap
     - After slot 19 the slot number returns to 0
   * - Window start s
     - cursor - backoff (``carrier_backoff_i``, samples)
   * - Window ready
     - carrier index >= s + N, so the window's last sample s + N - 1 is in
       the store
   * - Job wanted
     - entry in ``CELL_TRACK`` or ``CELL_LOST``, ``dl_subframe_mask`` bit
       slot/2 set, and the symbol is a reference symbol (0 and 4, extended 0
       and 3) or the entry is the serving cell
   * - Job type
     - ``JOB_DATA`` for the serving entry, ``JOB_TRACK`` otherwise
   * - Jobs per window
     - Two, antenna 0 on one visit and antenna 1 on the next
   * - ``ramp_step``
     - (backoff + frame fraction) x 2^32 / N, the phase step per subcarrier
       in 2^-32 turn that moves tap 0 from the window start onto the cell's
       timing (at 1536 points two rounded constant products)
   * - ``pilot_shift``
     - ``cell_id`` mod 6 (v_shift), read in the same cycle as the entry's
       generation, prefix and IFO

After a timing load the cursor skips, without jobs or drops, every slot whose
last reference window (symbol 4, or 3 with extended prefix) is already complete
when the entry is visited at the slot's symbol 0. The first slot not skipped
starts the entry's windows, so a cell loaded in mid-frame starts with a slot it
can measure rather than a burst of old windows. The last downlink slot of the
loaded frame (slot 19, or the second slot of the highest subframe in the
entry's ``dl_subframe_mask``) is never skipped, which keeps the first measured
slot in the frame the loops were loaded with. The cell control loads a frame
whose last downlink slot has not begun, so that slot is reached this way only
when the load waits more than about a slot on its way to the scheduler.

A timing command for an entry that already runs waits in the entry until the
cursor reaches the index m chosen for it (Loop commands). From that visit on the cursor is moved
by the difference between the new and the old frame start, taken modulo one
radio frame (150 N samples) to the nearest value, because the loop names the
frame of the cell's latest slot and that frame changes at the slot wrap.
``ramp_step`` uses the new fraction, so every window that starts before m keeps
the old timing. A window that is not
wanted, or that became too old while the queue had no place for it, advances
the cursor without a job. A wanted window that is too old is reported as a
drop.

Deadlines
---------

Deadlines are latest start times in cycles, 32 bits, compared modulo 2^32. A
window job queued at cycle t with the carrier index i gets

  deadline = t + min(B\ :sub:`rec`, (8,128 - 4 - (i - s)) x C)

where s is the window start and C the whole cycles per sample (176, 88, 44,
22, 14, 11; 14 is the floor of 14 2/3 at 15 MHz, which only makes the limit
earlier). The second term is the capture limit: it keeps 64 samples for the
write buffer plus four samples, so the start comes at least 16 cycles before
the tick of sample s + 8,128. A window whose capture limit is below eight
samples is not queued and is reported as a drop.

The record budget is B\ :sub:`rec` = D\ :sub:`bw` - 2 (16 + 2,304) - 512 -
N/2 - M, with D\ :sub:`bw` from ``bw_record_latency`` and M the CIR size.

.. list-table::
   :header-rows: 1
   :widths: 16 20 28 36

   * - Bandwidth
     - B\ :sub:`rec`
     - Capture limit at i - s = N
     - Term that decides
   * - 1.4 MHz
     - 48,928
     - 1,407,296
     - record budget
   * - 3 MHz
     - 49,888
     - 692,384
     - record budget
   * - 5 MHz
     - 52,320
     - 334,928
     - record budget
   * - 10 MHz
     - 57,056
     - 156,200
     - record budget
   * - 15 MHz
     - 67,808
     - 92,232
     - record budget
   * - 20 MHz
     - 75,744
     - 66,836
     - capture limit

A cell-control job waits in a holding register until its window is in the
store (carrier index >= s + span, where span is N, or 5N/2 for ``JOB_CP``).
Its deadline is then lowered to the same capture limit if the source's
deadline is later. ``JOB_CIR`` and ``JOB_REPLICA`` keep the deadline of their
source.

Queue
-----

The queue has 64 places. The deadline and the fields that the tree, the
eligibility and the drop report read (64 bits a place) are in registers, and
the rest of each descriptor is in a 1R1W RAM read as the winner enters the
last tree register. Every cycle a place's key, deadline - now, and its
eligibility are registered. The tree takes groups of four (eligible, key)
pairs, 64 to 16 to 4 to 1, and the lower place wins a tie. All six pairs of a
group are compared side by side and the winner is selected one-hot, so a stage
holds one key compare. The winner is checked once more against the live state
and started in the same cycle.

One job is queued per cycle, in this order of priority: the channel estimator,
the generator, the PSS generator, the holding register of the cell control.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Source
     - Taken when
   * - ``JOB_CIR`` for a reserved grid of the same owner, not yet queued
     - a place is free (its place was kept)
   * - Any other ``JOB_CIR``
     - W + 1 <= 64
   * - Symbol-4 forward job (generator)
     - W + 2 <= 64
   * - Other generator job, ``JOB_REPLICA``
     - W + 1 <= 64
   * - ``JOB_SSS``, ``JOB_PSS``, ``JOB_CP``
     - W + 1 <= 64 and confirmation jobs queued + 1 <= 32

W is the places in use plus one for every queued symbol-4 forward job plus one
for every reserved grid whose CIR job is not yet queued, so a symbol-4 job
keeps a place for both of its CIR jobs from the cycle it is queued. Starting it
moves the places to the grids, and queuing a CIR job moves a grid's place back
to the job, so W never rises except on a checked enqueue.
``ctrl_confirm_room_o`` gives the cell control the number of confirmation jobs
that can still be queued.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Job type
     - Eligible when
   * - ``JOB_TRACK``, ``JOB_DATA``, ``JOB_SSS``, ``JOB_PSS``
     - reader and FFT input free, no loop command of the cell in progress
   * - Symbol-4 ``JOB_TRACK``, ``JOB_DATA``
     - as above, and a grid pair free, and a PDP buffer free or already held
       by the cell's slot
   * - ``JOB_CP``
     - reader free and ``cp_ready_i``
   * - ``JOB_CIR``
     - FFT input free and ``chest_ready_i``
   * - ``JOB_REPLICA``
     - FFT input free and ``pssgen_ready_i``

The FFT input is free when the previous FFT job started at least N/2 cycles
ago, so the first beat of a job follows the last beat of the one before in the
next cycle at the earliest. The reader is free under the same rule, with 3N
cycles for a CP job. A job whose deadline has come is removed, one a cycle,
counted in its carrier's ``drop_count_o``, reported on ``sched_drop_o`` and
signalled by ``sched_irq_drop_o``.
A job whose entry generation no longer matches ``cell_cfg_i`` is removed
without a report. A soft reset removes the carrier's jobs without a report.
``JOB_REPLICA`` jobs are exempt from both rules, because they belong to no
cell even though they carry carrier 0 and entries 0 to 2.

Reservations
------------

There are four grid pairs (grids 2p and 2p + 1 hold ports 0 and 1 of one
antenna) and four PDP buffers. A symbol-4 forward job takes the lowest free
pair in the cycle it starts, and the first such job of a cell and slot takes
the lowest free PDP buffer. The job leaves with ``grid`` = 2p, ``grid_valid``,
``pdp`` and ``pdp_valid`` set.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Event
     - Effect
   * - Grid release from the channel estimator
     - Frees the grid if its owner (carrier, entry, generation, slot,
       antenna) matches
   * - PDP release from the channel estimator
     - Frees the buffer if carrier, entry, generation and slot match
   * - ``JOB_CIR`` dropped at its deadline
     - Frees its grid with the job as owner. The drop report lets the
       estimator count the CIR as finished.
   * - ``JOB_CIR`` removed as stale
     - Frees its grid and its slot's PDP buffer with the job as owner
   * - Soft reset of a carrier
     - Frees every grid and buffer the carrier owns
   * - Symbol-4 job dropped before it started
     - Holds nothing. The report tells the estimator two CIRs of the slot
       will not come.

A late release that names an old owner never frees a grid that another job now
holds. A forward job whose window was invalid still takes its grids, and the
estimator releases them with its owner when the result arrives.

Loop commands
-------------

``hoh_loop_params`` keeps per cell the set (fw\ :sub:`old`,
offset\ :sub:`old`, fw\ :sub:`new`, offset\ :sub:`new`, m) with the numbers
of the old and the new set (``param_set`` of the command). A later command
replaces the old set with the new one, so it must wait until no window that
needs the old set can still be rotated. A command for a cell is therefore
taken only when both of these hold:

- The cell's cursor has passed m, so that every window the generator makes
  from now on starts at or after m (cursor - backoff >= m, with no timing move
  pending). A cell whose cursor is not armed for its generation passes.
- No window of the cell that reads a sample before m is queued, waiting in
  the holding register, in the generator's pipeline, being started or being
  read.

Until then ``loop_cmd_ready_o`` stays low, and the loop keeps the command. A
command whose generation is stale is taken and dropped.

A command acts from its own ``effective_index`` unless the generator has
already begun the slot that holds it. The generator keeps for every entry the
start of its open slot, the first slot none of whose windows it has made or
passed over (the frame start after a timing load, one slot later once symbol 0
antenna 0 is made or passed, and moved with the cursor by a timing move). When
``effective_index`` lies before the open slot of an armed entry, the command
acts from the open slot instead, with its word and its timing alike. A
backward timing step can leave the last window made, which the serving cell
has at the end of every slot, running past the start of the open slot. The
generator also keeps the first sample after the last window it made, and m is
never earlier than that sample. Every window of a slot is therefore made and
rotated with one parameter set, and the set takes effect exactly at the index m
used. The entry's visits are held from
the cycle after acceptance until the set is written, so the open slot cannot
move meanwhile. The loop names the slot after its measurement, so a measurement
that comes after that slot's first window is applied one or more slots later,
and the slots in between are measured on the earlier set.

Each queue place carries an old flag. A generator window is flagged when it is
queued while its cell's cursor has not passed m, and a cell-control window is
always flagged. When a command is taken, every place of its cell is flagged
and so is every window of the cell queued while the command is applied,
because the new m can lie inside them. A window that reads only samples at or
after m therefore never holds a command back.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Command
     - Effect
   * - First ``set_freq`` of an entry generation
     - Both sets = (``freq_word``, ``phase_offset``, ``param_set``), m =
       ``effective_index``
   * - Later ``set_freq``
     - old = previous new, new = (``freq_word``, offset\ :sub:`new,prev` +
       (fw\ :sub:`new,prev` - ``freq_word``) m mod 2^32, ``param_set``), with
       m as chosen above
   * - ``set_timing``
     - Frame start, fraction and m to the generator when the set is written:
       the first load of an entry generation starts the cursor at once, a
       later one moves it at the first window at or after m

The offset is formed over five cycles (difference and the low halves of the
compares, choice of m, three 16 x 16 partial products, sum, write),
during which the cell's capture jobs are not started and its visits are held.
Two more cycles let the cursor comparison see the new m before the next
command is taken.

Window reader
-------------

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Order
     - Jobs
     - Beat b, lanes 0 and 1 (offsets from the window start)
   * - Linear
     - forward jobs of 128 to 2048 points
     - 2b and 2b + 1
   * - Stride 3
     - 1536 points
     - r + 6i and r + 6i + 3, with r = b / 256, i = b mod 256 (``STRIDE``
       and ``STRIDE_BEATS`` in ``hoh_sched_pkg``)
   * - CP
     - ``JOB_CP``, 3N/2 pairs
     - one lane a cycle: k, then k + N, for pair k

Both lanes of a beat fall in different banks in every order. The first FFT
beat leaves the reader exactly 16 cycles after the start pulse and the rest
follow without a gap. A CP pair goes to the correlator when its second sample
has been rotated, with ``first`` on pair 0 and ``last`` on the last pair.

The reader tags every job with the number of the set that rotates it, the new
set's when the window starts at or after m modulo 2^48 and the old set's
otherwise (``param_set`` of ``hoh_job_t`` and ``hoh_tag_t``). It decides this
from the sets that come with the start pulse, by the sign of the start less m,
which is the order the rotator uses. The low halves are subtracted in the cycle
of the pulse and the high halves with the borrow in the next, well before the
job is loaded. The slot rule above puts all windows of a slot on one side
of m, so the estimator reports one set per slot, also for a slot that
straddles the index wrap.

The scheduler sets ``start_wraps`` of every capture job in the cycle it
starts it. The value is ``carrier_wraps_i`` of the job's carrier, less one
modulo 3 when the window start has bit 47 set and the carrier index has it
clear. A started window lies in the store, less than 2^47 samples behind the
index, so these two bits show exactly whether the index has wrapped since the
window start. The post-FFT correction reads the value at 1536 points (post-FFT
manual, Operation).

The tag's ``invalid`` flag on a beat is the OR of the invalid flags of every
sample read for the job up to and including that beat, so it is final on the
``last`` beat (or pair). The FFT ORs the flag over every beat of a job, so
it carries the final value to its output. A lane read without ``rd_valid`` is counted as invalid.

Rotator
-------

The phase of sample n is fw n + offset mod 2^32 in units of 2^-32 turn, with
the old set for n before m and the new set from m on, where the order is
modulo 2^48. At a job start the phase of the first sample is formed for both
sets by a 32 x 32 multiply that keeps the low half (three 16 x 16 partial
products), and m - n\ :sub:`0` is formed in two 32-bit halves. Each sample's
phase is then accumulated from the first one and the set is chosen by
comparing the sample's offset in the window with m - n\ :sub:`0`. A job's
start values wait until its first beat, so a start may fall inside the
previous job's beats.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Item
     - Format
   * - Phase to amplitude
     - Quarter wave, 128 steps, sine at each step centre (16 bits, 32,766 full
       scale), plus a first-order correction from a second table of the
       sine scaled by the step (2^7 units) and the 13-bit offset from the
       centre
   * - Gain
     - 32,766 / 32,768
   * - Complex multiply
     - 16 x 16 products, sum, round to nearest, saturate to 16 bits
   * - Spurs
     - 106.8 dB, 107.2 dB and 107.5 dB below the carrier for tones on bins
       333, 1001 and 2047 of 4,096 with a constant input of 32,000, measured
       by ``make test-sched_rotator_sfdr``. The requirement is 80 dB.

The tables are in ``rtl/sched/hoh_rotator_table_pkg.sv``, written by
``rtl/sched/gen_rotator_table.py``.

Latencies
---------

.. list-table::
   :header-rows: 1
   :widths: 56 44

   * - Path
     - Cycles
   * - Source handshake to start pulse, executor free
     - 6
   * - Cell-control handshake to start pulse, window in the store
     - 13
   * - Generator visit to job offered to the queue
     - 4
   * - Start pulse to the reader's first FFT beat
     - 16 (``FFT_SRC_LATENCY``)
   * - Reader beat to FFT input through ``hoh_fft_in_mux``
     - 1
   * - Start pulse to the first CP pair
     - 17
   * - Start pulse to capture read
     - 5
   * - Rotator, start to phase ready
     - 5
   * - Rotator, sample in to sample out
     - 7
   * - Deadline to drop report, one job due
     - 2
   * - Loop command accepted to new set in force
     - 6

Checkers
--------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Checker
     - Assertions
   * - ``hoh_edf_queue_chk``
     - No enqueue without a free place, no start at or after the deadline,
       a started place is occupied and not removed in the same cycle, a place
       that stays eligible is started or removed within 16 cycles
   * - ``hoh_window_sched_chk``
     - No two starts whose FFT beats overlap (counted by the checker), one
       start pulse a cycle, a started symbol-4 job holds both grids of its
       pair, their owner and a PDP buffer, a drop raises the interrupt, the
       sources hold a request until it is taken, and no parameter set is
       written for a cell whose last generator window of the same generation
       reads a sample at or after the set's index
   * - ``hoh_reservations_chk``
     - A grid is freed only by a release naming its owner or its carrier's
       soft reset, one owner per slot's PDP buffer and per grid pair, only
       free pairs and buffers are taken
   * - ``hoh_window_reader_chk``
     - First beat exactly 16 cycles after the start, contiguous beats, N/2
       beats a job, no start while one waits, distinct banks on both lanes
   * - ``hoh_rotator_chk``
     - A first beat finds its start phase ready, and both lanes of every
       linear beat carry fw n + offset of the set in force at n, computed by
       the checker with its own multiply
   * - ``hoh_fft_in_mux_chk``
     - At most one source valid

Verification
------------

The testbench ``dv/unit/sched`` runs the scheduler, the reader and the mux
with models of the capture store, the FFT (2,304-cycle latency), the staging
reader, the PSS generator and the channel estimator. An earliest-deadline
reference (``sched_ref_pkg``) follows the ports and checks every start and
drop. The rotator testbench compares every phase with fw n + offset computed
in the testbench and every sample with a floating-point rotation.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Test
     - Checks
   * - ``sched_edf_deadlines``
     - Random arrivals against the reference: order, deadlines, drops,
       no overlapping FFT input, no idle executor with an eligible job
   * - ``sched_drop_deadline``
     - Drops at the deadline, report, counter and interrupt
   * - ``sched_dr3_aligned_16_cells``
     - 16 time-aligned 20 MHz cells in two slot numbers: 64 forward and 64
       CIR jobs, no drop, window starts and capture limits, all buffers
       returned
   * - ``sched_sr3_confirm_fill``
     - 32 confirmation places, places kept for reserved grids
   * - ``sched_sr1_invalid_grid_release``
     - Invalid symbol-4 window returns its grids and the PDP buffer
   * - ``sched_sr2_late_release``
     - Soft reset, late release by the old owner, other carrier unaffected
   * - ``sched_invalid_propagation``
     - Invalid flag in linear, CP and stride-3 order
   * - ``sched_gen_discard``
     - Stale jobs removed silently, stale CIR jobs free their buffers, stale
       loop command
   * - ``sched_reset_mid_traffic``
     - Reset with work queued and running, job in the first cycle after
   * - ``sched_loop_cmd``
     - Command held while a window is queued, continuity at m, samples across
       m
   * - ``sched_loop_cmd_early``
     - A command sent before the cursor has passed the previous m waits until
       it has, a command behind queued windows that read only samples after m
       is taken at once, and every sample of four slots is checked against the
       history of sets
   * - ``sched_loop_cmd_late``
     - A command for slot 1 sent after both symbol 0 windows of slot 1 were
       made acts from slot 2: slot 1 keeps the old timing and set, every
       sample is checked against the history of sets and every window start
       against the timing
   * - ``sched_loop_cmd_behind``
     - A timing step 40 samples back leaves the serving cell's last window
       of slot 0 past the new start of slot 1, and a command for an index
       inside that window acts from the first sample after it
   * - ``sched_loop_cmd_wrap_near``, ``sched_loop_cmd_wrap_across``,
       ``sched_loop_cmd_wrap_window``
     - Commands 100, 5,000 and 1,000 samples before the index wrap, set
       numbers across the wrap, and the index wraps of every started
       window, with a symbol-0 window across the wrap in the last
   * - ``sched_serving_extended``
     - Serving cell data jobs, extended prefix reference symbols, window
       starts and capture limits
   * - ``sched_rotator_phase_exact``
     - Exact phase for windows out of order, across m and the index wraps
   * - ``sched_timing_cmd``
     - Timing command effective at the first window at or after m
   * - ``sched_timing_frame_wrap``
     - Commands from slot 19 and from slot 0 of the next frame, whose frame
       starts lie one radio frame apart, move the windows by the timing change
       alone
   * - ``sched_replica_soft_reset``
     - Replica jobs kept across a soft reset of carrier 0 and new generations
       of entries 0 to 2, a CP job of carrier 0 removed
   * - ``sched_catch_up``
     - A load in slot 5 starts with slot 5, a load past the last reference
       window of slot 19 keeps slot 19 and reports its old symbol 0 as drops
   * - ``sched_catch_up_tdd``
     - With subframes 0 and 5, a load past the last reference window of
       slot 11 keeps slot 11 and reports its old symbol 0 as drops
   * - ``sched_lost_windows``
     - An entry keeps its reference windows through two slots in LOST and
       back in TRACK, with no drop
   * - ``sched_rotator_sfdr``
     - Spur level

Each test runs with ``make test-<name>``. The same testbenches also build and
pass under Verilator 5.052 (``--binary --timing --assert``).

The proofs of the rotator phase, the loop parameters, the reservations and
the EDF queue sit in ``dv/formal/sched`` and run under ``make formal``. The
test plan gives each statement, kind, depth and result (Formal).
