// One seeded cell on each chosen carrier at 1.4 MHz, seeded a quarter sample late and 66/65,536
// subcarrier off, whose table-ready is timed to a sample index. The seeds and the slot each cell
// starts with go to seed.json for the model.
class hoh_scn_start extends hoh_scenario;
  bit tdd_cell = 1'b0;
  int unsigned tdd_config_cell = 0;
  int unsigned run_frames = 1;
  int unsigned cells_second = 0;
  int unsigned first_slot[2] = '{0, 0};
  int unsigned seed_late_q8 = 64;
  int seed_offset_q16 = 66;
  string folder;

  constraint c_start { bw0 == BW_1M4; bw1 == BW_1M4; tdd0 == tdd_cell; tdd_config0 == tdd_config_cell; tdd1 == 0;
                       extended_cp0 == 0; extended_cp1 == 0; cells0 == 1; cells1 == cells_second; snr_db == 30;
                       gap_bursts == 0; overflow_bursts == 0; }
  constraint c_frames { frames == run_frames; }
  constraint c_wrap { near_wrap == 0; }

  // First frame 480 to 1,440 samples after the preload, so that the seed is in before slot 0. The
  // frame start lies half a sample off the grid, so that the loop, which closes from a quarter
  // sample late, keeps every window on the same whole sample in the design and the model.
  function void post_randomize();
    super.post_randomize();
    for (int c = 0; c < 2; c++)
      for (int n = 0; n < cells[c].size(); n++)
        cells[c][n].timing_q8 = (480 + cells[c][n].timing_q8 / 256 % bw_slot_samples(BW_1M4)) * 256 + 128;
    write_seeds();
  endfunction

  function void write_seeds();
    int handle;
    string text;
    handle = $fopen({folder, "/seed.json"}, "w");
    if (handle == 0) begin
      hoh_tb_log::fail("scenario", $sformatf("cannot write %s/seed.json", folder));
      return;
    end
    text = "[";
    for (int c = 0; c < 2; c++)
      for (int n = 0; n < cells[c].size(); n++)
        text = {text, (text.len() > 1) ? ", " : "", $sformatf("[%0d, %0d, %.8f, %.10f, %0d]", c, n, real'(seed_late_q8) / 256.0,
                                                               real'(seed_offset_q16) / 65536.0, first_slot[c])};
    $fdisplay(handle, "%s]", text);
    $fclose(handle);
  endfunction
endclass

class hoh_test_start extends hoh_top_test_sized;
  hoh_scn_start start;
  // samples from the B response of table-ready to the last index of each carrier's first slot
  int unsigned lead[2] = '{300, 300};
  int unsigned lead_min[2] = '{200, 200};
  int unsigned lead_max[2] = '{400, 400};
  longint unsigned first_last_index[2];

  function new(hoh_env env);
    super.new(env);
  endfunction

  virtual function void shape(hoh_scn_start scenario);
  endfunction

  virtual function hoh_scenario make_scenario();
    start = new();
    start.folder = env.folder;
    shape(start);
    return start;
  endfunction

  function int planted_on(int c);
    foreach (env.truth.cells[n]) if (env.truth.cells[n].carrier == c) return n;
    return -1;
  endfunction

  // the model's first record of the cell, which names the slot the cell must start with
  function hoh_record model_first(int c, int unsigned cell_id, bit measured = 1'b0);
    return env.scoreboard.model_set(c, cell_id).first(c, cell_id, measured);
  endfunction

  function hoh_record design_first(int c, int unsigned cell_id);
    foreach (env.scoreboard.records[n])
      if (env.scoreboard.records[n].fields.w0.carrier == c && env.scoreboard.records[n].fields.w0.cell_id == cell_id)
        return env.scoreboard.records[n];
    return null;
  endfunction

  // seed every planted cell, its timing and offset moved as in seed.json, and leave it PENDING
  task seed_moved(output int unsigned gen[2]);
    foreach (env.truth.cells[n]) begin
      hoh_truth_cell planted;
      longint unsigned total_q8;
      int c;
      planted = env.truth.cells[n];
      c = planted.carrier;
      total_q8 = (planted.first_index << 8) + longint'($rtoi(planted.first_frac * 256.0 + 0.5)) + start.seed_late_q8;
      env.firmware.seed_pending(8 * c, planted.cell_id, (total_q8 >> 8) & INDEX_MASK, int'(total_q8 & 8'hff),
                                int'(planted.freq_offset * 65536.0) + start.seed_offset_q16, planted.extended_cp, planted.tdd,
                                hoh_downlink_mask(planted.tdd, planted.tdd_config), gen[c]);
    end
  endtask

  // table-ready with its B response in the sample period that lies lead samples before the model's
  // first last_index
  task timed_table_ready(int c, int unsigned gen);
    hoh_tick_grid grid;
    hoh_record first;
    longint command_cycle;
    longint b_cycle;
    longint b_sample;
    longint distance;
    int n;
    n = planted_on(c);
    grid = env.sync[c].grid;
    first = model_first(c, env.truth.cells[n].cell_id);
    if (!hoh_tb_log::check(first != null, "start_case", $sformatf("carrier %0d: no model record", c))) return;
    first_last_index[c] = first.fields.w7.last_index;
    command_cycle = grid.index_tick((first_last_index[c] - lead[c]) & INDEX_MASK) + 40;
    void'(hoh_tb_log::check(command_cycle > env.pins.cb.cycle + 2_000, "start_case",
                            $sformatf("carrier %0d: table-ready due in cycle %0d, now %0d", c, command_cycle, env.pins.cb.cycle)));
    env.firmware.serve(command_cycle - 2_000);
    env.firmware.table_ready_in_cycle(8 * c, gen, command_cycle, b_cycle);
    b_sample = grid.sample_at(b_cycle);
    distance = hoh_signed48(first_last_index[c] - grid.index(b_sample));
    hoh_tb_log::note($sformatf("carrier %0d: table-ready B response in cycle %0d at index %0d, model slot %0d last_index %0d, %0d samples later",
                               c, b_cycle, grid.index(b_sample), first.fields.w0.slot, first_last_index[c], distance));
    void'(hoh_tb_log::check(distance >= lead_min[c] && distance <= lead_max[c] && first.fields.w0.slot == start.first_slot[c] % 20,
                            "start_case", $sformatf("carrier %0d: last_index %0d samples after the B response, slot %0d",
                                                    c, distance, first.fields.w0.slot)));
    if (env.scoreboard.unmeasured_first != null) begin
      hoh_record unmeasured;
      unmeasured = env.scoreboard.unmeasured_first.first(c, env.truth.cells[n].cell_id);
      void'(hoh_tb_log::check(unmeasured != null && unmeasured.key() == first.key() && unmeasured.flag(REC_FLAG_NO_MEAS),
                              "start_case", $sformatf("carrier %0d: the unmeasured model does not start with slot %0d unmeasured",
                                                      c, first.fields.w0.slot)));
    end
  endtask

  // The cell's first record is the model's first, released exactly on time, and the cell's first
  // measurement is the model's. The model is the scoreboard's choice for the cell.
  function void check_first_record(int c);
    hoh_record model;
    hoh_record model_measured;
    hoh_record first;
    hoh_record measured;
    int n;
    longint release_cycle;
    n = planted_on(c);
    model = model_first(c, env.truth.cells[n].cell_id);
    model_measured = model_first(c, env.truth.cells[n].cell_id, 1'b1);
    first = design_first(c, env.truth.cells[n].cell_id);
    if (!hoh_tb_log::check(first != null && model != null && model_measured != null, "first_record",
                           $sformatf("carrier %0d: no record", c))) return;
    release_cycle = env.sync[c].grid.index_tick(model.fields.w7.last_index) + hoh_spec_latency(BW_1M4);
    hoh_tb_log::note($sformatf("carrier %0d first record: %s, timing_error %0d (model slot %0d: %0d, first measured slot %0d)", c,
                               first.describe(), $signed(first.fields.w6.timing_error), model.fields.w0.slot,
                               $signed(model.fields.w6.timing_error), model_measured.fields.w0.slot));
    // the seed error must show in the model's first measurement
    void'(hoh_tb_log::check($signed(model_measured.fields.w6.timing_error) <= -48
                            && $signed(model_measured.fields.w6.timing_error) >= -80, "start_case",
                            $sformatf("carrier %0d: model's first measured record %s", c, model_measured.describe())));
    measured = null;
    foreach (env.scoreboard.records[r])
      if (env.scoreboard.records[r].key() == model_measured.key()) measured = env.scoreboard.records[r];
    if (hoh_tb_log::check(measured != null && measured.flag(REC_FLAG_TIMING_VALID), "first_record",
                          $sformatf("carrier %0d: no measured record of slot %0d", c, model_measured.fields.w0.slot)))
      void'(hoh_tb_log::check(longint'($signed(measured.fields.w6.timing_error)) - longint'($signed(model_measured.fields.w6.timing_error)) <= TOL_TIMING_ERROR
                              && longint'($signed(model_measured.fields.w6.timing_error)) - longint'($signed(measured.fields.w6.timing_error)) <= TOL_TIMING_ERROR,
                              "first_record", $sformatf("carrier %0d: timing error %0d/256 in slot %0d, the model's first measurement %0d/256",
                                                        c, $signed(measured.fields.w6.timing_error), measured.fields.w0.slot,
                                                        $signed(model_measured.fields.w6.timing_error))));
    void'(hoh_tb_log::check(first.fields.w0.slot == model.fields.w0.slot && first.fields.w7.last_index == model.fields.w7.last_index,
                            "first_record", $sformatf("carrier %0d: first record of slot %0d (last_index %0d), the model's of slot %0d (last_index %0d)",
                                                      c, first.fields.w0.slot, first.fields.w7.last_index, model.fields.w0.slot,
                                                      model.fields.w7.last_index)));
    void'(hoh_tb_log::check(first.aw_first_cycle == release_cycle, "first_record",
                            $sformatf("carrier %0d: first record's awvalid in cycle %0d, release of slot %0d due in cycle %0d",
                                      c, first.aw_first_cycle, model.fields.w0.slot, release_cycle)));
    void'(hoh_tb_log::check(first.flag(REC_FLAG_TIMING_VALID) == model.flag(REC_FLAG_TIMING_VALID), "first_record",
                            $sformatf("carrier %0d: first record TIMING_VALID %0d, the model's %0d", c,
                                      first.flag(REC_FLAG_TIMING_VALID), model.flag(REC_FLAG_TIMING_VALID))));
  endfunction

  task start_cells();
    int unsigned gen[2];
    for (int c = 0; c < 2; c++) while (env.sync[c].grid == null) @(env.pins.cb);
    seed_moved(gen);
    for (int c = 0; c < 2; c++) if (planted_on(c) >= 0) timed_table_ready(c, gen[c]);
  endtask
