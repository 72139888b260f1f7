// one seeded FDD cell on each carrier at 1.4 MHz, placed early in the waveform
class hoh_scn_corner_pair extends hoh_scenario;
  int unsigned run_frames = 1;

  constraint c_pair { bw0 == BW_1M4; bw1 == BW_1M4; tdd0 == 0; tdd1 == 0; extended_cp0 == 0; extended_cp1 == 0;
                      cells0 == 1; cells1 == 1; snr_db inside {[15:25]}; gap_bursts == 0; overflow_bursts == 0; }
  constraint c_frames { frames == run_frames; }
  constraint c_wrap { near_wrap == 0; }

  function void post_randomize();
    super.post_randomize();
    hoh_early_cells(this);
  endfunction
endclass

// offsets planted exactly on a half subcarrier, in 1/256 subcarrier
class hoh_scn_half_offset extends hoh_scn_corner_pair;
  int offset_q8[2] = '{128, -128};

  function void post_randomize();
    super.post_randomize();
    for (int c = 0; c < 2; c++) cells[c][0].freq_q8 = offset_q8[c];
  endfunction
endclass

// The integer part of a record's offset is the total less the rotator's share (freq_word). It must
// be a whole number of subcarriers, the same in every record and one of the two next to the
// planted offset, while the total stays within the frequency target.
function automatic void hoh_check_half_offset(hoh_env env, hoh_truth_cell planted);
  int first_part;
  int records;
  int measured;
  int toggles;
  real square;
  real rms;
  first_part = 0;
  records = 0;
  measured = 0;
  toggles = 0;
  square = 0.0;
  foreach (env.scoreboard.records[n]) begin
    hoh_record record;
    real total;
    real rotator_share;
    real integer_part;
    int part;
    record = env.scoreboard.records[n];
    if (record.fields.w0.carrier != planted.carrier || record.fields.w0.cell_id != planted.cell_id) continue;
    total = real'($signed(record.fields.w4.freq_offset)) / 65536.0;
    rotator_share = -real'($signed(record.fields.w4.freq_word)) * bw_fft_points(record.fields.w0.bw) / 4294967296.0;
    integer_part = total - rotator_share;
    part = int'($floor(integer_part + 0.5));
    void'(hoh_tb_log::check(integer_part - part < 0.01 && part - integer_part < 0.01, "half_integer_part",
                            $sformatf("%s: integer part %.4f is not whole", record.describe(), integer_part)));
    void'(hoh_tb_log::check(part == $floor(planted.freq_offset) || part == $ceil(planted.freq_offset), "half_integer_part",
                            $sformatf("%s: integer part %0d for a planted %.3f", record.describe(), part, planted.freq_offset)));
    if (records == 0) first_part = part;
    else if (part != first_part) toggles++;
    records++;
    if (record.flag(REC_FLAG_NO_MEAS)) continue;
    measured++;
    square += (total - planted.freq_offset) * (total - planted.freq_offset);
  end
  void'(hoh_tb_log::check(toggles == 0, "half_integer_part",
                          $sformatf("carrier %0d: integer part left %0d in %0d of %0d records", planted.carrier, first_part,
                                    toggles, records)));
  rms = (measured > 0) ? $sqrt(square / measured) : 1.0;
  void'(hoh_tb_log::check(measured >= 4 && rms <= TARGET_FREQ_RMS, "half_freq_rms",
                          $sformatf("carrier %0d: frequency RMS %.5f subcarrier over %0d records", planted.carrier, rms,
                                    measured)));
  hoh_figure($sformatf("offset %s%.1f subcarrier, integer part and frequency RMS", (planted.freq_offset > 0.0) ? "+" : "", planted.freq_offset),
             $sformatf("%0d in all %0d records, toggles %0d, RMS %.5f over %0d", first_part, records, toggles, rms, measured),
             "one integer part, RMS at most 0.01", toggles == 0 && measured >= 4 && rms <= TARGET_FREQ_RMS);
endfunction

