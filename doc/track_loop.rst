Tracking loops
==============

``hoh_track_loop`` runs the delay and frequency loops of every tracked cell.
One instance serves all 16 entries. Each cell's state is one word of a
register file (``hoh_ram_1r1w``, 16 words), and a sequencer updates one cell
at a time through one shared multiplier (16-bit unsigned by 16-bit signed,
registered on both sides) and one shared sequential divider.
Every update produces a loop command for the scheduler and a result for the
record. The state format is ``hoh_track_state_t`` in ``hoh_track_pkg``. The
measurement and command queues, the state register file and the loads are in
``hoh_track_queue``, the lock test and its settled sums in ``hoh_track_lock``,
the shared divider with its operands and rounding in ``hoh_track_divide``, the
steps of masked slots in ``hoh_track_coast`` and the result register in
``hoh_track_result``.

Loop form
---------

Both loops are second order and follow the two-stage acquisition and
tracking of figure 4.17 of the thesis "Long Term Evolution - Orthogonal
Frequency Division Multiplexing Time and Frequency Synchronization
Techniques". For a slot with error e:

- rate = rate + KI e
- value = value + KP e + rate

A slot without a measurement advances the value by the rate alone. The gain
set is the acquisition set in ACQUIRING and LOST and the tracking set in
LOCKED and HOLDOVER, taken from the state before the update. Gains come from
``DLL_ACQ``, ``DLL_TRK``, ``FLL_ACQ`` and ``FLL_TRK`` of the cell's carrier
(KP in bits 15:0, KI in bits 31:16, U0.16), as the register block's active
shadow copies.

The delay loop error is ``timing_error`` of ``hoh_meas_t`` in 1/256 sample.
The frequency loop error is the angle of the frequency statistic over
2 pi span / N, computed as

  e = round(angle x 128 / span)

with ``freq_angle`` and ``freq_span`` in the units of ``hoh_meas_t`` given in
the architecture manual, which gives e in 1/65,536 subcarrier saturated to 16
bits. The divide runs on ``hoh_divider``. A span of zero leaves the slot
without a frequency measurement.

A slot is measured by the rule of the architecture manual, and its errors are
referred to the loop's latest parameter set as given under Parameter sets. The
frequency loop updates only in a measured slot with ``freq_valid``, and
otherwise coasts.
The settled sums of the lock test (below) are updated in the step after the
frequency loop, and the lock state in the step after that.

Formats
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Quantity
     - Format
   * - Timing
     - 72 bits unsigned, 48-bit sample index and 24-bit fraction. It is the
       start of the radio frame that holds the cell's latest slot.
   * - Timing rate
     - 32 bits signed, 2^-24 sample per slot, saturated
   * - Frequency
     - 40 bits signed, 2^-32 subcarrier, the total offset
   * - Frequency rate
     - 32 bits signed, 2^-32 subcarrier per slot, saturated
   * - Rotator word
     - 32 bits, 2^-32 turn per sample
   * - Lock counters
     - 8 bits each, saturating
   * - Settled sums
     - 20 bits signed each, eight times the error code units, saturated
   * - Set number
     - 4 bits, modulo 16
   * - Timing step, frequency step
     - 16 bits signed each, 1/256 sample and 1/65,536 subcarrier, saturated

KP e and KI e are exact in these units, so the state follows the model's
loop to within the rounding of the outputs.

Each slot's outputs are formed from the updated state:

- ``frame_start`` and ``frame_frac`` are the timing rounded to 1/256 sample.
- ``freq_offset`` is the frequency rounded to 1/65,536 subcarrier.
- ``freq_word`` is round(-(frequency - IFO) 2^32 / N), with N from the
  carrier's bandwidth, computed on the divider.
- The effective index m is floor(timing) + (slot + 1) x 7.5 N, the first
  sample of the next slot. If the scheduler has already begun that slot when
  it takes the command, the command acts from the first slot it has not begun
  (scheduler manual, Loop commands).

