// Runs that stop once every planted cell has given +slots measured records (LOCKED ones where lock
// is part of the case), counted from record first_record. +slots=0 plays the whole waveform.
class hoh_test_basic extends hoh_top_test_sized;
  bit locked_only = 1'b1;
  int unsigned first_record = 0;

  function new(hoh_env env, int unsigned wanted);
    super.new(env);
    if (!$value$plusargs("slots=%d", slots)) slots = wanted;
  endfunction

  function int unsigned counted_records(hoh_truth_cell planted);
    int unsigned count;
    count = 0;
    for (int n = int'(first_record); n < env.scoreboard.records.size(); n++) begin
      hoh_record record;
      record = env.scoreboard.records[n];
      if (record.fields.w0.carrier != planted.carrier || record.fields.w0.cell_id != planted.cell_id) continue;
      if (record.flag(REC_FLAG_NO_MEAS) || (locked_only && record.fields.w0.lock != LOCK_LOCKED)) continue;
      count++;
    end
    return count;
  endfunction

  virtual function bit records_done();
    foreach (env.truth.cells[n]) if (counted_records(env.truth.cells[n]) < slots) return 1'b0;
    return 1'b1;
  endfunction

  virtual task body();
    hoh_tb_log::require("record_latency");
    hoh_tb_log::require("model_frame_start");
    hoh_tb_log::require("truth_frame_start");
    bring_up();
    seed_planted_cells();
    serve_slots();
    stop_run();
  endtask
endclass

// One cell at 1.4 MHz, found by search, confirmed, answered and tracked. With +hold_pending the
// answer waits for the next search cycle, as in top_pending_delay, before the cell is tracked to lock.
// With +noise_carrier the second carrier, which has no cell, is searched as a false-cell run.
class hoh_test_smoke extends hoh_test_basic;
  bit hold_pending = 1'b0;
  bit noise_carrier = 1'b0;
  int unsigned search_frames = 4;

  function new(hoh_env env, int unsigned wanted = 0);
    super.new(env, wanted);
    search = 1'b1;
    noise_carrier = $test$plusargs("noise_carrier");
    if ($test$plusargs("hold_pending")) begin
      hold_pending = 1'b1;
      search_frames = 6;
    end
  endfunction

  // two half-frames a search cycle keep the run to four frames, six with the held answer
  virtual function void configure();
    env.firmware.search_half_frames = 2;
    env.scoreboard.check_model_loops = 1'b0;
    if (hold_pending) env.firmware.pending_delay_cycles = longint'(env.firmware.search_half_frames) * 9600 * 176 + 1000;
    if (noise_carrier) env.firmware.answer_carrier[1] = 1'b0;
  endfunction

  virtual function hoh_scenario make_scenario();
    hoh_scn_search scenario;
    scenario = new();
    scenario.search_frames = search_frames;
    return scenario;
  endfunction

  // the second carrier has no cell and is left off, to halve the search load, unless it is the noise run
  virtual function int unsigned started_carriers();
    return noise_carrier ? 2 : 1;
  endfunction

  // PENDING entries of the noise carrier within 20 ms of its first sample are false cells
  function void check_false_cells();
    longint limit;
    int unsigned found;
    string identities;
    if (!hoh_tb_log::check(env.sync[1].grid != null, "target_false_cells", "the noise carrier never started")) return;
    limit = env.sync[1].grid.tick(0) + NOISE_RUN_CYCLES;
    found = 0;
    identities = "";
    foreach (env.firmware.unanswered[n])
      if (env.firmware.unanswered[n].cell_number / 8 == 1 && env.firmware.unanswered[n].cycle <= limit) begin
        found++;
        identities = {identities, $sformatf(" %0d", env.firmware.unanswered[n].cell_id)};
      end
    void'(hoh_tb_log::check(env.pins.cb.cycle > limit, "target_false_cells",
                            $sformatf("the run ended in cycle %0d, before 20 ms of noise in cycle %0d", env.pins.cb.cycle, limit)));
    void'(hoh_tb_log::check(found <= FALSE_CELLS_ALLOWED, "target_false_cells",
                            $sformatf("carrier 1: %0d cells confirmed on noise:%s", found, identities)));
    hoh_target_figure($sformatf("false cells, 1.4 MHz noise, seed %0d carrier 1, 20 ms", env.scenario.seed),
                      $sformatf("%0d confirmed%s", found, (found > 0) ? {" (identities", identities, ")"} : ""),
                      $sformatf("at most %0d over %0d runs of 20 ms", FALSE_CELLS_ALLOWED, FALSE_CELL_RUNS));
  endfunction

  // cell table counters of carrier 0 in the log whenever they change
  task watch_cells();
    logic [31:0] values[4];
    logic [31:0] last[4];
    last = '{default: '1};
    forever begin
      repeat (16384) @(env.pins.cb);
      env.bus.read_ok(HOH_CELL_PENDING_MAP, values[0]);
      env.bus.read_ok(env.firmware.carrier_reg(0, HOH_CAR_STATUS), values[1]);
      env.bus.read_ok(env.firmware.carrier_reg(0, HOH_CONFIRM_STARTS), values[2]);
      env.bus.read_ok(env.firmware.carrier_reg(0, HOH_CONFIRM_REJECTS), values[3]);
      if (values != last)
        hoh_tb_log::note($sformatf("cycle %0d: pending map 0x%04x, carrier 0 status 0x%03x, %0d confirmations, %0d rejected",
                                   env.pins.cb.cycle, values[0], values[1], values[2], values[3]));
      last = values;
    end
  endtask

  // The held answer is checked at the second record, where top_pending_delay stops, and the run
  // then goes on to the LOCKED records.
  virtual task body();
    hoh_tb_log::require("record_latency");
    hoh_tb_log::require("truth_identity");
    hoh_tb_log::require("lock_rule");
    hoh_tb_log::require("truth_frame_start");
    hoh_tb_log::require("truth_freq_offset");
    if (hold_pending) begin
      hoh_tb_log::require("pending_single_entry");
      hoh_tb_log::require("pending_one_entry");
    end
    if (noise_carrier) hoh_tb_log::require("target_false_cells");
    bring_up();
    fork
      watch_cells();
    join_none
    if (hold_pending) begin
      locked_only = 1'b0;
      serve_slots();
      check_single_entry();
      locked_only = 1'b1;
    end
    serve_slots();
    stop_run();
    if (noise_carrier) check_false_cells();
  endtask

  // exactly one entry of the carrier holds the planted identity
  task check_single_entry();
    logic [31:0] status;
    logic [31:0] starts;
    int unsigned holders;
    hoh_truth_cell planted;
    planted = env.truth.cells[0];
    holders = 0;
    for (int unsigned entry = 0; entry < 8; entry++) begin
      env.bus.read_ok(env.firmware.cell_reg(8 * planted.carrier + entry, HOH_CELL_STATUS), status);
      if ((status & HOH_CELL_STATUS_STATE_MASK) != HOH_CELL_FREE
          && ((status >> HOH_CELL_STATUS_CELL_ID_SHIFT) & HOH_CELL_STATUS_CELL_ID_MASK) == planted.cell_id)
        holders++;
    end
    void'(hoh_tb_log::check(holders == 1, "pending_single_entry",
                            $sformatf("%0d entries hold identity %0d", holders, planted.cell_id)));
    env.bus.read_ok(env.firmware.carrier_reg(planted.carrier, HOH_CONFIRM_STARTS), starts);
    void'(hoh_tb_log::check(env.firmware.table_ready_accepted == 1, "pending_single_entry",
                            $sformatf("%0d table-ready commands accepted", env.firmware.table_ready_accepted)));

    // A peak of the cell more than two positions from its entry may start a confirmation, which
    // must end FREE on the identity, so only the PENDING map after the delay is checked.
    void'(hoh_tb_log::check($countones(env.firmware.pending_map_at_answer[8 * planted.carrier +: 8]) == 1,
                            "pending_one_entry", $sformatf("CELL_PENDING_MAP 0x%04x after the next search cycle",
                                                           env.firmware.pending_map_at_answer)));
    hoh_tb_log::note($sformatf("CONFIRM_STARTS %0d at PENDING, %0d at table-ready, %0d at the end",
                               env.firmware.confirm_starts_at_pending[planted.carrier],
                               env.firmware.confirm_starts_at_answer[planted.carrier], starts));
  endtask