class hoh_test_half_offset extends hoh_top_test_sized;
  int offset_q8[2];

  function new(hoh_env env, int offset0_q8, int offset1_q8);
    super.new(env);
    offset_q8 = '{offset0_q8, offset1_q8};
  endfunction

  virtual function hoh_scenario make_scenario();
    hoh_scn_half_offset scenario;
    scenario = new();
    scenario.offset_q8 = offset_q8;
    scenario.run_frames = frames;
    return scenario;
  endfunction

  virtual task body();
    hoh_tb_log::require("record_latency");
    hoh_tb_log::require("model_freq_offset");
    hoh_tb_log::require("half_integer_part");
    hoh_tb_log::require("half_freq_rms");
    bring_up();
    seed_planted_cells();
    serve_slots();
    stop_run();
    foreach (env.truth.cells[n]) hoh_check_half_offset(env, env.truth.cells[n]);
  endtask
endclass

// A gap on carrier 0 and a converter overflow on carrier 1, each inside a reference window of the
// chosen slot, and a second gap between reference windows that must invalidate nothing. With
// half_offsets the cells are planted at +0.5 and -0.5 subcarrier.
class hoh_scn_window_faults extends hoh_scn_corner_pair;
  int unsigned fault_slot = 3;
  bit half_offsets = 1'b0;
  int unsigned gap_slot[2];
  int unsigned overflow_slot;
  int unsigned clean_slot;

  function int unsigned cell_sample(int c, int unsigned slot, int unsigned symbol_offset);
    return cells[c][0].timing_q8 / 256 + slot * bw_slot_samples(BW_1M4) + symbol_offset;
  endfunction

  // useful start of symbols 0, 2 and 4 at 1.4 MHz with normal prefix: 10, 284 and 558
  function void post_randomize();
    hoh_fault_span_t span;
    super.post_randomize();
    gap_slot[0] = fault_slot;
    overflow_slot = fault_slot + 1;
    clean_slot = fault_slot + 2;
    span = '{antenna: 0, offset: cell_sample(0, fault_slot, 558 + 64), count: 3};
    gap_list[0].push_back(span);
    span = '{antenna: 1, offset: cell_sample(0, clean_slot, 284 + 64), count: 3};
    gap_list[0].push_back(span);
    span = '{antenna: 1, offset: cell_sample(1, overflow_slot, 10 + 64), count: 2};
    overflow_list[1].push_back(span);
    if (half_offsets) begin
      cells[0][0].freq_q8 = 128;
      cells[1][0].freq_q8 = -128;
    end
  endfunction
endclass