The timing moves on by one radio frame (150 N samples) when a slot number is
at or below the previous one of the cell, so the loop must be stepped for
every slot of a tracked cell in order, with or without a measurement.

Slots without forward jobs
--------------------------

The channel estimator sends no measurement for a slot outside the cell's
``dl_subframe_mask``, so ``hoh_track_coast`` steps such a slot itself. Every
update arms its cell for the next slot, with the cell's generation and the
point P = m + 45 N / 8, three quarters into that slot. A walk visits one cell
a cycle and compares the carrier index with P modulo 2^32 in two registered
stages. When the index has reached P, the cell is armed, its entry is in
TRACK or LOST with the armed generation and the slot's subframe is masked,
the cell is offered to the sequencer as a slot without a measurement. The
offer goes ahead of the measurement queue, and the update runs as for any
unmeasured slot: both loops coast, the set number advances and a command and a
result follow.

P lies after the end of the slot's last reference window with either prefix
(5/7 and 2/3 of the slot), so the record schedule has already reached the slot
and takes the result as the frame of the next one. It also lies before the
slot's record is released, which is at least D\ :sub:`1.4` = 54,272 cycles
(0.32 slot) after that window. The command names the first sample of the next
slot, and the scheduler can take it at once, because the cell's cursor has
passed the previous command's index, which is the start of the masked slot.

A load disarms its cell, so the first update after a load is always a
measurement. The rates are zero until then, so the slots before it would not
move the state. A soft reset disarms every cell of its carrier and a load or
soft reset withdraws an offer not yet taken.

Parameter sets
--------------

Every update issues a new parameter set (timing and rotator word), and each
set of a cell is numbered. A load gives its initial command set 0, and every
update, measured or not, gives the next number modulo 16 (``param_set`` of
``hoh_loop_cmd_t``). The scheduler tags every window with the number of the
set that rotates it, and the estimator reports the set of the slot's windows
in ``param_set`` of ``hoh_meas_t`` (scheduler manual, Loop commands).

A slot is normally measured on the latest set. When a command reaches the
scheduler after the first window of the slot it names, it acts from a later
slot, and the slot in between is measured on the set before it. The state
therefore keeps, beside the latest set number, the change that the latest
update made:

- the timing step, the timing change without the frame advance (KP e + rate,
  or the rate alone), rounded half up to 1/256 sample;
- the frequency step, the change of the total offset, rounded half up to
  1/65,536 subcarrier.

A load clears both steps. A measured slot is handled by how far its set lies
behind the latest one, b = (state set - ``param_set``) modulo 16:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - b
     - Handling
   * - 0
     - The errors are used as measured.
   * - 1
     - ``timing_error`` less the timing step and the divided frequency error
       less the frequency step, each saturated to 16 bits, are used. These
       are the errors against the latest set, because the latest set is the
       one the slot used moved on by its step. The corrected errors drive both
       loops and the settled sums and go into the record. The record has
       ``EARLIER_SET``.
   * - 2 to 15
     - The measurement is not used. Both loops coast, the slot fails the lock
       test as an unmeasured one, and the result has ``EARLIER_SET`` without
       ``TIMING_VALID`` and ``FREQ_VALID``, which the record assembler reports
       with ``NO_MEAS``.

Correcting rather than dropping is needed because every update issues a set,
so a cell whose commands are all one slot late would otherwise never update
again. Two sets behind needs a command still queued when the next slot's
measurement arrives, which only a long hold in the scheduler can cause. The
step is the rounded difference of the exact state, while the scheduler places
windows on the state rounded to 1/256 sample, so a corrected timing error can
differ by one code from the error against the latest set's placement.

Lock
----

The gain rule gives the two stages of the thesis: wide acquisition gains move
the loops quickly onto the cell, and the narrow tracking gains take over only
once the error has settled. Lock therefore tests settled errors rather than the
error of one slot. Each cell keeps two settled sums, which hold eight times a
leaky mean of the record's ``timing_error`` and ``freq_error`` codes:

    S = S - (S >>> 3) + e

