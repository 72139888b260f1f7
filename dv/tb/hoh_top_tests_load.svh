// Two 20 MHz carriers with eight FDD cells each. Cells spread in timing or all on one frame
// timing. With search, the last cell of each carrier is left to the searcher and is 6 dB above
// the others, and in the aligned case its root is one no seeded cell of its carrier uses, because a
// peak on the position of an entry in use starts no confirmation.
class hoh_scn_full_load extends hoh_scenario;
  bit aligned = 1'b0;
  bit with_search = 1'b0;
  int unsigned run_frames = 1;

  constraint c_full_load { bw0 == BW_20M; bw1 == BW_20M; cells0 == 8; cells1 == 8; tdd0 == 0; tdd1 == 0;
                           extended_cp0 == 0; extended_cp1 == 0; snr_db inside {[15:25]}; gap_bursts == 0;
                           overflow_bursts == 0; }
  constraint c_frames { frames == run_frames; }
  constraint c_wrap { near_wrap == 0; }

  function void post_randomize();
    int unsigned common_q8;
    super.post_randomize();
    common_q8 = cells[0][0].timing_q8 % (2 * bw_slot_samples(BW_20M) * 256);
    for (int c = 0; c < 2; c++)
      for (int n = 0; n < cells[c].size(); n++) begin
        hoh_cell_spec spec;
        spec = cells[c][n];
        spec.power_db = (with_search && n == 7) ? 0 : -6;
        if (aligned) spec.timing_q8 = common_q8;
        else spec.timing_q8 = (common_q8 + n * (bw_slot_samples(BW_20M) / 8) * 256 + c * 97 * 256 + spec.timing_q8 % 256)
                              % (20 * bw_slot_samples(BW_20M) * 256);
        // identities 3 N1 + N2 with N2 of 0 or 1 for the seeded cells, 2 for the searched cell
        spec.cell_id = 3 * (17 * c + 2 * n + 1) + ((with_search && aligned) ? ((n == 7) ? 2 : n % 2) : n % 3);
      end
  endfunction
endclass

// The loop command a test holds at the scheduler, read by the probe in tb_scanner. The command of
// the planned cell whose index lies after after_index and at or before until_index is held until
// the generator has made the first window of the slot it names.
class hoh_late_plan;
  static bit armed = 1'b0;
  static int unsigned carrier;
  static int unsigned entry;
  static int unsigned slot;
  static longint unsigned after_index;
  static longint unsigned until_index;
  static longint held_cycle = -1;
  static longint released_cycle = -1;
endclass