class hoh_test_window_faults extends hoh_top_test_sized;
  int unsigned fault_slot = 3;
  bit half_offsets;

  function new(hoh_env env);
    super.new(env);
    if (!$value$plusargs("fault_slot=%d", fault_slot)) fault_slot = 3;
    half_offsets = $test$plusargs("half_offsets");
  endfunction

  virtual function hoh_scenario make_scenario();
    hoh_scn_window_faults scenario;
    scenario = new();
    scenario.fault_slot = fault_slot;
    scenario.half_offsets = half_offsets;
    scenario.run_frames = frames;
    return scenario;
  endfunction

  virtual task body();
    hoh_tb_log::require("record_latency");
    hoh_tb_log::require("model_exact");
    hoh_tb_log::require("model_flags");
    hoh_tb_log::require("model_frame_start");
    hoh_tb_log::require("fault_flagged");
    hoh_tb_log::require("fault_tracking_on");
    hoh_tb_log::require("stream_counters");
    if (half_offsets) begin
      hoh_tb_log::require("model_freq_offset");
      hoh_tb_log::require("half_integer_part");
      hoh_tb_log::require("half_freq_rms");
    end
    bring_up();
    seed_planted_cells();
    serve_slots();
    stop_run();
    check_carrier(0, fault_slot, "gap");
    check_carrier(1, fault_slot + 1, "overflow");
    check_unmodelled();
    if (half_offsets) foreach (env.truth.cells[n]) hoh_check_half_offset(env, env.truth.cells[n]);
  endtask

  // slot counts from the cell's first frame start, which lies in the first two slots of the file
  function void check_carrier(int c, int unsigned faulty, string kind);
    hoh_truth_cell planted;
    int flagged;
    int later_measured;
    int unsigned slot_samples;
    planted = null;
    foreach (env.truth.cells[n]) if (env.truth.cells[n].carrier == c) planted = env.truth.cells[n];
    flagged = 0;
    later_measured = 0;
    slot_samples = bw_slot_samples(BW_1M4);
    foreach (env.scoreboard.records[n]) begin
      hoh_record record;
      longint count;
      bit invalid;
      record = env.scoreboard.records[n];
      if (record.fields.w0.carrier != c) continue;
      count = longint'((record.fields.w7.last_index - planted.first_index) & INDEX_MASK) / slot_samples;
      invalid = record.flag(REC_FLAG_INVALID);
      if (count == faulty) begin
        void'(hoh_tb_log::check(invalid && record.flag(REC_FLAG_NO_MEAS) && !record.flag(REC_FLAG_TIMING_VALID),
                                "fault_flagged", $sformatf("%s with a %s in its window", record.describe(), kind)));
        flagged++;
      end else begin
        void'(hoh_tb_log::check(!invalid, "fault_flagged", $sformatf("%s flagged, the %s is in slot %0d", record.describe(),
                                                                   kind, faulty)));
        if (count > faulty && record.flag(REC_FLAG_TIMING_VALID)) later_measured++;
      end
    end
    void'(hoh_tb_log::check(flagged == 1, "fault_flagged", $sformatf("carrier %0d: %0d records of slot %0d", c, flagged, faulty)));
    void'(hoh_tb_log::check(later_measured >= 3, "fault_tracking_on",
                            $sformatf("carrier %0d: %0d measured records after the %s", c, later_measured, kind)));
    hoh_figure($sformatf("%s inside a reference window", kind),
               $sformatf("%0d record flagged, %0d measured after it", flagged, later_measured),
               "the slot flagged invalid, tracking goes on", flagged == 1 && later_measured >= 3);
  endfunction
endclass