The shift is arithmetic. ``S_t`` is updated in every measured slot and ``S_f``
in every slot with ``FREQ_VALID``. The first update after a load writes 8 e, so
a fresh sum never reads as settled. Both sums are 20-bit signed and saturate.

A slot passes the lock test when it is measured, abs(``S_t``) <= 8 x
``LOCK_ERRORS.TIMING``, abs(``S_f``) <= 8 x ``LOCK_ERRORS.FREQ`` (``S_f`` counts
as zero before its first update) and ``sinr`` >= ``LOCK_SINR``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - State
     - Next state
   * - ACQUIRING, LOST
     - The run of passing slots is counted, and at ``LOCK_SLOTS`` the cell
       is LOCKED and its failure run cleared.
   * - LOCKED, HOLDOVER
     - The run of failing slots is counted (a slot without a measurement
       fails). At ``UNLOCK_SLOTS`` the cell is LOST. Otherwise it is LOCKED
       when the slot was measured and HOLDOVER when not.

A slot of a subframe outside the cell's ``DL_MASK`` is skipped by the lock
test. It neither passes nor fails and leaves both runs and both settled sums
as they are, and a locked cell reports it as ``HOLDOVER``.

Because ``S_f`` counts as zero before its first update, a cell can lock on its
timing alone until its first frequency pair.

The reset values (``DLL_ACQ`` KP 1/4 and KI 1/32, ``LOCK_ERRORS`` 1/16 sample
and 0.002 subcarrier, ``LOCK_SLOTS`` 20) keep a 0.4 sample seed error from
being declared locked before the delay loop has settled, and still lock a
1.4 MHz cell at 5 dB, whose single-slot timing error is about 0.07 sample.
The loop takes effect on the next slot, and one more slot when the scheduler
holds a command, so the acquisition gains are chosen stable with two slots
of delay (KP 1/2 and KI 1/16 would ring at two slots).

Loop commands
-------------

Every update queues one ``hoh_loop_cmd_t`` with ``set_timing`` and
``set_freq`` set, the new frame start, the new word, m and the set number. Its
``phase_offset`` is the offset of the set in force before it. The loop keeps
that offset chain as the reference model's rotator sets do,
offset_new = offset_old + (word_old - word_new) m modulo 2^32, although the
scheduler needs the field only for a cell's first command. A load queues an
initial command with the loaded timing and word, phase offset 0 and m equal
to the loaded frame start.

Commands leave through a four-entry FIFO. A command that the scheduler
refuses stays at the head unchanged until it is accepted, and later commands,
of any cell, wait behind it. A full FIFO stalls the sequencer.

Measurement queue
-----------------

The channel estimator sends measurements without a handshake, so the queue in
front of the sequencer is sized to the most that can ever wait: one place per
cell (16 in the scanner, 4 in the receiver). That bound holds when no cell's
measurement arrives while its previous one still waits or is being served,
which the bound checker ``hoh_meas_path_chk`` asserts. With one place per cell
the queue can then never be full when a measurement arrives. The checker is
bound in the builds and in the path test, but not in the loop's own unit
tests, which send a cell's measurements faster than the estimator can.

The worst case is the scanner's main use, 16 cells on one frame timing at
20 MHz. Their measurements can come in one burst, one a cycle, for example
when a deadline drop ends every cell's slot at once. The sequencer then serves
them one after another. Masked slots share the sequencer, but a cell has
either a measurement or a masked slot in each slot, so the load per slot is
unchanged. Two measurements of one cell are at least one slot
(168,960 cycles) less the record latency D\ :sub:`20` = 82,432 cycles apart,
which is 86,528 cycles, because a slot's measurement must come between the
tick of its last sample and its record release. Other bandwidths have the same
slot length and a shorter record latency.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Quantity
     - Cycles
     - Measured by
   * - Service time of one measurement, both loops and both divides, the
       scheduler taking one command every 13 cycles
     - at most 102
     - ``make test-meas_aligned_burst``
   * - 16 measurements in one burst, first arrival to last result
     - 1,634
     - ``make test-meas_aligned_burst``
   * - Closest two measurements of one cell
     - 86,528
     - from D\ :sub:`20`

