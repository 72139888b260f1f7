// 25 ms at 337.92 MHz
localparam longint ACQUISITION_CYCLES = 8_448_000;
localparam real ACQUISITION_TIMING = 0.5;
localparam int unsigned ACQUISITION_TRIALS = 8;
localparam int unsigned ACQUISITION_GOOD = 7;
// after the last modelled record, against 168,960 cycles to the next
localparam longint MODELLED_MARGIN = 40_000;

// three paths at 0, s and 3s samples, or a single path
class hoh_target_cell extends hoh_cell_spec;
  real spread_samples = 0.0;

  virtual function string taps_json();
    if (paths == PATHS_SINGLE) return "[[0.0, 0.0]]";
    return $sformatf("[[0.0, -3.0], [%.4f, 0.0], [%.4f, -6.0]]", spread_samples, 3.0 * spread_samples);
  endfunction

  function void take(hoh_cell_spec drawn);
    cell_id = drawn.cell_id;
    timing_q8 = drawn.timing_q8;
    freq_q8 = drawn.freq_q8;
    extended_cp = drawn.extended_cp;
    tdd = drawn.tdd;
    tdd_config = drawn.tdd_config;
    serving = drawn.serving;
    entry = drawn.entry;
    frame_samples = drawn.frame_samples;
    power_db = 0;
  endfunction
endclass

// One FDD cell a carrier at full power, or noise alone. Identity, timing and offset are drawn
// unless the test fixes the offset or the path spread.
class hoh_scn_target extends hoh_scenario;
  hoh_bw_e choice0 = BW_20M;
  hoh_bw_e choice1 = BW_20M;
  int unsigned run_frames = 1;
  int run_snr_db = 10;
  int unsigned planted0 = 1;
  int unsigned planted1 = 1;
  bit early = 1'b1;
  bit fixed_offset[2] = '{1'b0, 1'b0};
  int offset_q8[2] = '{0, 0};
  real spread[2] = '{0.0, 0.0};

  constraint c_target { bw0 == choice0; bw1 == choice1; tdd0 == 0; tdd1 == 0; extended_cp0 == 0; extended_cp1 == 0;
                        cells0 == planted0; cells1 == planted1; snr_db == run_snr_db; gap_bursts == 0;
                        overflow_bursts == 0; }
  constraint c_frames { frames == run_frames; }
  constraint c_wrap { near_wrap == 0; }

  function void post_randomize();
    super.post_randomize();
    if (early) hoh_early_cells(this);
    for (int c = 0; c < 2; c++)
      for (int n = 0; n < cells[c].size(); n++) begin
        hoh_target_cell target;
        target = new();
        target.take(cells[c][n]);
        target.paths = (spread[c] > 0.0) ? PATHS_THREE : PATHS_SINGLE;
        target.spread_samples = spread[c];
        if (fixed_offset[c]) target.freq_q8 = offset_q8[c];
        cells[c][n] = target;
      end
  endfunction
endclass