// The preload puts index 2^48 - 1 on the last sample of a reference window. One PPS edge comes
// before the cell's first frame start, and the next in the last cycle of that window, so records of
// the frame before the wrap use the first capture and records of the frame after it the second.
class hoh_scn_wrap_pps extends hoh_scenario;
  int unsigned run_frames = 2;
  int unsigned cell_timing_q8 = 300 * 256 + 128;
  int unsigned wrap_slot = 6;
  int unsigned pps_sample = 150;
  int unsigned pps_phase = 40;
  string folder;

  constraint c_wrap_pps { bw0 == BW_1M4; bw1 == BW_1M4; tdd0 == 0; extended_cp0 == 0; cells0 == 1; cells1 == 0;
                          snr_db inside {[15:25]}; gap_bursts == 0; overflow_bursts == 0; }
  constraint c_frames { frames == run_frames; }
  constraint c_wrap { near_wrap == 0; }

  // samples from the preload to the end of the wrap window: useful start of symbol 4 is 558
  function longint unsigned window_end();
    return cell_timing_q8 / 256 + wrap_slot * bw_slot_samples(BW_1M4) + 558 + bw_fft_points(BW_1M4);
  endfunction

  function void post_randomize();
    super.post_randomize();
    cells[0][0].timing_q8 = cell_timing_q8;
    preload[0] = ((64'd1 << INDEX_W) - window_end()) & INDEX_MASK;
    preload[1] = ((64'd1 << INDEX_W) - window_end() - 1000) & INDEX_MASK;
    write_pps();
  endfunction

  // The captures of carrier 0 that the model's records use, as [carrier, index, phase, count]. Both
  // passes write the same file, the scenario pass before the model runs.
  function void write_pps();
    int handle;
    handle = $fopen({folder, "/pps.json"}, "w");
    if (handle == 0) begin
      hoh_tb_log::fail("scenario", $sformatf("cannot write %s/pps.json", folder));
      return;
    end
    $fdisplay(handle, "[[0, %0d, %0d, 1], [0, %0d, %0d, 2]]", (preload[0] + pps_sample) & INDEX_MASK, pps_phase,
              (preload[0] + window_end() - 1) & INDEX_MASK, bw_cycles_per_sample(BW_1M4) - 1);
    $fclose(handle);
  endfunction
endclass

typedef struct {
  longint cycle;
  longint unsigned index;
  int unsigned phase;
  int unsigned count;
} hoh_pps_capture_t;

class hoh_test_wrap_pps extends hoh_top_test_sized;
  hoh_scn_wrap_pps wrap;
  hoh_pps_capture_t captures[2][$];

  function new(hoh_env env);
    super.new(env);
  endfunction

  virtual function hoh_scenario make_scenario();
    wrap = new();
    wrap.folder = env.folder;
    if (frames > 1) wrap.run_frames = frames;
    return wrap;
  endfunction

  // capture of a carrier for an edge in cycle k, from the testbench's own tick grid
  function hoh_pps_capture_t expected_capture(int c, longint k);
    hoh_pps_capture_t capture;
    hoh_tick_grid grid;
    longint sample;
    grid = env.sync[c].grid;
    sample = grid.sample_at(k);
    capture.cycle = k;
    capture.index = grid.index(sample);
    capture.phase = k - grid.tick(sample);
    capture.count = captures[c].size() + 1;
    return capture;
  endfunction

  task pps_edge(longint k);
    logic [31:0] value;
    hoh_pps_capture_t capture;
    env.pps.pulse(k, 50, 4);
    for (int c = 0; c < 2; c++) begin
      capture = expected_capture(c, k);
      captures[c].push_back(capture);
      env.bus.read_ok(env.firmware.carrier_reg(c, HOH_PPS0_COUNT), value);
      void'(hoh_tb_log::check(value == capture.count, "pps_capture", $sformatf("carrier %0d: count %0d, %0d expected", c, value,
                                                                              capture.count)));
      env.bus.read_ok(env.firmware.carrier_reg(c, HOH_PPS0_INDEX_LO), value);
      void'(hoh_tb_log::check(value == capture.index[31:0], "pps_capture",
                              $sformatf("carrier %0d edge in cycle %0d: index low 0x%08x, 0x%012x expected", c, k, value,
                                        capture.index)));
      env.bus.read_ok(env.firmware.carrier_reg(c, HOH_PPS0_INDEX_HI), value);
      void'(hoh_tb_log::check(value == 32'(capture.index[47:32]), "pps_capture",
                              $sformatf("carrier %0d edge in cycle %0d: index high 0x%04x, 0x%012x expected", c, k, value,
                                        capture.index)));
      env.bus.read_ok(env.firmware.carrier_reg(c, HOH_PPS0_PHASE), value);
      void'(hoh_tb_log::check(value == capture.phase, "pps_capture",
                              $sformatf("carrier %0d edge in cycle %0d: phase %0d, %0d expected", c, k, value, capture.phase)));
    end
  endtask

  virtual task body();
    hoh_tick_grid grid;
    longint first_edge;
    longint wrap_edge;
    hoh_tb_log::require("record_latency");
    hoh_tb_log::require("model_frame_start");
    hoh_tb_log::require("model_pps_offset");
    hoh_tb_log::require("pps_capture");
    hoh_tb_log::require("wrap_pps_fields");
    hoh_tb_log::require("wrap_pps_time");
    hoh_tb_log::require("wrap_frame_start");
    bring_up();
    grid = env.sync[0].grid;
    if (!hoh_tb_log::check(grid != null && env.sync[1].grid != null, "pps_capture", "a carrier has not started")) return;
    first_edge = grid.tick(wrap.pps_sample) + wrap.pps_phase;
    wrap_edge = grid.tick(wrap.window_end()) - 1;
    hoh_tb_log::note($sformatf("PPS edges in cycles %0d and %0d, the wrap window closes in cycle %0d", first_edge, wrap_edge,
                               wrap_edge + 1));
    fork
      begin
        pps_edge(first_edge);
        pps_edge(wrap_edge);
      end
    join_none
    seed_planted_cells();
    serve_slots();
    stop_run();
    check_records();
  endtask

  // PPS fields, the PPS-relative time and the frame start of every record against the planted cell
  function void check_records();
    hoh_truth_cell planted;
    hoh_tick_grid grid;
    int unsigned frame_samples;
    int unsigned period;
    int before_wrap;
    int after_wrap;
    int with_capture[2];
    planted = env.truth.cells[0];
    grid = env.sync[0].grid;
    frame_samples = 20 * bw_slot_samples(BW_1M4);
    period = bw_cycles_per_sample(BW_1M4);
    before_wrap = 0;
    after_wrap = 0;
    with_capture = '{0, 0};
    foreach (env.scoreboard.records[n]) begin
      hoh_record record;
      hoh_pps_capture_t chosen;
      int chosen_number;
      longint frame_offset;
      longint frame_number;
      longint unsigned planted_frame;
      real relative;
      real planted_relative;
      real timing;
      record = env.scoreboard.records[n];
      if (record.fields.w0.carrier != 0) continue;

      chosen_number = -1;
      for (int m = 0; m < captures[0].size(); m++)
        if (hoh_signed48(record.fields.w1.frame_start - captures[0][m].index) >= 0) begin
          chosen = captures[0][m];
          chosen_number = m;
        end
      if (chosen_number < 0) begin
        void'(hoh_tb_log::check(!record.flag(REC_FLAG_PPS_VALID), "wrap_pps_fields",
                                $sformatf("%s: PPS_VALID without a capture at or before its frame start", record.describe())));
        continue;
      end
      with_capture[chosen_number]++;
      void'(hoh_tb_log::check(record.flag(REC_FLAG_PPS_VALID) && record.fields.w2.pps_count == chosen.count
                              && record.fields.w2.pps_phase == chosen.phase
                              && hoh_signed48(record.fields.w3.pps_offset) == hoh_signed48(record.fields.w1.frame_start - chosen.index),
                              "wrap_pps_fields",
                              $sformatf("%s: PPS count %0d phase %0d offset %0d, capture %0d of index 0x%012x phase %0d expected",
                                        record.describe(), record.fields.w2.pps_count, record.fields.w2.pps_phase,
                                        hoh_signed48(record.fields.w3.pps_offset), chosen.count, chosen.index, chosen.phase)));

      // The planted frame is the one nearest the record's frame start. Its time from the PPS edge,
      // from the testbench's grid, is what the record's PPS fields must give.
      frame_offset = hoh_signed48(record.fields.w1.frame_start - planted.first_index);
      frame_number = (frame_offset >= 0) ? (frame_offset + frame_samples / 2) / frame_samples
                                         : -((-frame_offset + frame_samples / 2) / frame_samples);
      planted_frame = (planted.first_index + frame_number * frame_samples) & INDEX_MASK;
      relative = (real'(hoh_signed48(record.fields.w3.pps_offset)) + real'(record.fields.w1.frame_frac) / 256.0) * period
                 - real'(record.fields.w2.pps_phase);
      planted_relative = real'(grid.index_tick(planted_frame)) + planted.first_frac * period - real'(chosen.cycle);
      void'(hoh_tb_log::check(relative - planted_relative <= period / 4.0 && planted_relative - relative <= period / 4.0,
                              "wrap_pps_time",
                              $sformatf("%s: %.1f cycles after the PPS edge, the planted frame %.1f", record.describe(),
                                        relative, planted_relative)));
      timing = real'(hoh_signed48(record.fields.w1.frame_start - planted_frame)) + real'(record.fields.w1.frame_frac) / 256.0
               - planted.first_frac;
      void'(hoh_tb_log::check(timing <= 0.25 && timing >= -0.25, "wrap_frame_start",
                              $sformatf("%s: %.4f samples from the planted frame start", record.describe(), timing)));
      if (hoh_signed48(record.fields.w7.last_index - (grid.preload + wrap.window_end() - 1)) <= 0) before_wrap++;
      else after_wrap++;
    end
    void'(hoh_tb_log::check(with_capture[0] >= 2 && with_capture[1] >= 2 && before_wrap >= 2 && after_wrap >= 2,
                            "wrap_pps_fields",
                            $sformatf("%0d and %0d records on the two captures, %0d up to the wrap window and %0d after it",
                                      with_capture[0], with_capture[1], before_wrap, after_wrap)));
    hoh_figure("index wrap with PPS in the last cycle of a window",
               $sformatf("%0d records on the capture before the wrap, %0d on the capture at it", with_capture[0],
                         with_capture[1]),
               "frame start and PPS time right on both sides",
               !hoh_tb_log::failures.exists("wrap_pps_fields") && !hoh_tb_log::failures.exists("wrap_pps_time")
               && !hoh_tb_log::failures.exists("wrap_frame_start") && !hoh_tb_log::failures.exists("pps_capture"));
  endfunction