A burst is served in under 2 % of the time before any of its cells can send
again, so the highest level is 15 (the first measurement goes straight to the
sequencer). The margin also covers the scheduler holding commands, which in
normal tracking lasts at most 13 cycles a command, because a slot's
measurement exists only after the slot's windows have left the queue and the
cursor has passed the previous command's index.

Loads, generations and resets
-----------------------------

A load writes the whole state of one cell from the cell control: timing,
frequency (1/65,536 subcarrier), IFO, rotator word and initial lock state.
Rates, counters and the offset chain start at zero. Loads are accepted only
between updates. The state and the initial command are written one cycle
after the load is taken, from registers, and no load or measurement is taken
in that cycle. A measurement is dropped and counted (``track_stale_count_o``)
when its cell was not loaded since the last soft reset of its carrier, or
its generation differs from the loaded one or from ``entry_gen_i``. An
update in progress is abandoned, with no command, result or state write,
when its carrier is soft reset or its generation changes. A soft reset does
not withdraw a command already queued, and the scheduler accepts it as stale.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 34 10 56

   * - Port
     - Dir
     - Meaning
   * - ``soft_reset_i[c]``
     - in
     - Carrier soft reset.
   * - ``cfg_bw_i[c]``
     - in
     - Bandwidth code of the carrier.
   * - ``cfg_dll_acq_i[c]`` to ``cfg_fll_trk_i[c]``
     - in
     - Gain registers, active copies.
   * - ``cfg_lock_windows_i[c]``, ``cfg_lock_errors_i[c]``,
       ``cfg_lock_sinr_i[c]``
     - in
     - Lock registers, active copies.
   * - ``entry_gen_i[cell]``
     - in
     - Current generation of every entry.
   * - ``carrier_index_i[c]``
     - in
     - Sample index of the carrier, for the masked slots.
   * - ``cell_cfg_i[cell]``
     - in
     - Cell table view (state, generation, ``dl_subframe_mask``).
   * - ``load_valid_i``, ``load_ready_o``
     - in, out
     - Load handshake.
   * - ``load_carrier_i``, ``load_entry_i``, ``load_gen_i``
     - in
     - Cell loaded.
   * - ``load_frame_start_i``, ``load_frame_frac_i``
     - in
     - Start of the radio frame holding the first slot to be stepped.
   * - ``load_freq_i``, ``load_ifo_i``, ``load_freq_word_i``
     - in
     - Total offset, IFO and rotator word.
   * - ``load_lock_i``
     - in
     - Initial lock state, normally ACQUIRING.
   * - ``meas_valid_i``, ``meas_ready_o``, ``meas_i``
     - in, out
     - One ``hoh_meas_t`` per tracked cell and slot.
   * - ``loop_cmd_valid_o``, ``loop_cmd_ready_i``, ``loop_cmd_o``
     - out, in
     - Commands to the scheduler.
   * - ``track_valid_o``
     - out
     - One-cycle result of an update.
   * - ``track_carrier_o``, ``track_entry_o``, ``track_gen_o``,
       ``track_slot_o``
     - out
     - Cell and slot of the result.
   * - ``track_frame_start_o``, ``track_frame_frac_o``
     - out
     - Record ``frame_start`` and ``frame_frac``.
   * - ``track_freq_offset_o``, ``track_freq_word_o``
     - out
     - Record ``freq_offset`` and ``freq_word``.
   * - ``track_lock_o``
     - out
     - Record ``lock``.
   * - ``track_timing_valid_o``, ``track_freq_valid_o``
     - out
     - Record flags ``TIMING_VALID`` and ``FREQ_VALID``.
   * - ``track_timing_error_o``, ``track_freq_error_o``
     - out
     - Record ``timing_error`` and ``freq_error``, zero without their flags.
   * - ``track_earlier_set_o``
     - out
     - Record flag ``EARLIER_SET``.
   * - ``track_stale_count_o``
     - out
     - Dropped measurements, saturating.