// Seeded cells tracked until each has the wanted number of measured records after lock, then the
// RMS error of the frame start and of the offset against the planted cell.
class hoh_test_target_tracking extends hoh_top_test_sized;
  hoh_bw_e choice[2];
  int snr_db;
  int unsigned after_lock = 60;
  real spread[2] = '{0.0, 0.0};
  bit fixed_offset[2] = '{1'b0, 1'b0};
  int offset_q8[2] = '{0, 0};
  int unsigned snr_below_db[2] = '{0, 0};

  function new(hoh_env env, hoh_bw_e bw0, hoh_bw_e bw1, int snr_db);
    real value;
    super.new(env);
    choice = '{bw0, bw1};
    this.snr_db = snr_db;
    if (!$value$plusargs("after_lock=%d", after_lock)) after_lock = 60;
    if ($value$plusargs("spread0=%f", value)) spread[0] = value;
    if ($value$plusargs("spread1=%f", value)) spread[1] = value;
    if ($value$plusargs("offset0=%d", offset_q8[0])) fixed_offset[0] = 1'b1;
    if ($value$plusargs("offset1=%d", offset_q8[1])) fixed_offset[1] = 1'b1;
  endfunction

  virtual function hoh_scenario make_scenario();
    hoh_scn_target scenario;
    scenario = new();
    scenario.choice0 = choice[0];
    scenario.choice1 = choice[1];
    scenario.run_frames = frames;
    scenario.run_snr_db = snr_db;
    scenario.spread = spread;
    scenario.fixed_offset = fixed_offset;
    scenario.offset_q8 = offset_q8;
    scenario.snr_below_db = snr_below_db;
    return scenario;
  endfunction

  // errors of the measured records from the cell's first LOCKED record on, at most limit of them
  function void locked_errors(hoh_truth_cell planted, int unsigned limit, ref real timing[$], ref real frequency[$]);
    bit locked;
    locked = 1'b0;
    timing.delete();
    frequency.delete();
    foreach (env.scoreboard.records[n]) begin
      hoh_record record;
      record = env.scoreboard.records[n];
      if (record.fields.w0.carrier != planted.carrier || record.fields.w0.cell_id != planted.cell_id) continue;
      if (record.fields.w0.lock == LOCK_LOCKED) locked = 1'b1;
      if (!locked || record.flag(REC_FLAG_NO_MEAS) || timing.size() >= limit) continue;
      timing.push_back(env.scoreboard.timing_error(record, planted));
      frequency.push_back(real'($signed(record.fields.w4.freq_offset)) / 65536.0 - planted.freq_offset);
    end
  endfunction

  function bit enough_locked();
    real timing[$];
    real frequency[$];
    foreach (env.truth.cells[n]) begin
      locked_errors(env.truth.cells[n], after_lock, timing, frequency);
      if (timing.size() < after_lock) return 1'b0;
    end
    return 1'b1;
  endfunction

  // release cycle of the model's last record of the cell, -1 if the model has none
  function longint modelled_release(hoh_truth_cell planted);
    longint unsigned last;
    bit found;
    found = 1'b0;
    foreach (env.expected.by_key[key]) begin
      hoh_record_t fields;
      fields = env.expected.by_key[key].fields;
      if (fields.w0.carrier != planted.carrier || fields.w0.cell_id != planted.cell_id) continue;
      if (!found || hoh_signed48(fields.w7.last_index - last) > 0) last = fields.w7.last_index;
      found = 1'b1;
    end
    if (!found) return -1;
    return env.sync[planted.carrier].grid.index_tick(last) + hoh_spec_latency(env.truth.bw[planted.carrier]);
  endfunction

  // The model leaves out the slots at the end of the waveform, so the run stops shortly after the
  // release of each cell's last modelled record, well before the next slot's record a slot later.
  task serve_locked();
    longint limit;
    longint step;
    for (int c = 0; c < int'(env.carriers); c++) while (env.sync[c].grid == null) @(env.pins.cb);
    limit = env.pins.cb.cycle + env.run_cycles();
    foreach (env.truth.cells[n]) begin
      longint release_cycle;
      release_cycle = modelled_release(env.truth.cells[n]);
      if (release_cycle >= 0 && release_cycle + MODELLED_MARGIN < limit) limit = release_cycle + MODELLED_MARGIN;
    end
    while (env.pins.cb.cycle < limit && !enough_locked()) begin
      step = env.pins.cb.cycle + 20_000;
      env.firmware.serve((step < limit) ? step : limit);
      if (env.pins.cb.cycle % 1_000_000 < 20_000)
        hoh_tb_log::note($sformatf("cycle %0d: %0d records", env.pins.cb.cycle, env.scoreboard.records.size()));
    end
  endtask

  static function real rms(real errors[$]);
    real square;
    square = 0.0;
    foreach (errors[n]) square += errors[n] * errors[n];
    return (errors.size() == 0) ? -1.0 : $sqrt(square / errors.size());
  endfunction

  function string cell_name(hoh_truth_cell planted);
    return $sformatf("%s, %0d dB, carrier %0d, identity %0d", hoh_bw_name(env.truth.bw[planted.carrier]),
                     snr_db - int'(snr_below_db[planted.carrier]), planted.carrier, planted.cell_id);
  endfunction

  virtual function void check_cell(hoh_truth_cell planted, real timing[$], real frequency[$]);
  endfunction

  function void check_frequency(hoh_truth_cell planted, real frequency[$]);
    real value;
    value = rms(frequency);
    void'(hoh_tb_log::check(frequency.size() >= after_lock && value <= TARGET_FREQ_RMS, "target_freq",
                            $sformatf("%s: frequency RMS %.5f subcarrier over %0d records after lock", cell_name(planted),
                                      value, frequency.size())));
    hoh_target_figure($sformatf("residual offset RMS, planted %s%.3f subcarrier, %s", planted.freq_offset < 0 ? "" : "+", planted.freq_offset,
                                cell_name(planted)),
                      $sformatf("%.5f subcarrier over %0d records after lock", value, frequency.size()),
                      $sformatf("at most %.2f subcarrier", TARGET_FREQ_RMS));
  endfunction

  virtual task body();
    hoh_tb_log::require("record_latency");
    hoh_tb_log::require("model_frame_start");
    hoh_tb_log::require("model_freq_offset");
    hoh_tb_log::require("truth_frame_start");
    hoh_tb_log::require("target_records");
    bring_up();
    seed_planted_cells();
    serve_locked();
    stop_run();
    check_unmodelled();
    foreach (env.truth.cells[n]) begin
      real timing[$];
      real frequency[$];
      locked_errors(env.truth.cells[n], after_lock, timing, frequency);
      void'(hoh_tb_log::check(timing.size() >= after_lock, "target_records",
                              $sformatf("%s: %0d measured records after lock, %0d wanted", cell_name(env.truth.cells[n]),
                                        timing.size(), after_lock)));
      check_cell(env.truth.cells[n], timing, frequency);
    end
  endtask