endclass

// A TDD cell (mask 0x021) that starts with a seed error: the delay loop builds a rate in slots 0
// and 1, and every uplink slot must coast by it.
class hoh_test_tdd_coast extends hoh_test_start;
  function new(hoh_env env);
    super.new(env);
  endfunction

  virtual function void shape(hoh_scn_start scenario);
    scenario.tdd_cell = 1'b1;
    scenario.tdd_config_cell = 0;
    // The backoff is set against the whole record, uplink silence included, so 12 dB would clip
    // the downlink and mark its windows invalid.
    scenario.backoff_db[0] = 20;
  endfunction

  virtual task body();
    hoh_tb_log::require("start_case");
    hoh_tb_log::require("first_record");
    hoh_tb_log::require("model_exact");
    hoh_tb_log::require("model_frame_start");
    hoh_tb_log::require("model_freq_offset");
    hoh_tb_log::require("model_coast");
    hoh_tb_log::require("lock_rule");
    hoh_tb_log::require("coast_records");
    bring_up();
    start_cells();
    serve_slots();
    stop_run();
    check_first_record(0);
    void'(hoh_tb_log::check(env.scoreboard.coast_checks + 2 >= slots, "coast_records",
                            $sformatf("%0d unmeasured records compared by their step, %0d records wanted",
                                      env.scoreboard.coast_checks, slots)));
    check_unmodelled();
  endtask