// No FFT deadline missed at full load: DEADLINE_DROPS of both carriers, the DEADLINE flag of every
// record and the interrupt. FFT_BUSY is read at every completed occupancy window.
class hoh_test_full_load extends hoh_top_test_sized;
  bit aligned;
  bit with_search;
  int unsigned track_frames = 2;
  int unsigned occupancy_window = 0;
  real busy_sum = 0.0;
  real busy_peak = 0.0;
  int unsigned busy_windows = 0;
  int unsigned deadline_records = 0;
  longint tracking_cycle = -1;
  int late_carrier = -1;
  int unsigned late_entry = 3;
  int unsigned late_count = 1;
  longint unsigned late_last_index;

  function new(hoh_env env, bit aligned, bit with_search);
    super.new(env);
    this.aligned = aligned;
    this.with_search = with_search;
    search = with_search;
    if (!$value$plusargs("track_frames=%d", track_frames)) track_frames = 2;
    if (!$value$plusargs("fft_window=%d", occupancy_window)) occupancy_window = 0;
  endfunction

  virtual function hoh_scenario make_scenario();
    hoh_scn_full_load scenario;
    if (late_carrier >= 0) write_late_plan();
    scenario = new();
    scenario.aligned = aligned;
    scenario.with_search = with_search;
    scenario.run_frames = frames;
    return scenario;
  endfunction

  // both passes write the same file, the scenario pass before the model runs
  function void write_late_plan();
    int handle;
    handle = $fopen({env.folder, "/late.json"}, "w");
    if (handle == 0) begin
      hoh_tb_log::fail("scenario", $sformatf("cannot write %s/late.json", env.folder));
      return;
    end
    $fdisplay(handle, "[[%0d, %0d, %0d]]", late_carrier, late_entry, late_count);
    $fclose(handle);
  endfunction

  // the late slot and the one before it among the model's records of the cell, by last_index
  function bit plan_hold();
    int unsigned cell_id;
    int unsigned entry;
    longint unsigned last[$];
    hoh_record slot_record[longint unsigned];
    entry = 0;
    cell_id = 0;
    foreach (env.truth.cells[n])
      if (env.truth.cells[n].carrier == late_carrier) begin
        if (entry == late_entry) cell_id = env.truth.cells[n].cell_id;
        entry++;
      end
    foreach (env.expected.by_key[key]) begin
      hoh_record record;
      record = env.expected.by_key[key];
      if (record.fields.w0.carrier == late_carrier && record.fields.w0.cell_id == cell_id) begin
        last.push_back(record.fields.w7.last_index);
        slot_record[record.fields.w7.last_index] = record;
      end
    end
    last.sort();
    if (last.size() <= late_count || late_count == 0) return 1'b0;
    late_last_index = last[late_count];
    hoh_late_plan::carrier = late_carrier;
    hoh_late_plan::entry = late_entry;
    hoh_late_plan::slot = slot_record[late_last_index].fields.w0.slot;
    hoh_late_plan::after_index = last[late_count-1];
    hoh_late_plan::until_index = late_last_index;
    hoh_late_plan::armed = 1'b1;
    return 1'b1;
  endfunction

  function void require_late();
    hoh_tb_log::require("late_hold");
    hoh_tb_log::require("late_record");
    void'(hoh_tb_log::check(plan_hold(), "late_hold", "no model record for the late slot"));
  endfunction

  function void check_late();
    bit found;
    void'(hoh_tb_log::check(hoh_late_plan::held_cycle >= 0 && hoh_late_plan::released_cycle >= 0, "late_hold",
                            $sformatf("command held in cycle %0d, released in cycle %0d", hoh_late_plan::held_cycle,
                                      hoh_late_plan::released_cycle)));
    found = 1'b0;
    foreach (env.scoreboard.records[n]) begin
      hoh_record record;
      record = env.scoreboard.records[n];
      if (record.fields.w0.carrier == late_carrier && record.fields.w0.entry == late_entry
          && record.fields.w7.last_index == late_last_index) begin
        found = 1'b1;
        void'(hoh_tb_log::check(record.flag(REC_FLAG_EARLIER_SET) && record.flag(REC_FLAG_TIMING_VALID), "late_record",
                                {"late slot without EARLIER_SET and TIMING_VALID: ", record.describe()}));
      end
    end
    void'(hoh_tb_log::check(found, "late_record", $sformatf("no record of the late slot (last index %0d)",
                                                             late_last_index)));
    hoh_tb_log::note($sformatf("command held from cycle %0d to %0d", hoh_late_plan::held_cycle,
                               hoh_late_plan::released_cycle));
  endfunction

  // The seven seeded cells add their energy to every search window, so the searched cell's metric
  // reaches the reset DETECT_THRESHOLD only when summed over eight half-frames.
  virtual function void configure();
    env.firmware.search_half_frames = with_search ? 8 : 2;
    if (with_search) env.scoreboard.check_model_loops = 1'b0;
  endfunction

  task seed_load_cells();
    foreach (env.truth.cells[n]) begin
      hoh_truth_cell planted;
      int unsigned entry;
      planted = env.truth.cells[n];
      entry = 0;
      foreach (env.truth.cells[m]) if (m < n && env.truth.cells[m].carrier == planted.carrier) entry++;
      if (with_search && entry == 7) continue;
      env.firmware.seed(8 * planted.carrier + entry, planted.cell_id, planted.first_index, int'(planted.first_frac * 256.0) & 8'hff,
                        int'(planted.freq_offset * 65536.0), planted.extended_cp, planted.tdd, 10'h3ff);
    end
  endtask

  // FFT_BUSY of every completed window, against the window in cycles
  task watch_occupancy();
    logic [31:0] windows;
    logic [31:0] last_windows;
    logic [31:0] busy;
    logic [31:0] length;
    env.bus.read_ok(HOH_FFT_WINDOWS, last_windows);
    forever begin
      repeat (10_000) @(env.pins.cb);
      env.bus.read_ok(HOH_FFT_WINDOWS, windows);
      if (windows == last_windows) continue;
      env.bus.read_ok(HOH_FFT_BUSY, busy);
      env.bus.read_ok(HOH_FFT_WINDOW, length);
      last_windows = windows;
      // only windows that opened after every cell tracked
      if (tracking_cycle < 0 || env.pins.cb.cycle - 10_000 - longint'(length) < tracking_cycle) continue;
      busy_windows++;
      busy_sum += 100.0 * busy / length;
      if (100.0 * busy / length > busy_peak) busy_peak = 100.0 * busy / length;
      hoh_tb_log::note($sformatf("cycle %0d: FFT_BUSY %0d of %0d cycles, %.1f %%", env.pins.cb.cycle, busy, length,
                                 100.0 * busy / length));
    end
  endtask

  // every entry of both carriers in TRACK
  task wait_tracking(longint limit);
    logic [31:0] status;
    int unsigned tracking;
    while (env.pins.cb.cycle < limit) begin
      tracking = 0;
      for (int unsigned number = 0; number < 16; number++) begin
        env.bus.read_ok(env.firmware.cell_reg(number, HOH_CELL_STATUS), status);
        if ((status & HOH_CELL_STATUS_STATE_MASK) == HOH_CELL_TRACK) tracking++;
      end
      if (tracking == 16) break;
      env.firmware.serve(env.pins.cb.cycle + 50_000);
    end
    void'(hoh_tb_log::check(tracking == 16, "load_all_tracking",
                            $sformatf("%0d of 16 cells in TRACK by cycle %0d", tracking, env.pins.cb.cycle)));
    tracking_cycle = env.pins.cb.cycle;
    hoh_tb_log::note($sformatf("cycle %0d: %0d cells in TRACK", tracking_cycle, tracking));
  endtask

  task check_deadlines();
    logic [31:0] drops;
    for (int c = 0; c < 2; c++) begin
      env.bus.read_ok(env.firmware.carrier_reg(c, HOH_DEADLINE_DROPS), drops);
      void'(hoh_tb_log::check(drops == 0, "load_deadline_drops", $sformatf("carrier %0d: %0d jobs dropped at their deadline",
                                                                        c, drops)));
    end
    void'(hoh_tb_log::check(!env.firmware.irq_seen.exists(7), "load_deadline_drops", "IRQ.DEADLINE_DROP raised"));
    foreach (env.scoreboard.records[n])
      if (env.scoreboard.records[n].flag(REC_FLAG_DEADLINE)) begin
        deadline_records++;
        void'(hoh_tb_log::check(1'b0, "load_deadline_drops", {"record with DEADLINE: ", env.scoreboard.records[n].describe()}));
      end
  endtask

  virtual task body();
    logic [31:0] peak;
    longint track_end;
    hoh_tb_log::require("record_latency");
    hoh_tb_log::require("model_exact");
    hoh_tb_log::require("load_deadline_drops");
    hoh_tb_log::require("load_all_tracking");
    hoh_tb_log::require("load_records");
    if (with_search) hoh_tb_log::require("truth_identity");
    bring_up();
    if (occupancy_window > 0) env.bus.write_ok(HOH_FFT_WINDOW, occupancy_window);
    seed_load_cells();
    fork
      watch_occupancy();
    join_none
    wait_tracking(env.pins.cb.cycle + env.run_cycles());
    track_end = env.pins.cb.cycle + longint'(track_frames) * 20 * bw_slot_samples(BW_20M) * bw_cycles_per_sample(BW_20M);
    if (slots > 0) track_end = env.pins.cb.cycle + longint'(slots) * bw_slot_samples(BW_20M) * bw_cycles_per_sample(BW_20M)
                                + bw_record_latency(BW_20M);
    env.firmware.serve(track_end);
    check_deadlines();
    env.bus.read_ok(HOH_FFT_BUSY_PEAK, peak);
    stop_run();
    check_unmodelled();
    check_load_records();
    hoh_figure($sformatf("full load, %s cells%s, deadline drops", aligned ? "aligned" : "spread",
                         with_search ? " with one searched per carrier" : ""),
               $sformatf("%0d drops over %0d cycles of tracking", hoh_tb_log::failures.exists("load_deadline_drops")
                         ? hoh_tb_log::failures["load_deadline_drops"] : 0, track_end - tracking_cycle),
               "no deadline missed over two frames", !hoh_tb_log::failures.exists("load_deadline_drops"));
    hoh_figure($sformatf("full load, %s cells, FFT occupancy", aligned ? "aligned" : "spread"),
               $sformatf("mean %.1f %%, peak %.1f %% over %0d windows (FFT_BUSY_PEAK %0d)",
                         (busy_windows > 0) ? busy_sum / busy_windows : 0.0, busy_peak, busy_windows, peak),
               "reported, architecture budget 48.5 %", busy_windows > 0);
  endtask

  // every cell writes its records while the others track
  function void check_load_records();
    foreach (env.truth.cells[n]) begin
      int unsigned count;
      count = 0;
      foreach (env.scoreboard.records[m]) begin
        hoh_record record;
        record = env.scoreboard.records[m];
        if (record.fields.w0.carrier == env.truth.cells[n].carrier && record.fields.w0.cell_id == env.truth.cells[n].cell_id
            && record.aw_first_cycle >= tracking_cycle)
          count++;
      end
      void'(hoh_tb_log::check(count >= 2, "load_records",
                              $sformatf("carrier %0d cell %0d: %0d records after every cell tracked",
                                        env.truth.cells[n].carrier, env.truth.cells[n].cell_id, count)));
    end
  endfunction