endclass

// Frame start against the planted first path, single path or three paths. Carriers with the same
// spread are pooled into one figure, so that two cells of a run can give the records of one figure
// and a run with two spreads gives one figure each.
class hoh_test_target_timing extends hoh_test_target_tracking;
  bit reported_only;
  bit timed[2] = '{1'b1, 1'b1};
  real carrier_errors[2][$];

  function new(hoh_env env);
    super.new(env, BW_20M, BW_20M, 10);
    reported_only = $test$plusargs("reported_only");
  endfunction

  function string paths_name(real spread_samples);
    if (spread_samples > 0.0) return $sformatf("three paths, s = %.1f samples", spread_samples);
    return "single path";
  endfunction

  virtual function void check_cell(hoh_truth_cell planted, real timing[$], real frequency[$]);
    hoh_target_figure($sformatf("frame timing RMS, %s, %s", paths_name(spread[planted.carrier]), cell_name(planted)),
                      $sformatf("%.4f sample over %0d records after lock", rms(timing), timing.size()),
                      "none for one cell");
    foreach (timing[n]) carrier_errors[planted.carrier].push_back(timing[n]);
  endfunction

  function void check_spread(real spread_samples);
    real pooled[$];
    real target;
    real value;
    int unsigned cells;
    cells = 0;
    foreach (env.truth.cells[n])
      if (timed[env.truth.cells[n].carrier] && spread[env.truth.cells[n].carrier] == spread_samples) cells++;
    for (int c = 0; c < 2; c++) if (timed[c] && spread[c] == spread_samples) pooled = {pooled, carrier_errors[c]};
    target = (spread_samples > 0.0) ? TARGET_TIMING_RMS_MULTIPATH : TARGET_TIMING_RMS_SINGLE;
    value = rms(pooled);
    if (!reported_only)
      void'(hoh_tb_log::check(pooled.size() >= cells * after_lock && value <= target, "target_timing",
                              $sformatf("%s: timing RMS %.4f sample over %0d records after lock",
                                        paths_name(spread_samples), value, pooled.size())));
    hoh_target_figure($sformatf("frame timing RMS, 20 MHz, %0d dB, %s, %0d cells", snr_db, paths_name(spread_samples),
                                cells),
                      $sformatf("%.4f sample over %0d records after lock", value, pooled.size()),
                      reported_only ? "none, reported only"
                                    : $sformatf("at most %.4f sample over 60 records after lock", target));
  endfunction

  virtual task body();
    for (int c = 0; c < 2; c++) carrier_errors[c].delete();
    if (!reported_only) hoh_tb_log::require("target_timing");
    super.body();
    check_spread(spread[0]);
    if (timed[1] && spread[1] != spread[0]) check_spread(spread[1]);
  endtask
