Design review
=============

The plan was reviewed against the requirements by working concrete cases
through it, recomputing its budgets and looking for operations that meet on one
state, full queues, and errors or resets in mid-operation. Rows DR1 to DR11
come from the first review, rows SR1 to SR5 from the second, rows SD1 to
SD4 from the review of the joint PSS channel estimate of SSS detection, rows
ER1 to ER7 from the review of the changed estimator and loop methods, rows
RR1 to RR4 from a read of the landed RTL, row CF1 from a failing
three-sector run, rows PS1 and PS2 from the review of the numbered
parameter sets and the equalizer's record match on the whole index, rows
CR1 to CR3 from the review of the frame start taken after SSS detection and the
grants between the carriers, rows PL1 to PL5 from the review of the changed
search reset values and peak list, and row WR1 from a failing receiver run
across the index wrap. Each fix is part of the architecture
and interface manuals. A covering test marked "planned" is named as in the
test plan and does not exist yet.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - DR1
     - TDD cell at 20 MHz. The SSS window starts 6,592 (normal) or 7,680
       (extended) samples before the PSS window and is overwritten before the
       PSS symbol completes, so a plan that needs the CP offset, IFO and PSS
       channel first confirms no TDD cell. Forward CP averaging over three or
       more symbols also loses the FDD SSS.
     - high
     - CP jobs use symbols that end before the earliest SSS position of the
       chosen occurrence. SSS windows are transformed as they complete and 64
       elements each are held. The PSS window of the same occurrence then
       gives the IFO check and the channel.
     - ``ctrl_confirm_flow`` (unit level, window placement),
       ``top_smoke_1m4`` (an FDD cell at 1.4 MHz from search to tracking),
       ``top_confirm_tdd_fdd`` (planned)
   * - DR2
     - Three cells of one site, identities 30, 31 and 32. The SSS is scrambled
       by codes that depend on N2, so one table of 336 sequences matches one
       root only and the other two cells are rejected or get a wrong N1.
     - high
     - The candidate table holds the N2 = 0 sequences and a 3 x 62 sign table
       turns them into each root's. The detector applies the detected root's
       signs.
     - ``sss_dr2_three_roots`` (unit level, standard SSS from the model's
       generator), ``top_three_roots`` (planned)
   * - DR3
     - Two aligned cells. A's forward jobs take every staging grid, EDF then
       picks B, which cannot start, and the FFT idles until B is dropped. With
       six cells, PDP buffers and grids are held by jobs waiting for each
       other and CIR processing stops.
     - high
     - A job is eligible only with its downstream buffers reserved, taken in
       the cycle it starts. Drops and stale jobs release their reservations.
     - ``sched_dr3_aligned_16_cells``, ``sched_sr1_invalid_grid_release``,
       ``sched_gen_discard`` (unit level), ``top_load_aligned`` (planned),
       formal progress property ``sched_progress`` (planned)
   * - DR4
     - Carrier 0 is soft reset while a CIR job of entry 2 is in the FFT and
       another holds a grid. The grid and PDP buffer are never freed, and a
       seed of entry 2 in the next cycle receives the old cell's results.
     - high
     - Generation numbers in every job, tag, result and loop command. Stale
       results are discarded and free what they held. A soft reset releases
       its carrier's reservations.
     - ``sched_gen_discard``, ``sched_sr2_late_release``, ``loop_reset``
       (unit level), ``top_soft_reset_phases`` (planned)
   * - DR5
     - TDD cell with downlink subframes 0 and 5. The previous reference
       symbol for slot 10 is 129,472 samples earlier, so the frequency angle is
       unambiguous only within 0.008 subcarrier and a residual of 0.012 reads
       with the wrong sign.
     - medium
     - Only consecutive valid reference symbols at most four symbols apart
       form a pair. The stored symbol goes stale across masked subframes,
       invalid or dropped windows and soft reset.
     - ``loop_ramp``, ``loop_holdover`` (unit level, the frequency loop
       coasts without a frequency measurement), ``chan_est_fll_pairs``
       (planned), ``top_tdd_fll_residual`` (planned)
   * - DR6
     - A cell reaches PENDING at 16 ms and firmware is still writing its pilot
       table when the next peak list arrives at 20 ms. Matching against
       tracked cells only lets a second entry confirm the same cell.
     - medium
     - Peaks and identities are matched against every entry that is not FREE.
     - ``ctrl_dr6_pending_match`` and ``top_pending_delay`` (table-ready
       delayed past the next search cycle, one entry for the cell)
   * - DR7
     - Noise only, two half-frames per cycle, an overflow burst in the first
       half-frame. Skipped positions keep the previous cycle's sum or reset
       contents and reach the peak list.
     - medium
     - The first half-frame writes zero where the window overlaps an invalid
       sample.
     - ``search_dr7_invalid_first_half_frame`` (unit level),
       ``top_search_gap_noise`` (planned)
   * - DR8
     - Start-up among 16 aligned cells. All free entries confirm at one PSS
       occurrence, 160 jobs against 64 places and about 98,000 cycles of work
       due within about 40,000.
     - medium
     - At most ``CONFIRM_MAX`` (1 or 2) confirmations start per carrier per
       occurrence. Each job of a confirmation phase is queued only while the
       queue has room for all the jobs of the phase not yet queued, and only
       once its window is captured, so a waiting job holds back no other
       confirmation.
     - ``ctrl_dr8_confirm_room``, ``ctrl_confirm_pair`` (unit level),
       ``top_startup_aligned_search`` (planned)
   * - DR9
     - The targets need about 170 million simulated cycles, several hours at
       a few thousand cycles a second.
     - medium
     - Simulator speed is measured first. Timing, frequency and load tests
       seed their cells. CI runs one seed per target and the full sets run in
       parallel under ``make measure`` (planned).
     - ``test-fft_sqnr``, ``test-fft_mixed`` and ``test-tb_framework_speed``
       in the "Simulator speed" table of the test plan. Top-level figures
       are planned.
   * - DR10
     - Record latency counted from the write of the last sample moves by 0 to
       3 cycles with reader traffic and by the beat jitter.
     - low
     - D\ :sub:`bw` is counted from the nominal tick of the last sample index.
     - ``ctrl_record_20m``, ``ctrl_record_1m4``, ``ctrl_record_15m`` (unit
       level), ``top_smoke_1m4`` (every record at 1.4 MHz),
       ``top_latency_all_bw`` (planned)
   * - DR11
     - A 1.4 MHz cell. An 8-bit fraction of a native sample is 1/16 of the
       resolution of 1/256 of a 30.72 Msps sample.
     - low
     - None. The requirements fix the record at a native index and an 8-bit
       fraction, which is 1/256 of a 30.72 Msps sample at 20 MHz, and the
       interface manual states the unit.
     - none needed
   * - SR1
     - A symbol-4 forward job whose window read an invalid sample never hands
       back its two staging grids, so grids and the PDP buffer leak and CIR
       processing stops after a few gaps.
     - high
     - The invalid job still hands its grids to the channel estimator, which
       releases them on the result, counts the CIRs as finished, releases the
       PDP buffer and marks the slot unmeasured.
     - ``sched_sr1_invalid_grid_release``, ``top_gap_window`` (planned)
   * - SR2
     - Carrier 0 is soft reset and its grid is given to carrier 1. The late
       release of carrier 0's job then frees carrier 1's grid, which is
       overwritten while in use.
     - high
     - Each reservation stores its owner (carrier, entry, generation, job) and
       a release is honoured only when it names the current owner.
     - ``sched_sr2_late_release``, formal ownership proof ``sched_owner``,
       ``top_soft_reset_phases`` (planned)
   * - SR3
     - Confirmation jobs fill all 64 queue places. A forward job holding
       grids cannot enqueue its CIR jobs and the confirmation jobs wait for
       the FFT results behind them, a circular wait.
     - high
     - The queue keeps a place for every CIR job whose grid is reserved, and
       32 places are never used by confirm or CP jobs.
     - ``sched_sr3_confirm_fill``, ``top_startup_aligned_search``
       (planned)
   * - SR4
     - Aligned 16-cell burst at 20 MHz with four grids. Each grid pair takes
       longer to turn around than two forward jobs last, and every change of
       transform size adds a pipeline bubble, so the burst runs past the
       capture limit and windows are overwritten.
     - high
     - Eight staging grids and one fixed FFT latency for every size and
       direction. The burst is 49,152 cycles with no idle input and the last
       forward job starts by cycle 47,163 against a limit of 66,875.
     - ``sched_dr3_aligned_16_cells`` (eight grids, FFT model of fixed
       latency), ``fft_latency``, ``fft_mixed``, ``top_load_aligned``
       (planned)
   * - SR5
     - Receiver data symbols whose following reference symbol is masked,
       invalid or dropped wait for an estimate that never comes, so they are
       never output and the equalizer stalls.
     - high
     - Held symbols are equalized at once with the last valid estimate, with
       no time interpolation, and the model does the same.
     - ``top_eq_ref_missing`` (planned)
   * - SD1
     - Three aligned sectors with the confirmation windows placed by the CP
       timing. The windows carry no ramp, so a timing error of tau samples
       turns the channel by 2 pi tau / N per subcarrier, and the joint
       estimate, which takes each channel as constant over 10 or 11
       elements, lets the other roots leak into the detected root's channel.
     - high
     - The model was run with the windows one and two samples off at
       1.4 MHz and 24 samples off at 20 MHz. At two samples the coherent PSS
       check over all 62 elements chose the wrong shift in 19 of 24
       detections, with either channel estimate. The check now sums the
       energies of its coherent sums over the six channel groups, and then
       chooses the right shift in 24 of 24, after which the joint estimate
       gives 24 of 24 right identities at 2 dB or more. At one sample
       (1.4 MHz) 36 of 36 are right and 35 reach 2 dB, at 24 samples
       (20 MHz) 36 of 36 and 35. The slope within a group needs no removal
       at these errors.
     - ``sss_sectors`` (windows 1 and 16 samples late), ``top_sectors_1m4``
   * - SD2
     - Eight 20 ms noise-only runs at 1.4 MHz. A lower SSS threshold lets
       more noise peaks through confirmation, and the expected number of
       false cells depends on the noise-peak rate at ``DETECT_THRESHOLD`` as
       well, which the plan does not give.
     - medium
     - None in the detector. On noise the joint and the element-wise estimate
       give the same confidences (1 of 72 detections at 2 dB, none at 2.5 dB
       in the model). The reset ``DETECT_THRESHOLD`` of 0x6000 is 2.6 times
       the model's largest noise-only sum over eleven cycles (search manual,
       Detection threshold).
     - false-cell runs of the measurement target (planned)
   * - SD3
     - The PSS check chooses shift -1 or +1. One element of two groups falls
       on DC or on k = -32 or +32, is not delivered and was taken as zero
       with the weights of the full group, which leaks about -9 dB of the
       other roots into those groups.
     - low
     - The weight table holds one set per shift, each group solved over the
       elements that the element bus delivers at that shift (3 x 3 x 62
       complex weights). The model solves the same reduced groups.
     - ``sss_all_candidates`` (shifts -1 to +1), ``sss_sectors``
   * - SD4
     - Three aligned sectors at 20 MHz. The detector holds one detection from
       its request, which comes before the first SSS window, to its result,
       and the cell control queues the SSS windows only after the request is
       taken. A second confirmation on the same PSS occurrence therefore
       finds its TDD windows overwritten and is retried from a later peak
       list.
     - medium
     - At 1.4 MHz the capture store still holds the second confirmation's
       windows. Where the earliest SSS window is more than half the store old
       when the detector takes the request, the windows move to the next
       occurrence (control manual, Windows), so they are never queued for
       overwritten samples. Holding the elements of a second detection while
       the first is swept is listed as a known issue.
     - ``top_sectors_1m4``, ``top_sectors_20m``
   * - ER1
     - A cell seeded 0.4 sample late at full load. A command held one slot
       because a window of the cell is still queued adds a slot of loop delay.
       With acquisition gains KP 1/2 and KI 1/16 the delay loop rings and
       grows at two slots of delay.
     - high
     - ``DLL_ACQ`` resets to KP 1/4 and KI 1/32, which settles within about
       40 slots and after lock leaves at most 0.016 sample RMS at zero, one
       and two slots of delay. The model applies a command at the next slot.
     - ``loop_step`` (unit, model vectors), model probe of seed errors;
       top-level run with a held command (planned)
   * - ER2
     - 20 MHz cell with a second path 15 samples late and 3 dB weaker at
       25 dB. The second difference keeps part of that path, so the noise
       reads high, and a path at 46 samples leaks about -12 dB of the signal.
     - medium
     - None in this change. The targets are set on the planted single path,
       where the old noise-region method read up to 14 dB high and the new
       one reads within 0.3 dB. The leak is stated as a limit in the
       channel-estimator manual with its formula and the model's figures,
       and it is listed as a known issue.
     - model probe ``noise_bias`` with delay spread
   * - ER3
     - Pilots wrap from the highest positive subcarrier to the lowest
       negative one. A triple across that wrap spans the whole band and, with
       any timing slope, reads a large part of the signal as noise.
     - medium
     - The pilot history of a port restarts at pilot m = 0, and the two
       triples around DC are completed from the first two pilots of the job.
       A checker asserts 2 N_RB - 2 triples per port and job.
     - ``chanest_noise_edge`` (20 MHz, 25 dB, 0.4 sample timing),
       ``hoh_chan_noise_chk``
   * - ER4
     - The pilots next to DC lie 7 subcarriers apart, so a timing slope
       leaves part of the signal in the two triples around DC.
     - low
     - None needed. At 20 MHz and 0.1 sample of slope the effect is far
       below the noise, and during acquisition it reaches -30 dB of the
       signal in two of 8 (2 N_RB - 2) triples. Stated as a limit.
     - none
   * - ER5
     - The earlier of the parabola and leading-edge fractions is biased
       early at low SNR, and the loop integrates the bias.
     - low
     - Measured in the model at 1.4 MHz and 0 dB with the loop frozen
       (manual figure). The mean error stays far below the targets, so the
       rule is kept.
     - model probe ``review`` figure in the channel-estimator manual
   * - ER6
     - A cell whose frequency pairs are all stale passes the frequency half
       of the lock test on a settled sum that was never written.
     - low
     - Stated: lock needs only the timing part until the first frequency
       pair, as a slot without ``FREQ_VALID`` did before.
     - ``loop_ramp`` and ``loop_holdover`` (slots without a frequency
       measurement)
   * - ER7
     - A one-port cell. The port-1 pilot positions carry data, which the
       second difference reads as noise.
     - low
     - Stated: every tracked cell is taken to transmit ports 0 and 1, as
       before.
     - none
   * - RR1
     - A loop command is taken before its cell's cursor has passed the
       previous command's index m. The new command makes the previous new set
       the old one, so windows still to come before m are rotated with the
       wrong word.
     - high
     - A command waits until the cursor has passed m and no window that reads
       a sample before m is queued or in flight. Windows that read only
       samples at or after m no longer hold a command back.
     - ``sched_loop_cmd_early``, ``sched_loop_cmd``
   * - RR2
     - 16 time-aligned cells at 20 MHz. The channel estimator sends
       measurements without a handshake, and the loops' queue was trusted
       never to refuse one on the strength of the load budget alone.
     - medium
     - The queue has one place per cell, and a checker asserts that no
       measurement of a cell arrives while the cell's previous one waits or
       is served. A burst is served in 1,634 cycles against 86,528 before a
       cell can send again (tracking loop manual).
     - ``meas_aligned_burst``
   * - RR3
     - The CP correlator accumulates all 2,560 positions of a 20 MHz symbol,
       about 2 Mbit, although the PSS position fixes the symbol start to a
       few search samples. For an extended-prefix cell its full-period search
       also returned the symbol after the intended one, so the PSS estimate
       was one symbol late, and averages over several windows were not
       aligned.
     - medium
     - Only N/4 positions per prefix around the start expected from the
       window placement are evaluated, aligned per job for both prefixes,
       and the accumulators shrink to 4 x 1,024 x 96.
     - ``cp_snr``, ``cp_average``, ``cp_metric``, ``cp_half``, ``cp_invalid``
   * - RR4
     - The FFT reorder banks are 2 x 4,096 x 42, twice a 2,048-point
       ping-pong, and the FFT holds about 620 kbit against an estimate of
       330 kbit.
     - low
     - Rows are reused modulo 2,560 and the 1536-point parts use two slots,
       for about 404 kbit. The rest is the cost of the fixed latency and the
       1536-point size (FFT manual).
     - ``fft_reuse``, ``fft_sqnr``, ``fft_latency``
   * - CF1
     - Three aligned sectors at 1.4 MHz and 10 dB. One converter overflow
       sample lies in three of the four CP windows of both confirmations of a
       peak list. The average waits for four valid symbols that never come,
       neither confirmation ends, and both CP contexts stay held, so no later
       confirmation gets a CP result either. A dropped confirmation job or a
       third average on the other carrier stops a confirmation the same way.
     - high
     - The last CP job placed ends the average, with ``valid`` = 0 when it is
       itself invalid. A CP plan waits for one of the two contexts. A
       confirmation not ended by the fourth frame wrap of its carrier is
       rejected, which frees its CP context and the detector.
     - ``cp_invalid``, ``ctrl_confirm_expiry``, ``top_sectors_1m4``
   * - PS1
     - A command in time names m = 2^48 - 100 at 20 MHz, so every window of
       the next slot starts after the index wrap (symbol 0 at index 60). The
       rotator turns them with the new set, because they follow m modulo
       2^48, but a magnitude compare of the start with m tags them with the
       old set. The loop then subtracts a step from an error already measured
       on the latest set. With m = 2^48 - 5,000 the slot straddles the wrap
       and its windows would carry two sets.
     - medium
     - The reader takes the set from the sign of the start less m modulo
       2^48, a 24-bit subtraction of the low halves and a borrowed
       subtraction of the high halves, which is the order the rotator uses.
     - ``sched_loop_cmd_wrap_near`` (m = 2^48 - 100),
       ``sched_loop_cmd_wrap_across`` (m = 2^48 - 5,000), and the one-set
       assertion of ``hoh_chan_slot_chk``
   * - PS2
     - A locked cell's command is held for more than a slot, so its next
       slot is two sets behind and the loops drop the measurement. Reported
       with power and SINR but without ``NO_MEAS`` or ``TIMING_VALID`` and
       with ``HOLDOVER``, the record breaks the interface rules that every
       record with a power has a timing measurement and that ``HOLDOVER``
       marks a slot without a valid measurement.
     - low
     - Such a slot is reported as unmeasured: ``NO_MEAS`` with
       ``EARLIER_SET``, powers coded ``0x8000``. ``EARLIER_SET`` always comes
       with exactly one of ``TIMING_VALID`` and ``NO_MEAS``, which the
       scoreboard checks on every record.
     - ``loop_late`` (slots two sets behind at the loop), the scoreboard's
       record flag check; no top-level run holds a command for more than a
       slot
   * - CR1
     - ``CP_SYMBOLS`` written from 8 to 4 (or 4 to 8) and made active by a
       frame wrap inside an average. The correlator read K again at each
       job's first pair, so a job numbered 3 ended an 8-symbol average 4
       symbols off, later jobs opened a context that never ended, and the
       cell control, which counted the average closed, granted that context
       to another entry.
     - medium
     - The cell control keeps K from the plan and puts it in every job's
       ``slot`` field. The correlator takes K, the symbols before the PSS and
       the end of the average from the job only.
     - ``ctrl_cp_symbols`` (K changed at a wrap inside an average),
       ``cp_average`` (two averages of one carrier with K of 2 and 5)
   * - CR2
     - A 1.4 MHz normal-prefix cell that the prefix rule takes for extended.
       The SSS and PSS windows are placed 5 samples late (up to N/8 at the
       edge of the kept range). The joint PSS channel estimate, the reset
       ``SSS_CFG.SMOOTH``, takes the channel as constant over 11 elements and
       keeps the phase ramp within a group, which costs 2.8 dB of SSS metric
       at 5 samples and 13 dB at N/8.
     - low
     - None in this change. The frame start no longer depends on the rule,
       and the windows stay placed by it. Removing each position's ramp in the
       detector, from the shifts passed with the request, is listed as a
       known issue.
     - none (a wrong-prefix placement in ``sss_sectors`` is planned)
   * - CR3
     - A 1.4 MHz carrier with two entries on one occurrence beside a 20 MHz
       carrier whose entry moved one occurrence. A priority that held off
       every request of the other carrier until the moved entry was served
       kept the idle detector from the second 1.4 MHz entry, whose windows
       then moved too.
     - low
     - The other carrier is held off only from six symbols before the owed
       entry's earliest possible window. A detection started before that
       ends before those windows are captured.
     - ``ctrl_confirm_owed`` (the moved entry detected on the next
       occurrence ahead of the other carrier's second entry, whose windows
       come first), ``ctrl_confirm_carriers``, ``hoh_confirm_seq_chk`` (wait
       bounds)
   * - WR1
     - At 15 MHz the post-FFT common phase takes the window start modulo
       1,536 from the 48-bit index, and 2^48 is 1,024 modulo 1,536. Every
       window after the wrap turns by 2 pi IFO 2/3 against the windows
       before it, so with IFO not a multiple of 3 the slot after the wrap
       gives a frequency error of -2,921 against -3 and the equalized
       elements lose 10 dB of EVM.
     - high
     - The carrier counts index wraps modulo 3 beside the index the
       scheduler reads. Every started capture job carries the count of its
       window start (one less when the start has bit 47 set and the index
       has not), and the post-FFT unit adds twice the count to (n0 >> 9)
       mod 3. Not reviewed apart from the run.
     - ``post_wrap``, ``sched_loop_cmd_wrap_window``,
       ``top_rx_evm_sinr_wrap``
   * - PL1
     - Acquisition at 1.4 MHz with three half-frames a cycle. The list comes at
       15 ms, and a cell whose next PSS is too near for the CP windows is
       confirmed on the occurrence after it, so the SSS result passes 25 ms for
       about 14 % of PSS phases and the first record for about 22 %.
     - medium
     - The reset ``HALF_FRAMES`` is 2, which lists at 10 ms. Planning the CP
       jobs on an occurrence still held in the capture store would bring a
       15 ms list inside 25 ms too. It is a change to the confirmation and is
       not made here.
     - ``top_target_acquisition``, ``measure-target_cold``
   * - PL2
     - A cell of a nearby site on another root, 40 positions (21 us) from a
       cell 11 dB stronger. A side-peak rule across roots drops it in every
       cycle, while the strong cell's own cross-root peaks, within 9 dB of it,
       stay.
     - medium
     - The rule holds between entries of one root only. Cross-root side peaks
       keep their entries, and the SSS test rejects them.
     - ``search_pss_side_peaks`` (the cell 9 dB down on another root is
       listed)
   * - PL3
     - A full list. Side peaks that come before their cell are inserted and
       push the lowest entry out. The cell then removes them, and the entry
       pushed out does not come back in any cycle.
     - medium
     - The list holds 24 entries and hands over the best 16.
     - None that separates 24 held entries from 16 yet. The model and the
       unit test's expected lists hold 24.
   * - PL4
     - A cell 9 dB below a tracked cell at the same timing is listed, but the
       strong cell's ridge peaks within 6 dB rank above it and take both
       confirmations of every list, so the weaker cell is never confirmed.
     - medium
     - None in the search. Cell control passes over an unmatched peak within
       N samples of an entry of its root on the first walk of a list and
       confirms it only on a second walk, after the other unmatched peaks
       (control manual, Peak lists).
     - ``ctrl_confirm_order``, ``model_selfcheck``
   * - PL5
     - A strong cell within 128 positions of the half-frame wrap. A 14-bit
       position difference wraps modulo 16,384, so side peaks across the wrap
       are neither near nor removed.
     - low
     - The difference is taken in 15 signed bits and the distance is cyclic
       over 9,600.
     - ``search_pss_side_peaks`` (cell at 9,590), checker
       ``a_side_peaks_removed``