endclass

// cells found by search on carrier 0 only, or on both carriers
class hoh_top_test_search extends hoh_top_test_sized;
  int unsigned carriers_started = 1;

  function new(hoh_env env);
    super.new(env);
    search = 1'b1;
  endfunction

  virtual function void configure();
    env.firmware.search_half_frames = 2;
    env.scoreboard.check_model_loops = 1'b0;
  endfunction

  task start_searching();
    env.firmware.identify();
    env.firmware.wait_replicas();
    env.firmware.load_sync_tables();
    env.firmware.setup_ring(env.firmware.ring_base, env.firmware.ring_size);
    env.firmware.setup_irq();
    for (int c = 0; c < int'(carriers_started); c++) env.start_carrier(c, 1'b1, 2'((1 << (c + 1)) - 1));
  endtask

  task note_confirmations();
    logic [31:0] starts;
    logic [31:0] rejects;
    for (int c = 0; c < int'(carriers_started); c++) begin
      env.bus.read_ok(env.firmware.carrier_reg(c, HOH_CONFIRM_STARTS), starts);
      env.bus.read_ok(env.firmware.carrier_reg(c, HOH_CONFIRM_REJECTS), rejects);
      hoh_tb_log::note($sformatf("carrier %0d: %0d confirmations started, %0d rejected", c, starts, rejects));
    end
  endtask

  // Every entry past confirmation holds a planted identity of its carrier, each identity in one
  // entry at most. An entry still in CONFIRM has no identity yet and is skipped.
  task check_entries(output int unsigned holders[string]);
    logic [31:0] status;
    holders.delete();
    for (int unsigned number = 0; number < 16; number++) begin
      string key;
      int unsigned cell_id;
      env.bus.read_ok(env.firmware.cell_reg(number, HOH_CELL_STATUS), status);
      if ((status & HOH_CELL_STATUS_STATE_MASK) inside {HOH_CELL_FREE, HOH_CELL_CONFIRM}) continue;
      cell_id = (status >> HOH_CELL_STATUS_CELL_ID_SHIFT) & HOH_CELL_STATUS_CELL_ID_MASK;
      key = $sformatf("%0d/%0d", number / 8, cell_id);
      void'(hoh_tb_log::check(env.truth.find(number / 8, cell_id) != null, "search_identity",
                              $sformatf("cell %0d holds identity %0d, which is not planted on carrier %0d", number, cell_id,
                                        number / 8)));
      holders[key] = holders.exists(key) ? holders[key] + 1 : 1;
      void'(hoh_tb_log::check(holders[key] == 1, "search_one_entry",
                              $sformatf("identity %0d of carrier %0d held by %0d entries", cell_id, number / 8, holders[key])));
    end
  endtask

  // RMS error of the frame start after lock against the planted first path, -1 without records
  function real locked_timing_rms(hoh_truth_cell planted, output int unsigned count);
    real square;
    square = 0.0;
    count = 0;
    foreach (env.scoreboard.records[n]) begin
      hoh_record record;
      real error;
      record = env.scoreboard.records[n];
      if (record.fields.w0.carrier != planted.carrier || record.fields.w0.cell_id != planted.cell_id) continue;
      if (record.fields.w0.lock != LOCK_LOCKED || record.flag(REC_FLAG_NO_MEAS)) continue;
      error = env.scoreboard.timing_error(record, planted);
      square += error * error;
      count++;
    end
    return (count == 0) ? -1.0 : $sqrt(square / count);
  endfunction