endclass

// PENDING answered only after the next search cycle, whose peak of the same cell must start nothing.
// PENDING comes near 16 ms, the next peak list at 20 ms and table-ready near 26 ms, so the third
// frame still holds records of the cell.
class hoh_test_pending_delay extends hoh_test_smoke;
  function new(hoh_env env, int unsigned wanted = 0);
    super.new(env, wanted);
    locked_only = 1'b0;
    hold_pending = 1'b1;
    search_frames = 3;
  endfunction

  virtual task body();
    hoh_tb_log::require("record_latency");
    hoh_tb_log::require("truth_identity");
    hoh_tb_log::require("pending_single_entry");
    hoh_tb_log::require("pending_one_entry");
    bring_up();
    fork
      watch_cells();
    join_none
    serve_slots();
    check_single_entry();
    stop_run();
  endtask
endclass

// heavy AXI4 backpressure and a ring read every fourth record, so that the ring fills and drops
class hoh_test_backpressure extends hoh_test_basic;
  function new(hoh_env env, int unsigned wanted = 0);
    super.new(env, wanted);
  endfunction

  virtual function void configure();
    env.memory.aw_ready_percent = 10;
    env.memory.w_ready_percent = 20;
    env.memory.b_delay_max = 2000;
    env.firmware.ring_size = 4;
    env.firmware.ring_service_every = 4;
  endfunction

  virtual task body();
    hoh_tb_log::require("ring_unread_slot");
    hoh_tb_log::require("record_drops");
    super.body();
    void'(hoh_tb_log::check(env.firmware.irq_seen.exists(1), "ring_full_irq", "the ring never filled"));
  endtask