endclass

// residual offset against the planted offset, 20 MHz on carrier 0 and 1.4 MHz on carrier 1
class hoh_test_target_freq extends hoh_test_target_tracking;
  function new(hoh_env env);
    super.new(env, BW_20M, BW_1M4, 5);
  endfunction

  virtual function void check_cell(hoh_truth_cell planted, real timing[$], real frequency[$]);
    check_frequency(planted, frequency);
  endfunction
endclass

// The single-path timing target on carrier 0 (20 MHz, 10 dB) and the frequency target on carrier 1
// (1.4 MHz, 5 dB), each checked on its own carrier only.
class hoh_test_target_pair extends hoh_test_target_timing;
  function new(hoh_env env);
    super.new(env);
    choice[1] = BW_1M4;
    snr_below_db = '{0, 5};
    timed = '{1'b1, 1'b0};
  endfunction

  virtual function void check_cell(hoh_truth_cell planted, real timing[$], real frequency[$]);
    if (planted.carrier == 0) super.check_cell(planted, timing, frequency);
    else check_frequency(planted, frequency);
  endfunction

  virtual task body();
    hoh_tb_log::require("target_freq");
    super.body();
  endtask
endclass

// Cold search on both carriers at 1.4 MHz with two half-frames a search cycle, as firmware would
// run it to meet 25 ms. Each carrier holds one drawn cell, an acquisition trial, or noise alone, a
// false-cell run. Every PENDING cell is answered at once, as firmware answers any other.
class hoh_test_target_cold extends hoh_top_test_sized;
  int snr_db = 0;
  string kinds;
  int unsigned good_wanted;
  bit trial[2];
  bit success[2];
  string outcome[2];
  int unsigned false_cells[2];
  int unsigned tracked[2];
  string identities[2];

  function new(hoh_env env);
    super.new(env);
    search = 1'b1;
    if (!$value$plusargs("kinds=%s", kinds)) kinds = "TT";
    if (!$value$plusargs("good_wanted=%d", good_wanted)) good_wanted = 0;
    for (int c = 0; c < 2; c++) begin
      trial[c] = (kinds.len() > c && kinds[c] == "T");
      false_cells[c] = 0;
      tracked[c] = 0;
      identities[c] = "";
    end
  endfunction

  virtual function void configure();
    env.firmware.search_half_frames = 2;
    env.scoreboard.check_model_loops = 1'b0;
  endfunction

  virtual function hoh_scenario make_scenario();
    hoh_scn_target scenario;
    scenario = new();
    scenario.choice0 = BW_1M4;
    scenario.choice1 = BW_1M4;
    scenario.run_frames = frames;
    scenario.run_snr_db = snr_db;
    scenario.planted0 = trial[0];
    scenario.planted1 = trial[1];
    scenario.early = 1'b0;
    return scenario;
  endfunction

  function longint first_sample_cycle(int c);
    return env.sync[c].grid.tick(0);
  endfunction

  function hoh_truth_cell planted_cell(int c);
    foreach (env.truth.cells[n]) if (env.truth.cells[n].carrier == c) return env.truth.cells[n];
    return null;
  endfunction

  // A trial succeeds on a record with the planted identity, written within 25 ms of the carrier's
  // first sample, whose frame start is within half a sample of the planted first path.
  function void judge(int c);
    hoh_truth_cell planted;
    longint deadline;
    real best;
    int unsigned seen;
    planted = planted_cell(c);
    deadline = first_sample_cycle(c) + ACQUISITION_CYCLES;
    best = 1.0e9;
    seen = 0;
    success[c] = 1'b0;
    foreach (env.scoreboard.records[n]) begin
      hoh_record record;
      real error;
      record = env.scoreboard.records[n];
      if (record.fields.w0.carrier != c || record.b_cycle > deadline) continue;
      seen++;
      if (record.fields.w0.cell_id != planted.cell_id) continue;
      error = env.scoreboard.timing_error(record, planted);
      if (error < 0.0) error = -error;
      if (error < best) best = error;
      if (error <= ACQUISITION_TIMING) begin
        success[c] = 1'b1;
        outcome[c] = $sformatf("correct, identity %0d in a record at %.2f ms, frame timing error %.3f sample",
                               planted.cell_id, real'(record.b_cycle - first_sample_cycle(c)) / 337_920.0, error);
        return;
      end
    end
    if (seen == 0) outcome[c] = "missed, no record within 25 ms";
    else if (best > 1.0e8) outcome[c] = $sformatf("missed, %0d records within 25 ms, none with identity %0d", seen,
                                                  planted.cell_id);
    else outcome[c] = $sformatf("missed, best frame timing error %.3f sample within 25 ms", best);
  endfunction

  // The planted cell gets its pilot table. Any other identity gets table-ready alone, because no
  // planted cell gives it a table, and on a noise carrier within 20 ms it is a false cell.
  task answer_pending();
    logic [31:0] map;
    logic [31:0] status;
    int unsigned result;
    int unsigned reason;
    env.bus.read_ok(HOH_CELL_PENDING_MAP, map);
    for (int unsigned number = 0; number < 16; number++) begin
      int unsigned cell_id;
      int c;
      hoh_truth_cell planted;
      if (!map[number]) continue;
      env.bus.read_ok(env.firmware.cell_reg(number, HOH_CELL_STATUS), status);
      if ((status & HOH_CELL_STATUS_STATE_MASK) != HOH_CELL_PENDING) continue;
      cell_id = (status >> HOH_CELL_STATUS_CELL_ID_SHIFT) & HOH_CELL_STATUS_CELL_ID_MASK;
      c = number / 8;
      planted = planted_cell(c);
      hoh_tb_log::note($sformatf("cycle %0d: entry %0d pending with identity %0d, %.2f ms after the first sample",
                                 env.pins.cb.cycle, number, cell_id,
                                 real'(env.pins.cb.cycle - first_sample_cycle(c)) / 337_920.0));
      if (planted != null && planted.cell_id == cell_id) env.firmware.load_pilots(number, c, cell_id);
      else if (!trial[c] && env.pins.cb.cycle <= first_sample_cycle(c) + NOISE_RUN_CYCLES) begin
        false_cells[c]++;
        identities[c] = {identities[c], $sformatf(" %0d", cell_id)};
      end
      env.firmware.command(number, HOH_CMD_TABLE_READY,
                           (status >> HOH_CELL_STATUS_GEN_SHIFT) & HOH_CELL_STATUS_GEN_MASK, result, reason);
      if (result == HOH_CMD_RESULT_ACCEPTED) begin
        env.scoreboard.entry_cell_id[number] = cell_id;
        if (!trial[c]) tracked[c]++;
      end
    end
  endtask

  function bit finished();
    for (int c = 0; c < 2; c++) begin
      if (trial[c] && !success[c]) return 1'b0;
      if (!trial[c] && env.pins.cb.cycle <= first_sample_cycle(c) + NOISE_RUN_CYCLES) return 1'b0;
    end
    return 1'b1;
  endfunction

  task serve_cold(longint until_cycle);
    logic [31:0] status;
    while (env.pins.cb.cycle < until_cycle) begin
      @(env.pins.cb);
      if (env.pins.cb.cycle % 20_000 == 0) begin
        env.scoreboard.process();
        for (int c = 0; c < 2; c++) if (trial[c]) judge(c);
        if (finished()) break;
      end
      if (env.pins.cb.cycle % 1_000_000 == 0)
        hoh_tb_log::note($sformatf("cycle %0d: %0d records", env.pins.cb.cycle, env.scoreboard.records.size()));
      if (!env.pins.cb.irq) continue;
      env.bus.read_ok(HOH_IRQ_STATUS, status);
      env.bus.write_ok(HOH_IRQ_STATUS, status);
      if (status & (HOH_IRQ_RECORD | HOH_IRQ_RING_FULL)) env.firmware.service_ring();
      if (status & HOH_IRQ_CELL_PENDING) answer_pending();
    end
    env.scoreboard.process();
  endtask

  virtual task body();
    longint until_cycle;
    int unsigned good;
    int unsigned trials;
    // a false cell's records hold an identity that was not planted
    env.scoreboard.check_truth = trial[0] && trial[1];
    if (trial[0] && trial[1]) hoh_tb_log::require("truth_identity");
    if (trial[0] || trial[1]) hoh_tb_log::require("target_acquisition");
    if (!trial[0] || !trial[1]) hoh_tb_log::require("target_false_cells");
    bring_up();
    while (env.sync[0].grid == null || env.sync[1].grid == null) @(env.pins.cb);
    until_cycle = first_sample_cycle(0);
    if (first_sample_cycle(1) > until_cycle) until_cycle = first_sample_cycle(1);
    serve_cold(until_cycle + ACQUISITION_CYCLES + 20_000);
    stop_run();
    good = 0;
    trials = 0;
    for (int c = 0; c < 2; c++) begin
      if (trial[c]) begin
        judge(c);
        good += success[c];
        trials++;
        hoh_target_figure($sformatf("acquisition trial, 1.4 MHz, %0d dB, seed %0d carrier %0d", snr_db,
                                    env.scenario.seed, c),
                          outcome[c], $sformatf("correct identity and frame timing within 25 ms in %0d of %0d trials",
                                                ACQUISITION_GOOD, ACQUISITION_TRIALS));
      end else begin
        void'(hoh_tb_log::check(false_cells[c] <= FALSE_CELLS_ALLOWED, "target_false_cells",
                                $sformatf("carrier %0d: %0d cells confirmed on noise:%s", c, false_cells[c],
                                          identities[c])));
        hoh_target_figure($sformatf("false cells, 1.4 MHz noise, seed %0d carrier %0d, 20 ms", env.scenario.seed, c),
                          $sformatf("%0d confirmed%s, %0d tracked", false_cells[c],
                                    (false_cells[c] > 0) ? {" (identities", identities[c], ")"} : "", tracked[c]),
                          $sformatf("at most %0d over %0d runs of 20 ms", FALSE_CELLS_ALLOWED, FALSE_CELL_RUNS));
      end
    end
    if (trials > 0)
      void'(hoh_tb_log::check(good >= good_wanted, "target_acquisition",
                              $sformatf("%0d of %0d trials correct within 25 ms, %0d wanted", good, trials, good_wanted)));
  endtask