endclass

// Soft reset or disable of carrier 1 in mid-traffic at full load, carrier 0 undisturbed, and carrier
// 1 started again with a register access and its first sample beat in the first cycle after
class hoh_test_carrier_reset extends hoh_test_full_load;
  bit disable_only;

  function new(hoh_env env, bit disable_only);
    super.new(env, 1'b0, 1'b0);
    this.disable_only = disable_only;
    // a disabled carrier keeps the gap count of the periods between the source stop and the write
    if (disable_only) extra_gaps = 4;
  endfunction

  virtual task body();
    longint reset_cycle;
    hoh_tb_log::require("record_latency");
    hoh_tb_log::require("model_exact");
    hoh_tb_log::require("load_deadline_drops");
    hoh_tb_log::require("reset_other_carrier");
    hoh_tb_log::require("reset_first_cycle");
    hoh_tb_log::require("reset_tracks_again");
    bring_up();
    seed_load_cells();

    // mid-traffic: after records of both carriers, in the middle of a slot's jobs
    env.firmware.serve(env.pins.cb.cycle + 2 * slot_cycles() + bw_record_latency(BW_20M));
    reset_carrier1(disable_only, reset_cycle);
    check_deadlines();
    stop_run();
    check_unmodelled();
    check_other_carrier(reset_cycle, env.pins.cb.cycle, disable_only);
  endtask

  function longint slot_cycles();
    return longint'(bw_slot_samples(BW_20M)) * bw_cycles_per_sample(BW_20M);
  endfunction

  // Carrier 1 soft reset or disabled, then started again with its first sample beat and a register
  // read in the first cycle after the write, and seeded for the frame that follows.
  task reset_carrier1(bit disable_carrier, output longint reset_cycle);
    logic [31:0] value;
    hoh_axi_resp_e resp;
    longint restart_cycle;
    longint response_cycle;
    env.scoreboard.process();
    // A beat presented must stay until taken, so the source stops first and leaves no beat to be
    // taken by the restarted carrier.
    env.drivers[2].stop();
    env.drivers[3].stop();
    while (!env.drivers[2].done() || !env.drivers[3].done()) @(env.pins.cb);
    reset_cycle = env.pins.cb.cycle;
    if (disable_carrier) env.firmware.set_ctrl(2'b01, 2'b00);
    else env.firmware.set_ctrl(2'b11, 2'b10);
    hoh_tb_log::note($sformatf("cycle %0d: carrier 1 %s", reset_cycle, disable_carrier ? "disabled" : "in soft reset"));
    env.firmware.serve(env.pins.cb.cycle + slot_cycles() / 2);
    env.scoreboard.process();

    // carrier 1 again: sample 0 offered and a register read issued in the cycle after the write
    restart_cycle = env.pins.cb.cycle + 20;
    env.drivers[2].start(BW_20M, env.scenario.preload[1]);
    env.drivers[3].start(BW_20M, env.scenario.preload[1]);
    env.sync[1].go_cycle = restart_cycle + 1;
    fork
      begin
        hoh_axi_resp_e read_resp;
        logic [31:0] status;
        while (env.pins.cb.cycle < restart_cycle) @(env.pins.cb);
        env.bus.max_delay = 0;
        env.bus.read(env.firmware.carrier_reg(1, HOH_CAR_STATUS), status, read_resp);
        env.bus.max_delay = 3;
        void'(hoh_tb_log::check(read_resp == AXI_OKAY, "reset_first_cycle", "register read at the restart not OKAY"));
      end
    join_none
    env.bus.write_in_cycle(restart_cycle, HOH_CTRL, 32'h3, resp);
    response_cycle = env.pins.cb.cycle;
    void'(hoh_tb_log::check(resp == AXI_OKAY, "reset_first_cycle", "CTRL write ending the reset not OKAY"));
    while (env.sync[1].t0 < 0 && env.pins.cb.cycle < restart_cycle + 100) @(env.pins.cb);
    void'(hoh_tb_log::check(env.sync[1].t0 > restart_cycle && env.sync[1].t0 <= response_cycle + 2, "reset_first_cycle",
                            $sformatf("first beat of carrier 1 taken in cycle %0d, the write in %0d, its response in %0d",
                                      env.sync[1].t0, restart_cycle, response_cycle)));
    env.bus.read_ok(env.firmware.carrier_reg(1, HOH_CAR_STATUS), value);
    void'(hoh_tb_log::check((value & HOH_CAR_STATUS_ACTIVE) != 0, "reset_first_cycle",
                            $sformatf("CAR_STATUS 0x%08x after the restart", value)));

    // the carrier tracks its cells again from seeds
    restart_seeds();
    env.firmware.serve(env.pins.cb.cycle + ((slots > 0) ? slots : 3) * slot_cycles() + bw_record_latency(BW_20M));
  endtask

  // seeds of carrier 1 after the restart, for the frame that follows in the replayed waveform
  task restart_seeds();
    foreach (env.truth.cells[n]) begin
      hoh_truth_cell planted;
      int unsigned entry;
      planted = env.truth.cells[n];
      if (planted.carrier != 1) continue;
      entry = 0;
      foreach (env.truth.cells[m]) if (m < n && env.truth.cells[m].carrier == 1) entry++;
      env.firmware.seed(8 + entry, planted.cell_id, planted.first_index, int'(planted.first_frac * 256.0) & 8'hff,
                        int'(planted.freq_offset * 65536.0), planted.extended_cp, planted.tdd, 10'h3ff);
    end
  endtask

  // carrier 0 wrote one record per cell and slot throughout, and carrier 1 records again before until_cycle
  function void check_other_carrier(longint reset_cycle, longint until_cycle, bit disable_carrier);
    int last_slot[int unsigned];
    int unsigned missing;
    int unsigned again;
    missing = 0;
    again = 0;
    foreach (env.scoreboard.records[n]) begin
      hoh_record record;
      record = env.scoreboard.records[n];
      if (record.fields.w0.carrier == 1) begin
        if (record.aw_first_cycle > reset_cycle + 4 * bw_record_latency(BW_20M) && record.aw_first_cycle < until_cycle
            && record.flag(REC_FLAG_TIMING_VALID))
          again++;
        continue;
      end
      if (last_slot.exists(record.fields.w0.cell_id) && (last_slot[record.fields.w0.cell_id] + 1) % 20 != record.fields.w0.slot)
        missing++;
      last_slot[record.fields.w0.cell_id] = record.fields.w0.slot;
    end
    void'(hoh_tb_log::check(missing == 0, "reset_other_carrier",
                            $sformatf("carrier 0: %0d slots missing from its cells' records", missing)));
    void'(hoh_tb_log::check(again >= 8, "reset_tracks_again",
                            $sformatf("carrier 1: %0d measured records after the restart", again)));
    hoh_figure($sformatf("%s of one carrier at full load", disable_carrier ? "disable" : "soft reset"),
               $sformatf("%0d slots missing on the other carrier, %0d measured records after the restart", missing, again),
               "other carrier undisturbed, the reset carrier tracks again", missing == 0 && again >= 8);
  endfunction