endclass

// Two cells on one root at 20 MHz, the weaker 6 dB down and three samples later
class hoh_scn_same_root extends hoh_scenario;
  int unsigned run_frames = 2;

  constraint c_same_root { bw0 == BW_20M; bw1 == BW_20M; tdd0 == 0; extended_cp0 == 0; cells0 == 2; cells1 == 0;
                           snr_db inside {[15:25]}; gap_bursts == 0; overflow_bursts == 0; }
  constraint c_frames { frames == run_frames; }
  constraint c_wrap { near_wrap == 0; }

  function void post_randomize();
    hoh_cell_spec stronger;
    hoh_cell_spec weaker;
    super.post_randomize();
    stronger = cells[0][0];
    weaker = cells[0][1];
    stronger.power_db = 0;
    weaker.power_db = -6;
    stronger.paths = PATHS_SINGLE;
    weaker.paths = PATHS_SINGLE;
    weaker.cell_id = 3 * ((stronger.cell_id / 3 + 1 + weaker.cell_id % 160) % 168) + stronger.cell_id % 3;
    weaker.timing_q8 = (stronger.timing_q8 + 3 * 256) % (20 * bw_slot_samples(BW_20M) * 256);
  endfunction
endclass

class hoh_test_same_root extends hoh_top_test_search;
  function new(hoh_env env);
    super.new(env);
  endfunction

  // The weaker cell may never be confirmed, so a short run ends on the stronger cell's records alone.
  task serve_stronger(hoh_truth_cell stronger);
    longint limit;
    limit = env.pins.cb.cycle + env.run_cycles();
    while (env.pins.cb.cycle < limit && cell_records(0, stronger.cell_id) < slots)
      env.firmware.serve(env.pins.cb.cycle + 20_000);
  endtask

  virtual function hoh_scenario make_scenario();
    hoh_scn_same_root scenario;
    scenario = new();
    scenario.run_frames = frames;
    return scenario;
  endfunction

  virtual task body();
    int unsigned holders[string];
    hoh_truth_cell stronger;
    hoh_truth_cell weaker;
    real rms;
    int unsigned count;
    int unsigned stronger_records;
    hoh_tb_log::require("record_latency");
    hoh_tb_log::require("truth_identity");
    hoh_tb_log::require("search_identity");
    hoh_tb_log::require("same_root_stronger");
    stronger = env.truth.cells[0];
    weaker = env.truth.cells[1];
    start_searching();
    if (slots > 0) serve_stronger(stronger);
    else serve_slots();
    check_entries(holders);
    note_confirmations();
    stop_run();
    stronger_records = cell_records(0, stronger.cell_id);
    void'(hoh_tb_log::check(holders.exists($sformatf("0/%0d", stronger.cell_id)) && stronger_records >= 2, "same_root_stronger",
                            $sformatf("stronger cell %0d: %0d records", stronger.cell_id, stronger_records)));
    rms = locked_timing_rms(stronger, count);
    if (frames >= 4) begin
      hoh_tb_log::require("same_root_timing");
      void'(hoh_tb_log::check(count >= 10 && rms >= 0.0 && rms <= TARGET_TIMING_RMS_SINGLE, "same_root_timing",
                              $sformatf("stronger cell: timing RMS %.4f sample over %0d records after lock", rms, count)));
    end
    hoh_figure("two cells on one root 3 samples apart, 6 dB, stronger cell",
               $sformatf("%0d records, timing RMS %.4f sample over %0d after lock", stronger_records, rms, count),
               "confirmed, RMS at most 1/16 sample after lock",
               stronger_records >= 2 && (frames < 4 || (count >= 10 && rms <= TARGET_TIMING_RMS_SINGLE)));
    hoh_figure("two cells on one root 3 samples apart, 6 dB, weaker cell",
               $sformatf("%0d records, %0d entries", cell_records(0, weaker.cell_id),
                         holders.exists($sformatf("0/%0d", weaker.cell_id)) ? holders[$sformatf("0/%0d", weaker.cell_id)] : 0),
               "own identity or none, never a wrong identity or second entry",
               !hoh_tb_log::failures.exists("search_identity") && !hoh_tb_log::failures.exists("search_one_entry")
               && !hoh_tb_log::failures.exists("truth_identity") && !hoh_tb_log::failures.exists("record_one_entry"));
  endtask