Latency
-------

An update takes 102 cycles from the sequencer taking the measurement to the
result when the frequency error is divided, and 70 cycles when it is not
(``test-loop_step`` and ``test-loop_holdover``). A slot measured on an earlier
set takes one more cycle for each corrected error that is not hidden behind the
divide, at most 103 cycles (``test-loop_late``). Each divide takes 42
cycles. At 16 cells per slot the sequencer is busy for at most 1,632 of the
168,960 cycles of a slot.

Synthesized alone at the slow corner and 2,959 ps (``make synth-unit
UNIT=hoh_track_loop SYNTH_EFFORT=medium``), the loop has 1,290.6 ps of slack,
and the masked-slot walk (``u_coast``, 3,073 cells) 1,346.0 ps.

Verification
------------

``dv/unit/loop/gen_vectors.py`` plants a timing and a frequency for each of
the 16 cells (carrier 0 at 20 MHz, carrier 1 at 15 MHz, so that N = 1536
exercises the divide), runs the reference model's ``SecondOrderLoop``,
``LockDetector``, rotator sets and record rounding, and writes each slot's
measurement with the expected result and command. The loop input is the
measurement in the codes of ``hoh_meas_t``. The testbench
``dv/unit/loop/tb_track_loop.sv`` compares timing within 1/256 sample,
frequency and word within one unit, m, lock state, flags and error codes
exactly, and checks the phase offset of every command against the offset
chain of the commands seen before.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Make target
     - Case
   * - ``test-loop_step``
     - Timing steps up to 4 samples and frequency steps up to 0.1
       subcarrier from the load in acquisition, then a second step while
       locked. Carrier 1 with its own gains. 1,120 results and 1,136
       commands, all within tolerance.
   * - ``test-loop_ramp``
     - Timing and frequency ramps, some slots without a frequency
       measurement. 960 results.
   * - ``test-loop_lock``
     - Noisy errors and SINR below ``LOCK_SINR`` for a third of the run on
       odd entries, short lock windows on carrier 1. Lock, loss and relock
       (296 LOCKED and 229 LOST results).
   * - ``test-loop_holdover``
     - Random slots without a measurement or with invalid windows, and a
       run of ten unmeasured slots on entries 0 to 3 (21 HOLDOVER and 83
       LOST results).
   * - ``test-loop_hold``
     - The scheduler refuses commands for up to 400 cycles at random. 656
       commands, each held unchanged until accepted.
   * - ``test-loop_late``
     - Ramps on every cell. Entries 0 and 1 are measured one set behind in
       every slot from 10 to 39, the others one set behind in about a third
       of their slots and two sets behind in a few, each error formed against
       the set that was behind. Results, errors, flags and set numbers of the
       commands against the model with the correction above.
   * - ``test-loop_reset``
     - A stale measurement, a reset with measurements queued and one in
       progress, then a soft reset of carrier 1 with eight measurements that
       must be dropped, new generations and reloads.
   * - ``test-loop_masked``
     - TDD cells with subframe masks 0x021, 0x155 and 0x001 and one FDD cell
       on each carrier, timing and frequency ramps. The index is moved three
       quarters into each slot after the measured cells are served. Every
       masked slot gives a coasting result and command, in order with the
       measured ones of its cell, and HOLDOVER once its cell is locked.
   * - ``test-meas_aligned_burst``
     - Three bursts of 16 measurements, one a cycle, 86,528 cycles apart, with
       the scheduler taking one command every 13 cycles. No measurement is
       refused, every cell gets three results, and each burst is served
       before the next.
