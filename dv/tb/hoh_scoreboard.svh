class hoh_scoreboard;
  hoh_axi_memory memory;
  hoh_carrier_sync sync[2];
  hoh_expected_records expected;
  hoh_truth truth;

  // The same cells modelled with their first slot unmeasured. A cell of both sets whose first slot
  // may be measured or not is held to the set that the flags of its first record name.
  hoh_expected_records unmeasured_first;
  bit took_unmeasured[string];

  // ring as firmware set it up
  bit ring_known = 1'b0;
  longint unsigned ring_base;
  int unsigned ring_size;
  int unsigned ring_wr;
  hoh_record slot_record[int unsigned];

  // snapshot requested by firmware
  bit snap_armed = 1'b0;
  longint unsigned snap_base;
  int unsigned snap_cell;
  int unsigned snap_bursts;
  hoh_record snap_record;
  hoh_record last_record;
  hoh_expected_snapshots snapshots;
  hoh_axi_burst snap_parts[$];
  bit snap_record_dropped = 1'b0;
  int unsigned snapshots_checked = 0;
  real snap_worst_db = -1000.0;
  real snap_tolerance_db = -40.0;

  int processed = 0;
  longint previous_b_cycle = -1;
  int last_seq = -1;
  int first_seq = 0;
  int unsigned seq_gaps = 0;
  int unsigned error_bursts = 0;
  int unsigned unmatched = 0;
  int unsigned matched = 0;
  int unsigned exact_latency_checks = 0;
  bit check_model = 1'b1;
  // off for cells found by search, whose loops start from the confirmation and not from the model's seed
  bit check_model_loops = 1'b1;
  // off for synthetic records and bursts, which follow neither the slot and lock rules nor the burst gap
  bit check_slot_rules = 1'b1;
  bit check_burst_gap = 1'b1;
  bit check_truth = 1'b1;
  // PPS_VALID left out where a test drives PPS edges that the model does not see
  logic [6:0] model_flag_mask = 7'h7f;
  hoh_record records[$];
  int entry_cell_id[int];
  int identity_entry[string];

  // lock rule with the reset values of LOCK_WINDOWS, LOCK_ERRORS and LOCK_SINR unless a test programs others
  int lock_slots = LOCK_SLOTS;
  int unlock_slots = UNLOCK_SLOTS;
  int lock_state[string];
  int lock_good_run[string];
  int lock_fail_run[string];
  int lock_last_slot[string];
  int settled_timing[string];
  int settled_freq[string];
  bit settled_timing_used[string];
  bit settled_freq_used[string];

  // downlink subframe mask of each seeded cell, by carrier/identity
  int unsigned cell_mask[string];

  // previous record of each cell beside its model record, and how far the loop rates can part
  hoh_record coast_design[string];
  hoh_record coast_model[string];
  real coast_rate_timing[string];
  real coast_rate_freq[string];
  int unsigned coast_checks = 0;

  // statistics after lock, per carrier
  bit locked_once[string];
  real timing_square[2];
  real freq_square[2];
  int unsigned statistic_count[2];

  function new(hoh_axi_memory memory, hoh_carrier_sync sync0, hoh_carrier_sync sync1 = null);
    this.memory = memory;
    sync[0] = sync0;
    sync[1] = sync1;
    foreach (timing_square[c]) begin
      timing_square[c] = 0.0;
      freq_square[c] = 0.0;
      statistic_count[c] = 0;
    end
  endfunction

  function void set_ring(longint unsigned base, int unsigned size);
    ring_known = 1'b1;
    ring_base = base;
    ring_size = size;
    ring_wr = 0;
    slot_record.delete();
  endfunction

  // after a reset of the design: numbering and ring start over
  function void restart();
    last_seq = -1;
    first_seq = 0;
    seq_gaps = 0;
    error_bursts = 0;
    previous_b_cycle = -1;
    snap_armed = 1'b0;
    slot_record.delete();
    identity_entry.delete();
    lock_state.delete();
    lock_good_run.delete();
    lock_fail_run.delete();
    lock_last_slot.delete();
    coast_design.delete();
    coast_model.delete();
    coast_rate_timing.delete();
    coast_rate_freq.delete();
    ring_wr = 0;
  endfunction

  function void arm_snapshot(longint unsigned base, int unsigned planted);
    snap_armed = 1'b1;
    snap_base = base;
    snap_cell = planted;
    snap_bursts = 0;
    snap_record = null;
    snap_record_dropped = 1'b0;
    snap_parts.delete();
  endfunction

  // take every burst captured since the last call
  function void process();
    while (processed < memory.bursts.size()) begin
      take(memory.bursts[processed]);
      processed++;
    end
  endfunction

  function void take(hoh_axi_burst burst);
    longint unsigned address;
    longint unsigned ring_end;
    address = burst.address;
    ring_end = ring_base + 64 * longint'(ring_size);
    if (snap_armed && address >= snap_base && address < snap_base + 17 * 64) take_snapshot(burst);
    else if (ring_known && address >= ring_base && address < ring_end) take_record(burst);
    else hoh_tb_log::fail("burst_target", $sformatf("burst %0d to 0x%010x hits neither ring nor snapshot",
                                                    burst.number, address));
    previous_b_cycle = burst.b_cycle;
  endfunction

  function void take_record(hoh_axi_burst burst);
    hoh_record record;
    int unsigned slot;
    slot = (burst.address - ring_base) / 64;
    void'(hoh_tb_log::check(slot == ring_wr, "ring_address",
                            $sformatf("burst %0d to slot %0d, RING_WR should be %0d", burst.number, slot, ring_wr)));
    void'(hoh_tb_log::check(!$isunknown({burst.data[0], burst.data[1], burst.data[2], burst.data[3], burst.data[4],
                                         burst.data[5], burst.data[6], burst.data[7]}), "record_known",
                            $sformatf("burst %0d carries unknown bits", burst.number)));
    record = hoh_record::decode(burst.data);
    record.burst = burst.number;
    record.aw_first_cycle = burst.aw_first_cycle;
    record.b_cycle = burst.b_cycle;
    check_sequence(record);
    check_latency(record);
    if (burst.resp != AXI_OKAY) error_bursts++;
    if (burst.resp == AXI_OKAY) begin
      void'(hoh_tb_log::check(!slot_record.exists(slot), "ring_unread_slot",
                              $sformatf("burst %0d overwrites unread slot %0d", burst.number, slot)));
      slot_record[slot] = record;
      ring_wr = (ring_wr + 1) % ring_size;
      check_record(record);
      records.push_back(record);
      last_record = record;
    end
  endfunction

  // firmware read a slot: it must hold what the burst wrote
  function void consume(int unsigned slot);
    logic [63:0] word;
    if (!slot_record.exists(slot)) begin
      hoh_tb_log::fail("ring_consume", $sformatf("firmware reads slot %0d, which holds no record", slot));
      return;
    end
    for (int n = 0; n < 8; n++) begin
      word = memory.read_word(ring_base + 64 * slot + 8 * n);
      void'(hoh_tb_log::check(word === slot_record[slot].word(n), "ring_contents",
                              $sformatf("slot %0d word %0d is 0x%016x, burst wrote 0x%016x", slot, n, word,
                                        slot_record[slot].word(n))));
    end
    slot_record.delete(slot);
  endfunction

  function void check_sequence(hoh_record record);
    int seq;
    seq = record.fields.w0.seq_number;
    if (last_seq < 0) first_seq = seq;
    if (last_seq >= 0) begin
      int step;
      step = (seq - last_seq + 65536) % 65536;
      void'(hoh_tb_log::check(step != 0, "record_sequence", $sformatf("sequence number %0d repeated", seq)));
      if (step > 1) seq_gaps += step - 1;
    end
    last_seq = seq;
  endfunction

  // numbers missing from the ring, before, between and after the written records, must be the
  // records the drop counters account for
  function void check_drops(int unsigned dropped_total, int unsigned seq_next);
    int unsigned missing;
    missing = seq_gaps + error_bursts;
    if (last_seq < 0) missing += seq_next;
    else missing += first_seq + (seq_next - last_seq - 1 + 65536) % 65536;
    void'(hoh_tb_log::check(missing == dropped_total, "record_drops",
                            $sformatf("%0d numbers missing or answered with an error, counters hold %0d drops", missing,
                                      dropped_total)));
  endfunction

  // The burst of a record rises D_bw cycles after the nominal tick of last_index, or 4 cycles after the
  // previous B handshake when that came 1 to 3 cycles before the release. A record released while a
  // burst was outstanding waited in the queue and only has lower bounds.
  function void check_latency(hoh_record record);
    hoh_tick_grid grid;
    longint release_cycle;
    longint expected_cycle;
    grid = (sync[record.fields.w0.carrier] == null) ? null : sync[record.fields.w0.carrier].grid;
    if (grid == null) begin
      hoh_tb_log::fail("record_latency", $sformatf("no tick grid for carrier %0d", record.fields.w0.carrier));
      return;
    end
    void'(hoh_tb_log::check(record.fields.w0.bw == grid.bw, "record_bw",
                            $sformatf("bw %0d on a carrier running %0d", record.fields.w0.bw, grid.bw)));
    release_cycle = grid.index_tick(record.fields.w7.last_index) + bw_record_latency(grid.bw);
    void'(hoh_tb_log::check(record.aw_first_cycle >= release_cycle, "record_latency",
                            $sformatf("%s: awvalid in cycle %0d, before its release in %0d", record.describe(),
                                      record.aw_first_cycle, release_cycle)));
    if (check_burst_gap && previous_b_cycle >= 0)
      void'(hoh_tb_log::check(record.aw_first_cycle >= previous_b_cycle + 4, "axi_aw_gap",
                              $sformatf("%s: awvalid in cycle %0d, B of the previous burst in %0d", record.describe(),
                                        record.aw_first_cycle, previous_b_cycle)));
    if (previous_b_cycle < release_cycle) begin
      exact_latency_checks++;
      expected_cycle = (previous_b_cycle >= 0 && previous_b_cycle + 4 > release_cycle) ? previous_b_cycle + 4 : release_cycle;
      void'(hoh_tb_log::check(record.aw_first_cycle - expected_cycle <= TOL_LATENCY_CYCLES, "record_latency",
                              $sformatf("%s: awvalid in cycle %0d, %0d cycles after its release", record.describe(),
                                        record.aw_first_cycle, record.aw_first_cycle - release_cycle)));
    end
  endfunction

  function void check_record(hoh_record record);
    hoh_rec_w0_t w0;
    w0 = record.fields.w0;
    void'(hoh_tb_log::check(record.reserved_clear(), "record_reserved", record.describe()));
    void'(hoh_tb_log::check(w0.slot < 20, "record_slot", record.describe()));
    if (entry_cell_id.exists(8 * w0.carrier + w0.entry))
      void'(hoh_tb_log::check(entry_cell_id[8 * w0.carrier + w0.entry] == w0.cell_id, "record_identity",
                              $sformatf("%s: entry holds cell %0d", record.describe(),
                                        entry_cell_id[8 * w0.carrier + w0.entry])));
    check_single_entry(record);
    if (check_slot_rules) begin
      check_frame_slot(record);
      check_lock_rule(record);
    end
    check_flags(record);
    if (unmeasured_first != null) choose_alternative(record);
    if (check_model) compare_model(record);
    if (check_truth && truth != null) compare_truth(record);
  endfunction

  // the last reference window lies inside the slot the record names, in the frame it names
  function void check_frame_slot(hoh_record record);
    longint unsigned offset;
    longint unsigned slot_samples;
    slot_samples = bw_slot_samples(record.fields.w0.bw);
    offset = (longint'(record.fields.w7.last_index) - longint'(record.fields.w1.frame_start)) & INDEX_MASK;
    void'(hoh_tb_log::check(offset < 20 * slot_samples && offset / slot_samples == record.fields.w0.slot, "record_frame_slot",
                            $sformatf("%s: last_index %0d samples after frame_start", record.describe(), offset)));
  endfunction

  // a cell is tracked by one entry of its carrier only
  function void check_single_entry(hoh_record record);
    string identity;
    identity = $sformatf("%0d/%0d", record.fields.w0.carrier, record.fields.w0.cell_id);
    if (!identity_entry.exists(identity)) identity_entry[identity] = record.fields.w0.entry;
    void'(hoh_tb_log::check(identity_entry[identity] == record.fields.w0.entry, "record_one_entry",
                            $sformatf("%s: cell already tracked by entry %0d", record.describe(), identity_entry[identity])));
  endfunction

  // settled sum of the tracking-loop manual, eight times a leaky mean, 20-bit signed and saturating
  static function int settle(int sum, bit used, int error);
    longint next;
    next = used ? longint'(sum) - longint'(sum >>> 3) + longint'(error) : 8 * longint'(error);
    if (next > 524287) next = 524287;
    if (next < -524288) next = -524288;
    return int'(next);
  endfunction

  static function bit bounded(int value, int limit);
    return value <= limit && -value <= limit;
  endfunction

  // The state a record should carry follows from the cell's earlier records, so the rule is checked
  // only over an unbroken run of slots from the cell's first record.
  function void check_lock_rule(hoh_record record);
    hoh_rec_w0_t w0;
    string cell_key;
    bit measured;
    bit good;
    int state;
    w0 = record.fields.w0;
    cell_key = $sformatf("%0d/%0d", w0.carrier, w0.cell_id);
    if (!lock_state.exists(cell_key)) begin
      lock_state[cell_key] = LOCK_ACQUIRING;
      lock_good_run[cell_key] = 0;
      lock_fail_run[cell_key] = 0;
      settled_timing[cell_key] = 0;
      settled_freq[cell_key] = 0;
      settled_timing_used[cell_key] = 1'b0;
      settled_freq_used[cell_key] = 1'b0;
    end else if (lock_state[cell_key] < 0 || (lock_last_slot[cell_key] + 1) % 20 != w0.slot) begin
      lock_state[cell_key] = -1;
      lock_last_slot[cell_key] = w0.slot;
      return;
    end
    lock_last_slot[cell_key] = w0.slot;

    // a masked slot leaves the runs as they are
    if (cell_mask.exists(cell_key) && !cell_mask[cell_key][w0.slot / 2]) begin
      state = lock_state[cell_key];
      if (state == LOCK_LOCKED || state == LOCK_HOLDOVER) state = LOCK_HOLDOVER;
      lock_state[cell_key] = state;
      void'(hoh_tb_log::check(int'(w0.lock) == state, "lock_rule",
                              $sformatf("%s: lock %0d expected in a masked subframe", record.describe(), state)));
      return;
    end

    measured = !record.flag(REC_FLAG_NO_MEAS);
    if (measured) begin
      settled_timing[cell_key] = settle(settled_timing[cell_key], settled_timing_used[cell_key],
                                        int'($signed(record.fields.w6.timing_error)));
      settled_timing_used[cell_key] = 1'b1;
    end
    if (record.flag(REC_FLAG_FREQ_VALID)) begin
      settled_freq[cell_key] = settle(settled_freq[cell_key], settled_freq_used[cell_key],
                                      int'($signed(record.fields.w6.freq_error)));
      settled_freq_used[cell_key] = 1'b1;
    end
    good = measured && bounded(settled_timing[cell_key], 8 * LOCK_TIMING_Q8)
           && bounded(settled_freq[cell_key], 8 * LOCK_FREQ_Q16)
           && $signed(record.fields.w5.sinr) >= LOCK_SINR_Q8;
    state = lock_state[cell_key];
    if (state == LOCK_ACQUIRING || state == LOCK_LOST) begin
      lock_good_run[cell_key] = good ? lock_good_run[cell_key] + 1 : 0;
      if (lock_good_run[cell_key] >= lock_slots) begin
        state = LOCK_LOCKED;
        lock_fail_run[cell_key] = 0;
      end
    end else begin
      lock_fail_run[cell_key] = good ? 0 : lock_fail_run[cell_key] + 1;
      lock_good_run[cell_key] = 0;
      if (lock_fail_run[cell_key] >= unlock_slots) state = LOCK_LOST;
      else state = measured ? LOCK_LOCKED : LOCK_HOLDOVER;
    end
    lock_state[cell_key] = state;
    void'(hoh_tb_log::check(int'(w0.lock) == state, "lock_rule",
                            $sformatf("%s: lock %0d expected from the cell's earlier records", record.describe(), state)));
  endfunction

  function void check_flags(hoh_record record);
    hoh_record_t f;
    f = record.fields;
    if (!record.flag(REC_FLAG_TIMING_VALID))
      void'(hoh_tb_log::check(f.w6.timing_error == 0, "record_flags", {"timing_error without TIMING_VALID: ",
                                                                       record.describe()}));
    if (!record.flag(REC_FLAG_FREQ_VALID))
      void'(hoh_tb_log::check(f.w6.freq_error == 0, "record_flags", {"freq_error without FREQ_VALID: ",
                                                                     record.describe()}));
    if (record.flag(REC_FLAG_NO_MEAS))
      void'(hoh_tb_log::check(f.w5.rs_power == 16'h8000 && f.w5.noise == 16'h8000 && f.w5.sinr == 16'h8000
                              && f.w5.delay_spread == 0, "record_flags", {"powers with NO_MEAS: ", record.describe()}));
    else begin
      // a difference beyond 16 bits is taken as saturated, which the record layout leaves open
      int difference;
      int sinr;
      bit ok;
      difference = int'(f.w5.rs_power) - int'(f.w5.noise);
      sinr = int'(f.w5.sinr);
      if (difference > 32767) ok = (sinr == 32767);
      else if (difference < -32768) ok = (sinr <= -32767);
      else ok = (sinr == difference);
      void'(hoh_tb_log::check(ok, "record_sinr", {"sinr is not rs_power - noise: ", record.describe()}));
    end
    if (record.flag(REC_FLAG_INVALID) || record.flag(REC_FLAG_DEADLINE))
      void'(hoh_tb_log::check(record.flag(REC_FLAG_NO_MEAS), "record_flags", {"invalid or dropped window without NO_MEAS: ",
                                                                              record.describe()}));
    if (!record.flag(REC_FLAG_PPS_VALID))
      void'(hoh_tb_log::check(f.w2.pps_count == 0 && f.w2.pps_phase == 0 && f.w3.pps_offset == 0, "record_flags",
                              {"PPS fields without PPS_VALID: ", record.describe()}));
    // a slot on an earlier set is used with its errors corrected, or not at all
    if (record.flag(REC_FLAG_EARLIER_SET))
      void'(hoh_tb_log::check(record.flag(REC_FLAG_NO_MEAS) != record.flag(REC_FLAG_TIMING_VALID), "record_flags",
                              {"EARLIER_SET needs either TIMING_VALID or NO_MEAS: ", record.describe()}));
  endfunction

  function hoh_expected_records model_set(int c, int unsigned cell_id);
    string cell_key;
    cell_key = $sformatf("%0d/%0d", c, cell_id);
    return (took_unmeasured.exists(cell_key) && took_unmeasured[cell_key]) ? unmeasured_first : expected;
  endfunction

  function hoh_record model_record(hoh_record record);
    hoh_expected_records set;
    set = model_set(record.fields.w0.carrier, record.fields.w0.cell_id);
    if (set == null || !set.by_key.exists(record.key())) return null;
    return set.by_key[record.key()];
  endfunction

  // The cell's first record must be the first slot of both sets. TIMING_VALID keeps the cell on
  // the set that measures that slot and NO_MEAS moves it to the set that starts a slot later.
  function void choose_alternative(hoh_record record);
    hoh_record measured;
    hoh_record unmeasured;
    hoh_record first_measured;
    string cell_key;
    bit no_meas;
    int c;
    c = record.fields.w0.carrier;
    cell_key = $sformatf("%0d/%0d", c, record.fields.w0.cell_id);
    if (took_unmeasured.exists(cell_key)) return;
    unmeasured = unmeasured_first.first(c, record.fields.w0.cell_id);
    if (unmeasured == null) return;
    measured = expected.first(c, record.fields.w0.cell_id);
    no_meas = record.flag(REC_FLAG_NO_MEAS);
    took_unmeasured[cell_key] = no_meas;
    void'(hoh_tb_log::check(measured != null && record.key() == measured.key() && record.key() == unmeasured.key()
                            && record.flag(REC_FLAG_TIMING_VALID) != no_meas, "model_alternative",
                            $sformatf("%s: first record of the cell, the model's first slot %0d with last_index %0d",
                                      record.describe(), unmeasured.fields.w0.slot, unmeasured.fields.w7.last_index)));
    first_measured = model_set(c, record.fields.w0.cell_id).first(c, record.fields.w0.cell_id, 1'b1);
    hoh_tb_log::note($sformatf("carrier %0d cell %0d: first record of slot %0d has %s, held to the model whose first measured slot is %0d",
                               c, record.fields.w0.cell_id, record.fields.w0.slot, no_meas ? "NO_MEAS" : "TIMING_VALID",
                               (first_measured == null) ? -1 : int'(first_measured.fields.w0.slot)));
  endfunction

  function void compare_model(hoh_record record);
    hoh_record model;
    hoh_record_t e;
    hoh_record_t a;
    longint difference;
    longint unsigned word_difference;
    model = (expected == null) ? null : model_record(record);
    if (model == null) begin
      unmatched++;
      return;
    end
    matched++;
    e = model.fields;
    a = record.fields;
    void'(hoh_tb_log::check(e.w0.cell_id == a.w0.cell_id && e.w0.slot == a.w0.slot && e.w0.extended_cp == a.w0.extended_cp
                            && e.w0.tdd == a.w0.tdd && e.w0.bw == a.w0.bw && e.w7.last_index == a.w7.last_index,
                            "model_exact", {"model ", model.describe(), " design ", record.describe()}));
    void'(hoh_tb_log::check((e.w0.flags[6:0] & model_flag_mask) == (a.w0.flags[6:0] & model_flag_mask), "model_flags",
                            {"model ", model.describe(), " design ", record.describe()}));
    if (!a.w0.flags[REC_FLAG_NO_MEAS] && !e.w0.flags[REC_FLAG_NO_MEAS]) begin
      void'(near(a.w5.rs_power, e.w5.rs_power, TOL_RS_POWER, "model_rs_power", record));
      void'(near(a.w5.noise, e.w5.noise, TOL_NOISE, "model_noise", record));
      void'(near(a.w5.sinr, e.w5.sinr, TOL_SINR, "model_sinr", record));
      if (longint'($signed(e.w5.sinr)) >= SPREAD_MIN_SINR)
        void'(near($signed({1'b0, a.w5.delay_spread}), $signed({1'b0, e.w5.delay_spread}), TOL_DELAY_SPREAD,
                     "model_delay_spread", record));
    end
    if (!check_model_loops) return;
    void'(hoh_tb_log::check(e.w0.lock == a.w0.lock, "model_lock", {"model ", model.describe(), " design ", record.describe()}));
    difference = record.timing_q8() - model.timing_q8();
    void'(hoh_tb_log::check(difference <= TOL_FRAME_Q8 && difference >= -TOL_FRAME_Q8, "model_frame_start",
                            $sformatf("%s: %0d/256 sample from the model", record.describe(), difference)));
    difference = longint'($signed(a.w4.freq_offset)) - longint'($signed(e.w4.freq_offset));
    void'(hoh_tb_log::check(difference <= TOL_FREQ_Q16 && difference >= -TOL_FREQ_Q16, "model_freq_offset",
                            $sformatf("%s: %0d/65536 subcarrier from the model", record.describe(), difference)));
    word_difference = (longint'(a.w4.freq_word) - longint'(e.w4.freq_word)) & 64'hffff_ffff;
    if (word_difference >= 64'h8000_0000) word_difference = 64'h1_0000_0000 - word_difference;
    void'(hoh_tb_log::check(word_difference <= TOL_FREQ_WORD, "model_freq_word", record.describe()));
    check_coast(record, model);
    if (a.w0.flags[REC_FLAG_TIMING_VALID] && e.w0.flags[REC_FLAG_TIMING_VALID])
      void'(near(a.w6.timing_error, e.w6.timing_error, TOL_TIMING_ERROR, "model_timing_error", record));
    if (a.w0.flags[REC_FLAG_FREQ_VALID] && e.w0.flags[REC_FLAG_FREQ_VALID])
      void'(near(a.w6.freq_error, e.w6.freq_error, TOL_FREQ_ERROR, "model_freq_error", record));
    void'(hoh_tb_log::check($signed(a.w3.pps_offset) - $signed(a.w1.frame_start) ==
                            $signed(e.w3.pps_offset) - $signed(e.w1.frame_start) || !a.w0.flags[REC_FLAG_PPS_VALID],
                            "model_pps_offset", record.describe()));
  endfunction

  static function longint wrapped_q8(longint difference);
    longint span;
    span = longint'(1) << (INDEX_W + 8);
    difference = difference % span;
    if (difference >= span / 2) difference -= span;
    if (difference < -span / 2) difference += span;
    return difference;
  endfunction

  // The step of an unmeasured record from the cell's previous slot against the model's step, which
  // a held value fails once the rates have built up.
  function void check_coast(hoh_record record, hoh_record model);
    hoh_record previous;
    hoh_record previous_model;
    string cell_key;
    longint step;
    longint model_step;
    longint word_step;
    longint model_word_step;
    real word_scale;
    cell_key = $sformatf("%0d/%0d", record.fields.w0.carrier, record.fields.w0.cell_id);
    if (!coast_rate_timing.exists(cell_key)) begin
      coast_rate_timing[cell_key] = 0.0;
      coast_rate_freq[cell_key] = 0.0;
    end
    if (coast_design.exists(cell_key) && (coast_design[cell_key].fields.w0.slot + 1) % 20 == record.fields.w0.slot
        && record.flag(REC_FLAG_NO_MEAS) && model.flag(REC_FLAG_NO_MEAS)) begin
      previous = coast_design[cell_key];
      previous_model = coast_model[cell_key];
      step = wrapped_q8(record.timing_q8() - previous.timing_q8());
      model_step = wrapped_q8(model.timing_q8() - previous_model.timing_q8());
      void'(hoh_tb_log::check(real'(step - model_step) <= TOL_COAST_STEP + coast_rate_timing[cell_key]
                              && real'(model_step - step) <= TOL_COAST_STEP + coast_rate_timing[cell_key], "model_coast",
                              $sformatf("%s: frame start moved %0d/256 sample from slot %0d, the model's %0d/256",
                                        record.describe(), step, previous.fields.w0.slot, model_step)));
      step = longint'($signed(record.fields.w4.freq_offset)) - longint'($signed(previous.fields.w4.freq_offset));
      model_step = longint'($signed(model.fields.w4.freq_offset)) - longint'($signed(previous_model.fields.w4.freq_offset));
      void'(hoh_tb_log::check(real'(step - model_step) <= TOL_COAST_STEP + coast_rate_freq[cell_key]
                              && real'(model_step - step) <= TOL_COAST_STEP + coast_rate_freq[cell_key], "model_coast",
                              $sformatf("%s: freq_offset moved %0d/65536 from slot %0d, the model's %0d/65536",
                                        record.describe(), step, previous.fields.w0.slot, model_step)));
      word_step = longint'($signed(record.fields.w4.freq_word - previous.fields.w4.freq_word));
      model_word_step = longint'($signed(model.fields.w4.freq_word - previous_model.fields.w4.freq_word));
      word_scale = 65536.0 / real'(bw_fft_points(hoh_bw_e'(record.fields.w0.bw)));
      void'(hoh_tb_log::check(real'(word_step - model_word_step) <= TOL_COAST_STEP + (coast_rate_freq[cell_key] + 1.0) * word_scale
                              && real'(model_word_step - word_step) <= TOL_COAST_STEP + (coast_rate_freq[cell_key] + 1.0) * word_scale,
                              "model_coast", $sformatf("%s: freq_word moved %0d from slot %0d, the model's %0d",
                                                       record.describe(), word_step, previous.fields.w0.slot, model_word_step)));
      coast_checks++;
    end

    // a loop that updated on one side only leaves its rate unbounded
    if (record.flag(REC_FLAG_TIMING_VALID) != model.flag(REC_FLAG_TIMING_VALID)) coast_rate_timing[cell_key] = 1.0e9;
    else if (record.flag(REC_FLAG_TIMING_VALID))
      coast_rate_timing[cell_key] += LOOP_KI_MAX * (1.0 + magnitude(real'($signed(record.fields.w6.timing_error))
                                                                    - real'($signed(model.fields.w6.timing_error))));
    if (record.flag(REC_FLAG_FREQ_VALID) != model.flag(REC_FLAG_FREQ_VALID)) coast_rate_freq[cell_key] = 1.0e9;
    else if (record.flag(REC_FLAG_FREQ_VALID))
      coast_rate_freq[cell_key] += LOOP_KI_MAX * (1.0 + magnitude(real'($signed(record.fields.w6.freq_error))
                                                                  - real'($signed(model.fields.w6.freq_error))));
    coast_design[cell_key] = record;
    coast_model[cell_key] = model;
  endfunction

  // the coverage simulator has no $abs
  static function real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  function bit near(longint actual, longint wanted, longint tolerance, string name, hoh_record record);
    return hoh_tb_log::check(actual - wanted <= tolerance && wanted - actual <= tolerance, name,
                             $sformatf("%s: %0d against the model's %0d", record.describe(), actual, wanted));
  endfunction

  // error against the planted first path, in samples, wrapped to the nearest frame
  function real timing_error(hoh_record record, hoh_truth_cell planted);
    longint difference;
    longint frame;
    frame = longint'(bw_slot_samples(record.fields.w0.bw)) * 20;
    difference = longint'((longint'(record.fields.w1.frame_start) - longint'(planted.first_index)) & INDEX_MASK);
    if (difference >= longint'(INDEX_MASK >> 1)) difference -= longint'(INDEX_MASK) + 1;
    difference = difference % frame;
    if (difference > frame / 2) difference -= frame;
    if (difference < -frame / 2) difference += frame;
    return real'(difference) + real'(record.fields.w1.frame_frac) / 256.0 - planted.first_frac;
  endfunction

  function void compare_truth(hoh_record record);
    hoh_truth_cell planted;
    real timing;
    real frequency;
    string cell_key;
    int c;
    c = record.fields.w0.carrier;
    planted = truth.find(c, record.fields.w0.cell_id);
    if (!hoh_tb_log::check(planted != null, "truth_identity", {"no such planted cell: ", record.describe()})) return;
    void'(hoh_tb_log::check(planted.extended_cp == record.fields.w0.extended_cp && planted.tdd == record.fields.w0.tdd,
                            "truth_frame_type", record.describe()));
    cell_key = $sformatf("%0d/%0d", c, record.fields.w0.cell_id);
    if (record.fields.w0.lock == LOCK_LOCKED) locked_once[cell_key] = 1'b1;
    if (!locked_once.exists(cell_key) || record.fields.w0.flags[REC_FLAG_NO_MEAS]) return;
    timing = timing_error(record, planted);
    frequency = real'($signed(record.fields.w4.freq_offset)) / 65536.0 - planted.freq_offset;
    void'(hoh_tb_log::check(timing * 256.0 <= TRUTH_FRAME_Q8 && -timing * 256.0 <= TRUTH_FRAME_Q8, "truth_frame_start",
                            $sformatf("%s: %.4f samples from the planted first path", record.describe(), timing)));
    void'(hoh_tb_log::check(frequency * 65536.0 <= TRUTH_FREQ_Q16 && -frequency * 65536.0 <= TRUTH_FREQ_Q16,
                            "truth_freq_offset",
                            $sformatf("%s: %.5f subcarrier from the planted offset", record.describe(), frequency)));
    timing_square[c] += timing * timing;
    freq_square[c] += frequency * frequency;
    statistic_count[c]++;
  endfunction

  function real timing_rms(int c);
    return (statistic_count[c] == 0) ? -1.0 : $sqrt(timing_square[c] / statistic_count[c]);
  endfunction

  function real freq_rms(int c);
    return (statistic_count[c] == 0) ? -1.0 : $sqrt(freq_square[c] / statistic_count[c]);
  endfunction

  function void take_snapshot(hoh_axi_burst burst);
    int unsigned part;
    part = (burst.address - snap_base) / 64;
    void'(hoh_tb_log::check(part == snap_bursts, "snapshot_order",
                            $sformatf("snapshot burst %0d at part %0d", snap_bursts, part)));
    if (part == 0) begin
      snap_parts.delete();
      snap_record = null;

      // the header follows the record of the same slot, or replaces it when the full ring dropped it
      if (snap_record_dropped) begin
        int step;
        step = (int'(burst.data[0][15:0]) - last_seq + 65536) % 65536;
        void'(hoh_tb_log::check(last_seq < 0 || (step >= 1 && step < 64), "snapshot_dropped_record",
                                $sformatf("header sequence number %0d after the last written %0d", burst.data[0][15:0],
                                          last_seq)));
        void'(hoh_tb_log::check(8 * burst.data[0][25] + burst.data[0][28:26] == snap_cell, "snapshot_cell",
                                $sformatf("header 0x%016x", burst.data[0])));
      end else begin
        void'(hoh_tb_log::check(last_record != null && previous_b_cycle == last_record.b_cycle, "snapshot_after_record",
                                "snapshot does not follow its record"));
        if (last_record != null) begin
          snap_record = last_record;
          void'(hoh_tb_log::check(burst.data[0] == (last_record.word(0) & 64'h0000_001f_1fff_ffff)
                                  && burst.data[1] == last_record.word(1), "snapshot_header",
                                  $sformatf("header 0x%016x 0x%016x after %s", burst.data[0], burst.data[1],
                                            last_record.describe())));
          void'(hoh_tb_log::check(8 * last_record.fields.w0.carrier + last_record.fields.w0.entry == snap_cell,
                                  "snapshot_cell", last_record.describe()));
          void'(hoh_tb_log::check(burst.data[2][31:16] == bw_cir_points(last_record.fields.w0.bw), "snapshot_cir_size",
                                  $sformatf("CIR size %0d", burst.data[2][31:16])));
        end
      end
      void'(hoh_tb_log::check(burst.data[0][63:37] == 0 && burst.data[0][31:29] == 0
                              && (burst.data[3] | burst.data[4] | burst.data[5] | burst.data[6] | burst.data[7]) == 0,
                              "snapshot_header_zero", $sformatf("header 0x%016x", burst.data[0])));
    end
    snap_parts.push_back(burst);
    snap_bursts++;
    if (snap_bursts == 17) begin
      snap_armed = 1'b0;
      if (snapshots != null && snap_parts.size() == 17 && snap_parts[16].resp == AXI_OKAY) check_snapshot_taps();
    end
  endfunction

  // tap j of CIR q against the model's tap first_tap + j, with the block exponent applied
  function void check_snapshot_taps();
    logic [63:0] header[3];
    hoh_snapshot_expected model;
    int first_tap;
    int points;
    int model_first;
    header[0] = snap_parts[0].data[0];
    header[1] = snap_parts[0].data[1];
    header[2] = snap_parts[0].data[2];
    first_tap = int'($signed(header[2][15:0]));
    points = int'(header[2][31:16]);
    if (snap_record != null) model = snapshots.by_key.exists(snap_record.key()) ? snapshots.by_key[snap_record.key()] : null;
    else model = snapshots.find_slot(header[0][25], header[0][24:16], header[1][47:0], header[0][36:32],
                                     bw_slot_samples(sync[header[0][25]].grid.bw));
    if (!hoh_tb_log::check(model != null, "snapshot_taps", $sformatf("no model CIR for the slot of header 0x%016x", header[0])))
      return;
    void'(hoh_tb_log::check(points == model.points, "snapshot_cir_size", $sformatf("CIR size %0d, model %0d", points,
                                                                                 model.points)));
    model_first = model.first_tap();
    void'(hoh_tb_log::check(first_tap == model_first || (model.near_whole_tap() && (first_tap - model_first == 1
                                                                                    || model_first - first_tap == 1)),
                            "snapshot_first_tap", $sformatf("first_tap %0d, model first path %.3f", first_tap,
                                                            model.first_path)));
    for (int q = 0; q < 4; q++) begin
      real error;
      real energy;
      real ratio_db;
      int exponent;
      exponent = int'($signed(header[2][32+8*q+:8]));
      error = 0.0;
      energy = 0.0;
      for (int j = 0; j < 64; j++) begin
        logic [31:0] half;
        real re;
        real im;
        int tap;
        half = snap_parts[1 + 4 * q + j / 16].data[(j % 16) / 2][32 * (j % 2)+:32];
        re = real'($signed(half[15:0])) * (2.0 ** exponent);
        im = real'($signed(half[31:16])) * (2.0 ** exponent);
        tap = ((first_tap + j) % points + points) % points;
        error += (re - model.re[q][tap]) ** 2 + (im - model.im[q][tap]) ** 2;
        energy += model.re[q][tap] ** 2 + model.im[q][tap] ** 2;
      end
      ratio_db = (energy > 0.0) ? 10.0 * $log10(error / energy + 1e-30) : 0.0;
      if (ratio_db > snap_worst_db) snap_worst_db = ratio_db;
      void'(hoh_tb_log::check(energy > 0.0 && ratio_db <= snap_tolerance_db, "snapshot_taps",
                              $sformatf("CIR %0d of header 0x%016x: error %.1f dB below the model's taps", q, header[0],
                                        -ratio_db)));
    end
    snapshots_checked++;
  endfunction

  // every ring record beside the model's record of the same slot, for reading a failure
  function void dump(string path);
    int handle;
    handle = $fopen(path, "w");
    if (handle == 0) return;
    foreach (records[n]) begin
      $fdisplay(handle, "design %s burst %0d aw %0d", records[n].describe(), records[n].burst, records[n].aw_first_cycle);
      if (expected != null && model_record(records[n]) != null)
        $fdisplay(handle, "model  %s", model_record(records[n]).describe());
    end
    $fclose(handle);
  endfunction

  function void summary();
    hoh_tb_log::note($sformatf("scoreboard: %0d records, %0d against the model, %0d not in the model, %0d exact latency checks",
                               records.size(), matched, unmatched, exact_latency_checks));
    if (snapshots_checked > 0)
      hoh_tb_log::note($sformatf("scoreboard: %0d snapshots against the model, worst CIR error %.1f dB below its taps",
                                 snapshots_checked, -snap_worst_db));
    for (int c = 0; c < 2; c++)
      if (statistic_count[c] > 0)
        hoh_tb_log::note($sformatf("carrier %0d after lock: %0d records, timing RMS %.4f sample, frequency RMS %.5f subcarrier",
                                   c, statistic_count[c], timing_rms(c), freq_rms(c)));
  endfunction
endclass