endclass

// Cells early in the waveform, so that the first record burst comes within two slots. One frame
// covers the stopped run and two the whole-waveform run.
class hoh_scn_reset_early extends hoh_scn_reset;
  int unsigned run_frames = 2;

  constraint c_frames { frames == run_frames; }

  function void post_randomize();
    super.post_randomize();
    hoh_early_cells(this);
  endfunction
endclass

// reset in mid-traffic, then a register access and a sample beat in the first cycle after it
class hoh_test_reset_traffic extends hoh_test_basic;
  function new(hoh_env env, int unsigned wanted = 0);
    super.new(env, wanted);
    locked_only = 1'b0;
  endfunction

  virtual function hoh_scenario make_scenario();
    hoh_scn_reset_early scenario;
    scenario = new();
    scenario.run_frames = (slots > 0) ? 1 : 2;
    return scenario;
  endfunction

  virtual task body();
    hoh_axi_resp_e resp;
    int unsigned taken;
    longint deadline;
    hoh_tb_log::require("axil_first_cycle");
    hoh_tb_log::require("reset_mid_burst");
    hoh_tb_log::require("sample_ready_after_reset");
    hoh_tb_log::require("sample_beat_first_cycle");
    hoh_tb_log::require("record_latency");
    bring_up();
    seed_planted_cells();

    // wait for a record burst in its data beats, after at least one complete record
    deadline = env.pins.cb.cycle + 4 * longint'(bw_slot_samples(env.scenario.bw(0))) * bw_cycles_per_sample(env.scenario.bw(0));
    while (env.pins.cb.cycle < deadline
           && (env.memory.bursts.size() == 0 || env.memory.open_burst == null || env.memory.open_burst.aw_cycle < 0
               || env.memory.beats > 3))
      @(env.pins.cb);
    void'(hoh_tb_log::check(env.pins.cb.cycle < deadline, "reset_mid_burst", "no record burst to reset into"));

    // reset with beats, a burst and register traffic in flight
    fork
      env.reset.reset(20, 60);
      env.firmware.serve(env.pins.cb.cycle + 40);
    join_none
    @(env.pins.cb iff !env.pins.cb.rst_n);
    @(env.pins.cb iff env.pins.cb.rst_n);
    env.scoreboard.process();
    env.scoreboard.restart();
    first_record = env.scoreboard.records.size();

    // the waveform replays from sample 0, so the model's records still hold
    for (int s = 0; s < int'(env.streams); s++) env.drivers[s].start(env.scenario.bw(s / 2), env.scenario.preload[s / 2]);
    for (int c = 0; c < int'(env.carriers); c++) env.sync[c].go_cycle = env.reset.first_cycle;
    taken = env.drivers[0].accepted.size();
    fork
      begin
        @(env.sample_vif[0].mon iff env.sample_vif[0].mon.cycle == env.reset.first_cycle);
        void'(hoh_tb_log::check(env.sample_vif[0].mon.tvalid && !env.sample_vif[0].mon.tready, "sample_beat_first_cycle",
                                $sformatf("cycle %0d: tvalid %0b tready %0b", env.reset.first_cycle,
                                          env.sample_vif[0].mon.tvalid, env.sample_vif[0].mon.tready)));
      end
    join_none
    env.bus.write_in_cycle(env.reset.first_cycle, HOH_IRQ_ENABLE, env.firmware.irq_mask, resp);
    void'(hoh_tb_log::check(resp == AXI_OKAY, "axil_first_cycle", "write after reset not OKAY"));
    void'(hoh_tb_log::check(env.drivers[0].accepted.size() == taken, "sample_ready_after_reset",
                            "a beat was taken after reset before any carrier was enabled"));
    env.bus.expect_read(HOH_IRQ_ENABLE, env.firmware.irq_mask);
    env.bus.expect_read(HOH_RING_CTRL, 0);
    env.bus.expect_read(HOH_RING_WR, 0);
    env.bus.expect_read(HOH_CTRL, 0);
    bring_up();
    seed_planted_cells();
    serve_slots();
    stop_run();
  endtask
endclass

// records each test waits for, LOCKED ones where the test counts only those
function automatic hoh_top_test hoh_make_basic_test(string name, hoh_env env);
  hoh_test_basic seeded;
  hoh_test_smoke smoke;
  hoh_test_pending_delay pending;
  hoh_test_reset_traffic reset;
  hoh_test_backpressure backpressure;
  case (name)
    "top_seeded_track": begin
      seeded = new(env, 4);
      return seeded;
    end
    "top_smoke_1m4": begin
      smoke = new(env, 2);
      return smoke;
    end
    "top_pending_delay": begin
      pending = new(env, 2);
      return pending;
    end
    "top_reset_traffic": begin
      reset = new(env, 2);
      return reset;
    end
    "top_backpressure": begin
      backpressure = new(env, 2);
      return backpressure;
    end
    default: return null;
  endcase
endfunction