endclass

// an extended-prefix TDD cell on carrier 0 at 20 MHz beside a normal-prefix FDD cell on carrier 1 at 15 MHz
class hoh_scn_mixed_carriers extends hoh_scenario;
  int unsigned run_frames = 2;

  constraint c_mixed { bw0 == BW_20M; bw1 == BW_15M; tdd0 == 1; extended_cp0 == 1; tdd_config0 == 1; tdd1 == 0;
                       extended_cp1 == 0; cells0 == 1; cells1 == 1; snr_db inside {[15:25]}; gap_bursts == 0;
                       overflow_bursts == 0; }
  constraint c_frames { frames == run_frames; }
  constraint c_wrap { near_wrap == 0; }

  // The record RMS includes the empty uplink subframes, so the reset backoff clips the downlink of
  // the TDD carrier. Clipped samples carry the overflow flag and spoil the search windows around the
  // PSS, so that carrier gets 4 dB more.
  function void post_randomize();
    super.post_randomize();
    for (int c = 0; c < 2; c++) cells[c][0].power_db = 0;
    backoff_db[0] = 16;
  endfunction
endclass

class hoh_test_mixed_carriers extends hoh_top_test_search;
  function new(hoh_env env);
    super.new(env);
    carriers_started = 2;
  endfunction

  virtual function hoh_scenario make_scenario();
    hoh_scn_mixed_carriers scenario;
    scenario = new();
    scenario.run_frames = frames;
    return scenario;
  endfunction

  virtual task body();
    int unsigned holders[string];
    hoh_tb_log::require("record_latency");
    hoh_tb_log::require("truth_identity");
    hoh_tb_log::require("truth_frame_type");
    hoh_tb_log::require("mixed_confirmed");
    start_searching();
    serve_slots();
    check_entries(holders);
    note_confirmations();
    stop_run();
    foreach (env.truth.cells[n]) begin
      hoh_truth_cell planted;
      int unsigned count;
      planted = env.truth.cells[n];
      count = cell_records(planted.carrier, planted.cell_id);
      void'(hoh_tb_log::check(count >= 2, "mixed_confirmed",
                              $sformatf("carrier %0d cell %0d (%s prefix, %s): %0d records", planted.carrier, planted.cell_id,
                                        planted.extended_cp ? "extended" : "normal", planted.tdd ? "TDD" : "FDD", count)));
      hoh_figure($sformatf("%s-prefix %s cell found by search", planted.extended_cp ? "extended" : "normal",
                           planted.tdd ? "TDD" : "FDD"),
                 $sformatf("%0d records with the planted identity, prefix and duplex", count),
                 "confirmed with the right prefix and duplex, and tracked",
                 count >= 2 && !hoh_tb_log::failures.exists("truth_frame_type") && !hoh_tb_log::failures.exists("truth_identity"));
    end
  endtask
endclass
