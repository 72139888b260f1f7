// downlink subframes of the uplink-downlink configurations, subframe 0 in the lowest bit
function automatic int unsigned hoh_downlink_mask(bit tdd, int unsigned config_number);
  int unsigned masks[7] = '{10'h021, 10'h231, 10'h339, 10'h3e1, 10'h3f1, 10'h3f9, 10'h221};
  if (!tdd) return 10'h3ff;
  return masks[config_number % 7];
endfunction

// Each test draws its scenario before anything else touches the random state, so that the scenario
// pass (+scenario_only) and the run pass see the same one.
class hoh_top_test;
  hoh_env env;
  bit search = 1'b0;

  function new(hoh_env env);
    this.env = env;
  endfunction

  virtual function hoh_scenario make_scenario();
    hoh_scn_seeded scenario;
    scenario = new();
    return scenario;
  endfunction

  virtual function void configure();
  endfunction

  // carriers that bring_up enables and stop_carriers checks
  virtual function int unsigned started_carriers();
    return env.carriers;
  endfunction

  task run(bit scenario_only, int unsigned seed);
    hoh_scenario scenario;
    scenario = make_scenario();
    scenario.seed = seed;
    if (env.receiver) begin
      scenario.carriers = 1;
      scenario.max_cells = 4;
    end
    if (!scenario.randomize()) hoh_tb_log::fail("scenario", "randomization failed");
    env.scenario = scenario;
    hoh_tb_log::note(scenario.describe());
    if (scenario_only) begin
      scenario.write({env.folder, "/scenario.json"});
      void'(hoh_tb_log::report());
      return;
    end
    if (!scenario.matches_file({env.folder, "/scenario.json"}) || !env.load_run()) begin
      void'(hoh_tb_log::report());
      return;
    end
    configure();
    env.start_components();
    env.reset.reset();
    body();
    env.finish();
  endtask

  task bring_up();
    env.firmware.identify();
    env.firmware.wait_replicas();
    hoh_tb_log::note("replicas ready");
    env.firmware.load_sync_tables();
    env.firmware.setup_ring(env.firmware.ring_base, env.firmware.ring_size);
    env.firmware.setup_irq();
    hoh_tb_log::note("tables and ring set up");
    for (int c = 0; c < int'(started_carriers()); c++) env.start_carrier(c, search, env.receiver ? 2'b01 : 2'((1 << (c + 1)) - 1));
  endtask

  task seed_planted_cells();
    foreach (env.truth.cells[n]) begin
      hoh_truth_cell planted;
      int unsigned entry;
      planted = env.truth.cells[n];
      entry = 0;
      foreach (env.truth.cells[m]) if (m < n && env.truth.cells[m].carrier == planted.carrier) entry++;
      hoh_tb_log::note($sformatf("seeding cell %0d with identity %0d", 8 * planted.carrier + entry, planted.cell_id));
      env.firmware.seed(8 * planted.carrier + entry, planted.cell_id, planted.first_index, int'(planted.first_frac * 256.0) & 8'hff,
                        int'(planted.freq_offset * 65536.0), planted.extended_cp, planted.tdd,
                        hoh_downlink_mask(planted.tdd, planted.tdd_config));
    end
  endtask

  // run out the waveform, stop the carriers, then counters and drops
  task wind_down();
    env.firmware.serve(env.pins.cb.cycle + env.run_cycles());
    stop_carriers();
  endtask

  task stop_carriers();
    longint stopped;
    env.firmware.set_ctrl(2'b00, 2'b00);
    stopped = env.pins.cb.cycle;
    for (int c = 0; c < int'(started_carriers()); c++) begin
      longint after_end;
      after_end = 0;
      if (env.sync[c].grid != null)
        after_end = (stopped - env.sync[c].grid.tick(env.files[2 * c].size()))
                    / (bw_cycles_per_sample(env.scenario.bw(c)) - ((env.scenario.bw(c) == BW_15M) ? 1 : 0)) + 2;
      env.firmware.check_stream_counters(c, '{env.drivers[2 * c], env.drivers[2 * c + 1]}, after_end);
    end
    env.firmware.check_drops();
  endtask

  virtual task body();
    hoh_tb_log::require("record_latency");
    hoh_tb_log::require("model_frame_start");
    hoh_tb_log::require("truth_frame_start");
    bring_up();
    seed_planted_cells();
    wind_down();
  endtask
endclass

// one cell at 1.4 MHz, found by search, confirmed, answered and tracked
class hoh_test_smoke extends hoh_top_test;
  function new(hoh_env env);
    super.new(env);
    search = 1'b1;
  endfunction

  // two half-frames a search cycle keep the run to four frames
  virtual function void configure();
    env.firmware.search_half_frames = 2;
    env.scoreboard.check_model_loops = 1'b0;
  endfunction

  virtual function hoh_scenario make_scenario();
    hoh_scn_search scenario;
    scenario = new();
    scenario.search_frames = 4;
    return scenario;
  endfunction

  // the second carrier has no cell and is left off to halve the search load of the run
  virtual function int unsigned started_carriers();
    return 1;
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

  virtual task body();
    hoh_tb_log::require("record_latency");
    hoh_tb_log::require("truth_identity");
    hoh_tb_log::require("lock_rule");
    hoh_tb_log::require("truth_frame_start");
    hoh_tb_log::require("truth_freq_offset");
    set_lock_slots();
    bring_up();
    fork
      watch_cells();
    join_none
    wind_down();
  endtask

  // The confirmed frame start can be a few samples off, and the delay loop takes about 30 slots to
  // settle from it. Lock is declared after 8 settled slots rather than 20, so that four frames end
  // with several LOCKED records.
  task set_lock_slots();
    env.bus.write_ok(env.firmware.carrier_reg(0, HOH_LOCK_WINDOWS),
                     (UNLOCK_SLOTS << HOH_UNLOCK_SLOTS_SHIFT) | (8 << HOH_LOCK_SLOTS_SHIFT));
    env.scoreboard.lock_slots = 8;
  endtask
endclass

// PENDING answered only after the next search cycle, whose peak of the same cell must start nothing
class hoh_test_pending_delay extends hoh_test_smoke;
  function new(hoh_env env);
    super.new(env);
  endfunction

  // PENDING near 16 ms, the next peak list at 20 ms and table-ready near 26 ms, so the third frame
  // still holds records of the cell
  virtual function hoh_scenario make_scenario();
    hoh_scn_search scenario;
    scenario = new();
    scenario.search_frames = 3;
    return scenario;
  endfunction

  virtual function void configure();
    super.configure();
    env.firmware.pending_delay_cycles = longint'(env.firmware.search_half_frames) * 9600 * 176 + 1000;
  endfunction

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
    void'(hoh_tb_log::check($countones(env.firmware.pending_map_at_answer) == 1, "pending_one_entry",
                            $sformatf("CELL_PENDING_MAP 0x%04x after the next search cycle",
                                      env.firmware.pending_map_at_answer)));
    hoh_tb_log::note($sformatf("CONFIRM_STARTS %0d at PENDING, %0d at table-ready, %0d at the end",
                               env.firmware.confirm_starts_at_pending[planted.carrier],
                               env.firmware.confirm_starts_at_answer[planted.carrier], starts));
  endtask

  virtual task body();
    hoh_tb_log::require("record_latency");
    hoh_tb_log::require("truth_identity");
    hoh_tb_log::require("pending_single_entry");
    hoh_tb_log::require("pending_one_entry");
    bring_up();
    fork
      watch_cells();
    join_none
    env.firmware.serve(env.pins.cb.cycle + env.run_cycles());
    check_single_entry();
    stop_carriers();
  endtask
endclass

// heavy AXI4 backpressure and a ring read every fourth record, so that the ring fills and drops
class hoh_test_backpressure extends hoh_top_test;
  function new(hoh_env env);
    super.new(env);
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

// reset in mid-traffic, then a register access and a sample beat in the first cycle after it
class hoh_test_reset_traffic extends hoh_top_test;
  function new(hoh_env env);
    super.new(env);
  endfunction

  virtual function hoh_scenario make_scenario();
    hoh_scn_reset scenario;
    scenario = new();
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
    wind_down();
  endtask
endclass

typedef class hoh_test_receiver_smoke;

function automatic hoh_top_test hoh_make_test(string name, hoh_env env);
  hoh_top_test test;
  hoh_test_smoke smoke;
  hoh_test_pending_delay pending;
  hoh_test_reset_traffic reset;
  hoh_test_backpressure backpressure;
  hoh_test_receiver_smoke receiver_smoke;
  test = hoh_make_sectors_test(name, env);
  if (test != null) return test;
  case (name)
    "top_seeded_track": test = new(env);
    "top_smoke_1m4": begin
      smoke = new(env);
      test = smoke;
    end
    "top_pending_delay": begin
      pending = new(env);
      test = pending;
    end
    "top_reset_traffic": begin
      reset = new(env);
      test = reset;
    end
    "top_backpressure": begin
      backpressure = new(env);
      test = backpressure;
    end
    "top_rx_smoke": begin
      receiver_smoke = new(env);
      test = receiver_smoke;
    end
    default: test = null;
  endcase
  return test;
endfunction

// the harnesses' common run: plusargs, test by name, watchdog
task automatic hoh_run_top(hoh_env env);
  hoh_top_test test;
  string name;
  int unsigned seed;
  longint max_cycles;
  if (!$value$plusargs("test=%s", name)) name = "top_seeded_track";
  if (!$value$plusargs("run=%s", env.folder)) env.folder = {"build/tb/", name};
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200_000_000;
  env.build();
  test = hoh_make_test(name, env);
  if (test == null) test = hoh_make_test_dma(name, env);
  if (test == null) test = hoh_make_test_eq(name, env);
  if (test == null) test = hoh_make_scanner_test(name, env);
  if (test == null) test = hoh_make_targets_test(name, env);
  if (test == null) $fatal(1, "no test named %s", name);
  fork
    hoh_watchdog::run(env.pins, max_cycles);
  join_none
  test.run($test$plusargs("scenario_only"), seed);
  $finish;
endtask