endclass

// Cold search with an acquisition trial on carrier 0 and a false-cell run on carrier 1, whose
// PENDING entries are left unanswered. The trial's PENDING entry is answered only after the next
// peak list of its carrier has been walked, so that list's peak of the cell meets the entry while
// it is PENDING. The run ends at the trial's first right record once the noise has run 20 ms, or
// at the end of its waveform. At 0 dB the record SINR straddles the reset LOCK_SINR, so the cell is
// not waited for to lock.
class hoh_test_cold_search extends hoh_test_target_cold;
  longint answer_margin = 337_920;
  int held_entry = -1;
  int unsigned held_half_frames;
  longint answer_cycle = -1;
  logic [31:0] pending_map_at_answer;
  int unsigned answered = 0;

  function new(hoh_env env);
    super.new(env);
  endfunction

  function int unsigned half_frames(logic [31:0] status);
    return (status >> HOH_CAR_STATUS_HALF_FRAMES_SHIFT) & HOH_CAR_STATUS_HALF_FRAMES_MASK;
  endfunction

  // The trial's entry is held at PENDING, noise entries are noted as false cells and left alone.
  task note_pending();
    logic [31:0] map;
    logic [31:0] status;
    hoh_truth_cell planted;
    env.bus.read_ok(HOH_CELL_PENDING_MAP, map);
    planted = planted_cell(0);
    for (int unsigned number = 0; number < 16; number++) begin
      int unsigned cell_id;
      if (!map[number]) continue;
      env.bus.read_ok(env.firmware.cell_reg(number, HOH_CELL_STATUS), status);
      if ((status & HOH_CELL_STATUS_STATE_MASK) != HOH_CELL_PENDING) continue;
      cell_id = (status >> HOH_CELL_STATUS_CELL_ID_SHIFT) & HOH_CELL_STATUS_CELL_ID_MASK;
      if (number / 8 == 1) begin
        env.firmware.note_unanswered(number);
        continue;
      end
      if (held_entry >= 0 || cell_id != planted.cell_id) continue;
      held_entry = int'(number);
      env.bus.read_ok(env.firmware.carrier_reg(0, HOH_CAR_STATUS), status);
      held_half_frames = half_frames(status);
      env.bus.read_ok(env.firmware.carrier_reg(0, HOH_CONFIRM_STARTS), status);
      hoh_tb_log::note($sformatf("cycle %0d: entry %0d pending with identity %0d, %.2f ms after the first sample, %0d confirmations, held",
                                 env.pins.cb.cycle, number, cell_id,
                                 real'(env.pins.cb.cycle - first_sample_cycle(0)) / 337_920.0, status));
    end
  endtask

  // A drop of the half-frame count ends the search cycle, and its list is walked well within the margin.
  task watch_held();
    logic [31:0] status;
    logic [31:0] starts;
    int unsigned result;
    int unsigned reason;
    hoh_truth_cell planted;
    if (answered > 0 || held_entry < 0) return;
    if (answer_cycle < 0) begin
      env.bus.read_ok(env.firmware.carrier_reg(0, HOH_CAR_STATUS), status);
      if (half_frames(status) < held_half_frames) answer_cycle = env.pins.cb.cycle + answer_margin;
      else held_half_frames = half_frames(status);
      return;
    end
    if (env.pins.cb.cycle < answer_cycle) return;
    planted = planted_cell(0);
    env.bus.read_ok(HOH_CELL_PENDING_MAP, pending_map_at_answer);
    env.bus.read_ok(env.firmware.carrier_reg(0, HOH_CONFIRM_STARTS), starts);
    env.bus.read_ok(env.firmware.cell_reg(held_entry, HOH_CELL_STATUS), status);
    env.firmware.load_pilots(held_entry, 0, planted.cell_id);
    env.firmware.command(held_entry, HOH_CMD_TABLE_READY, (status >> HOH_CELL_STATUS_GEN_SHIFT) & HOH_CELL_STATUS_GEN_MASK,
                         result, reason);
    hoh_tb_log::note($sformatf("cycle %0d: entry %0d table-ready after the next search cycle, result %0d reason %0d, %0d confirmations",
                               env.pins.cb.cycle, held_entry, result, reason, starts));
    if (result == HOH_CMD_RESULT_ACCEPTED) begin
      env.scoreboard.entry_cell_id[held_entry] = planted.cell_id;
      answered++;
    end
  endtask

  // Confirmations of side peaks and noise go on for the whole run, so none is waited for. The
  // acquisition check is a deadline, which the first right record meets.
  function bit done();
    return finished() && answered > 0;
  endfunction

  task serve_search(longint until_cycle);
    logic [31:0] status;
    while (env.pins.cb.cycle < until_cycle) begin
      @(env.pins.cb);
      if (env.pins.cb.cycle % 20_000 == 0) begin
        env.scoreboard.process();
        if (!success[0]) judge(0);
        watch_held();
        if (done()) break;
      end
      if (env.pins.cb.cycle % 1_000_000 == 0)
        hoh_tb_log::note($sformatf("cycle %0d: %0d records", env.pins.cb.cycle, env.scoreboard.records.size()));
      if (!env.pins.cb.irq) continue;
      env.bus.read_ok(HOH_IRQ_STATUS, status);
      env.bus.write_ok(HOH_IRQ_STATUS, status);
      if (status & (HOH_IRQ_RECORD | HOH_IRQ_RING_FULL)) env.firmware.service_ring();
      if (status & HOH_IRQ_CELL_PENDING) note_pending();
    end
    env.scoreboard.process();
  endtask

  // exactly one entry of carrier 0 holds the planted identity, and the held entry was the only PENDING one
  task check_single_entry();
    logic [31:0] status;
    int unsigned holders;
    hoh_truth_cell planted;
    planted = planted_cell(0);
    holders = 0;
    for (int unsigned entry = 0; entry < 8; entry++) begin
      env.bus.read_ok(env.firmware.cell_reg(entry, HOH_CELL_STATUS), status);
      if ((status & HOH_CELL_STATUS_STATE_MASK) != HOH_CELL_FREE
          && ((status >> HOH_CELL_STATUS_CELL_ID_SHIFT) & HOH_CELL_STATUS_CELL_ID_MASK) == planted.cell_id)
        holders++;
    end
    void'(hoh_tb_log::check(holders == 1 && answered == 1, "pending_single_entry",
                            $sformatf("%0d entries hold identity %0d, %0d answered", holders, planted.cell_id, answered)));
    void'(hoh_tb_log::check($countones(pending_map_at_answer[7:0]) == 1, "pending_one_entry",
                            $sformatf("CELL_PENDING_MAP 0x%04x after the next search cycle", pending_map_at_answer)));
  endtask

  virtual task body();
    hoh_tb_log::require("record_latency");
    hoh_tb_log::require("truth_identity");
    hoh_tb_log::require("lock_rule");
    hoh_tb_log::require("pending_single_entry");
    hoh_tb_log::require("pending_one_entry");
    hoh_tb_log::require("target_acquisition");
    hoh_tb_log::require("target_false_cells");
    if (!hoh_tb_log::check(trial[0] && !trial[1], "target_acquisition", "+kinds must be TN")) return;

    env.firmware.identify();
    env.firmware.wait_replicas();
    env.firmware.load_sync_tables();
    env.firmware.setup_ring(env.firmware.ring_base, env.firmware.ring_size);
    env.firmware.setup_irq();
    for (int c = 0; c < 2; c++) env.start_carrier(c, 1'b1, 2'((1 << (c + 1)) - 1));
    while (env.sync[0].grid == null || env.sync[1].grid == null) @(env.pins.cb);
    serve_search(env.pins.cb.cycle + env.run_cycles());
    check_single_entry();
    stop_run();

    judge(0);
    foreach (env.firmware.unanswered[n])
      if (env.firmware.unanswered[n].cell_number / 8 == 1
          && env.firmware.unanswered[n].cycle <= first_sample_cycle(1) + NOISE_RUN_CYCLES) begin
        false_cells[1]++;
        identities[1] = {identities[1], $sformatf(" %0d", env.firmware.unanswered[n].cell_id)};
      end
    hoh_target_figure($sformatf("acquisition trial, 1.4 MHz, %0d dB, seed %0d carrier 0", snr_db, env.scenario.seed),
                      outcome[0], $sformatf("correct identity and frame timing within 25 ms in %0d of %0d trials",
                                            ACQUISITION_GOOD, ACQUISITION_TRIALS));
    void'(hoh_tb_log::check(success[0], "target_acquisition", outcome[0]));
    void'(hoh_tb_log::check(env.pins.cb.cycle > first_sample_cycle(1) + NOISE_RUN_CYCLES, "target_false_cells",
                            $sformatf("the run ended in cycle %0d, before 20 ms of noise", env.pins.cb.cycle)));
    void'(hoh_tb_log::check(false_cells[1] <= FALSE_CELLS_ALLOWED, "target_false_cells",
                            $sformatf("carrier 1: %0d cells confirmed on noise:%s", false_cells[1], identities[1])));
    hoh_target_figure($sformatf("false cells, 1.4 MHz noise, seed %0d carrier 1, 20 ms", env.scenario.seed),
                      $sformatf("%0d confirmed%s", false_cells[1],
                                (false_cells[1] > 0) ? {" (identities", identities[1], ")"} : ""),
                      $sformatf("at most %0d over %0d runs of 20 ms", FALSE_CELLS_ALLOWED, FALSE_CELL_RUNS));
  endtask
endclass

function automatic hoh_top_test hoh_make_targets_test(string name, hoh_env env);
  hoh_test_target_timing timing;
  hoh_test_target_freq frequency;
  hoh_test_target_pair pair;
  hoh_test_target_cold cold;
  hoh_test_cold_search cold_search;
  case (name)
    "top_target_timing": begin
      timing = new(env);
      return timing;
    end
    "top_target_freq": begin
      frequency = new(env);
      return frequency;
    end
    "top_target_pair": begin
      pair = new(env);
      return pair;
    end
    "top_target_cold": begin
      cold = new(env);
      return cold;
    end
    "top_cold_search": begin
      cold_search = new(env);
      return cold_search;
    end
    default: return null;
  endcase
endfunction