endclass

// One cell of the spread full load, carrier 1 entry 3, gets its loop command for its slot 1 after
// that slot's first window, so the slot is made on the earlier set. The model takes the same slot
// as late from late.json, and the scoreboard compares the record's EARLIER_SET and errors with it.
class hoh_test_late_command extends hoh_test_full_load;
  function new(hoh_env env);
    super.new(env, 1'b0, 1'b0);
    late_carrier = 1;
  endfunction

  virtual task body();
    require_late();
    super.body();
    check_late();
  endtask
endclass

// Full load with a one-slot occupancy window until every cell has tracked for +slots slots, then
// carrier 1 soft reset and later disabled, each in mid-traffic, with carrier 0 undisturbed. With
// +late_command the loop command of carrier 0 entry 3 for its slot 1 is held as in
// top_late_command. Carrier 1 replays its slots after each restart, so the late slot is not put
// there.
class hoh_test_load_reset extends hoh_test_carrier_reset;
  function new(hoh_env env);
    super.new(env, 1'b1);
    if ($test$plusargs("late_command")) late_carrier = 0;
  endfunction

  virtual task body();
    logic [31:0] peak;
    longint soft_reset_cycle;
    longint disable_cycle;
    hoh_tb_log::require("record_latency");
    hoh_tb_log::require("model_exact");
    hoh_tb_log::require("load_deadline_drops");
    hoh_tb_log::require("load_all_tracking");
    hoh_tb_log::require("load_records");
    hoh_tb_log::require("reset_other_carrier");
    hoh_tb_log::require("reset_first_cycle");
    hoh_tb_log::require("reset_tracks_again");
    if (late_carrier >= 0) require_late();
    bring_up();
    if (occupancy_window > 0) env.bus.write_ok(HOH_FFT_WINDOW, occupancy_window);
    seed_load_cells();
    fork
      watch_occupancy();
    join_none
    wait_tracking(env.pins.cb.cycle + env.run_cycles());
    env.firmware.serve(env.pins.cb.cycle + longint'((slots > 0) ? slots : 3) * slot_cycles() + bw_record_latency(BW_20M));
    if (late_carrier >= 0) check_late();
    check_deadlines();
    check_load_records();
    env.bus.read_ok(HOH_FFT_BUSY_PEAK, peak);
    hoh_figure("full load, spread cells, FFT occupancy",
               $sformatf("mean %.1f %%, peak %.1f %% over %0d windows (FFT_BUSY_PEAK %0d)",
                         (busy_windows > 0) ? busy_sum / busy_windows : 0.0, busy_peak, busy_windows, peak),
               "reported, architecture budget 48.5 %", busy_windows > 0);

    reset_carrier1(1'b0, soft_reset_cycle);
    reset_carrier1(1'b1, disable_cycle);
    check_deadlines();
    stop_run();
    check_unmodelled();
    check_other_carrier(soft_reset_cycle, disable_cycle, 1'b0);
    check_other_carrier(disable_cycle, env.pins.cb.cycle, 1'b1);
  endtask
endclass

function automatic hoh_top_test hoh_make_scanner_test(string name, hoh_env env);
  hoh_test_bandwidth bandwidth;
  hoh_test_half_offset half;
  hoh_test_window_faults faults;
  hoh_test_wrap_pps wrap;
  hoh_test_full_load load;
  hoh_test_carrier_reset carrier_reset;
  hoh_test_same_root same_root;
  hoh_test_mixed_carriers mixed;
  hoh_test_late_command late;
  hoh_test_load_reset load_reset;
  case (name)
    "top_load_reset": begin
      load_reset = new(env);
      return load_reset;
    end
    "top_bw_1m4_3m": begin
      bandwidth = new(env, BW_1M4, BW_3M);
      return bandwidth;
    end
    "top_bw_5m_10m": begin
      bandwidth = new(env, BW_5M, BW_10M);
      return bandwidth;
    end
    "top_bw_15m_20m": begin
      bandwidth = new(env, BW_15M, BW_20M);
      return bandwidth;
    end
    "top_offset_half": begin
      half = new(env, 128, -128);
      return half;
    end
    "top_offset_half_wide": begin
      half = new(env, 640, -384);
      return half;
    end
    "top_gap_window": begin
      faults = new(env);
      return faults;
    end
    "top_wrap_pps": begin
      wrap = new(env);
      return wrap;
    end
    "top_same_root_close": begin
      same_root = new(env);
      return same_root;
    end
    "top_mixed_carriers": begin
      mixed = new(env);
      return mixed;
    end
    "top_load_spread": begin
      load = new(env, 1'b0, 1'b0);
      return load;
    end
    "top_load_aligned": begin
      load = new(env, 1'b1, 1'b0);
      return load;
    end
    "top_load_spread_search": begin
      load = new(env, 1'b0, 1'b1);
      return load;
    end
    "top_load_aligned_search": begin
      load = new(env, 1'b1, 1'b1);
      return load;
    end
    "top_late_command": begin
      late = new(env);
      return late;
    end
    "top_soft_reset_load": begin
      carrier_reset = new(env, 1'b0);
      return carrier_reset;
    end
    "top_disable_load": begin
      carrier_reset = new(env, 1'b1);
      return carrier_reset;
    end
    default: return null;
  endcase
endfunction