endclass

// FDD cells whose table-ready comes a few samples before the last index of slot 11 (carrier 0) and
// slot 14 (carrier 1). The first record must be of that slot. The scheduler may take the timing
// before or after that slot's last window, so the slot is measured, or it coasts from the seed and
// the next slot carries the first measurement. The model's records of both cases are loaded and
// the scoreboard holds each cell to the one its first record names.
class hoh_test_first_record extends hoh_test_start;
  function new(hoh_env env);
    super.new(env);
    lead = '{10, 6};
    lead_min = '{4, 4};
    lead_max = '{12, 12};
  endfunction

  virtual function void shape(hoh_scn_start scenario);
    scenario.cells_second = 1;
    scenario.run_frames = 2;
    scenario.first_slot = '{11, 14};
  endfunction

  virtual function void configure();
    env.scoreboard.unmeasured_first = new();
    for (int c = 0; c < 2; c++)
      void'(env.scoreboard.unmeasured_first.load($sformatf("%s/records_unmeasured_c%0d.hex", env.folder, c)));
  endfunction

  virtual task body();
    int unsigned exact[6];
    int unsigned records[6];
    hoh_tb_log::require("start_case");
    hoh_tb_log::require("first_record");
    hoh_tb_log::require("model_alternative");
    hoh_tb_log::require("model_exact");
    hoh_tb_log::require("spec_latency");
    bring_up();
    start_cells();
    serve_slots();
    stop_run();
    for (int c = 0; c < 2; c++) check_first_record(c);
    check_spec_latency(exact, records);
    check_unmodelled();
  endtask
endclass

function automatic hoh_top_test hoh_make_start_test(string name, hoh_env env);
  hoh_test_tdd_coast coast;
  hoh_test_first_record first;
  if (name == "top_tdd_coast") begin
    coast = new(env);
    return coast;
  end
  if (name == "top_first_record") begin
    first = new(env);
    return first;
  end
  return null;
endfunction
