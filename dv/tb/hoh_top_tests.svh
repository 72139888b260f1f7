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

typedef class hoh_test_receiver_smoke;

function automatic hoh_top_test hoh_make_test(string name, hoh_env env);
  hoh_top_test test;
  hoh_test_receiver_smoke receiver_smoke;
  test = hoh_make_sectors_test(name, env);
  if (test != null) return test;
  test = hoh_make_basic_test(name, env);
  if (test != null) return test;
  if (name == "top_rx_smoke") begin
    receiver_smoke = new(env);
    test = receiver_smoke;
  end
  return test;
endfunction

// the harnesses' common run: plusargs, test by name, watchdog
task automatic hoh_run_top(hoh_env env);
  hoh_top_test test;
  string name;
  int unsigned seed;
  longint max_cycles;
  longint stop_cycles;
  if (!$value$plusargs("test=%s", name)) name = "top_seeded_track";
  if (!$value$plusargs("run=%s", env.folder)) env.folder = {"build/tb/", name};
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200_000_000;
  env.build();
  test = hoh_make_test(name, env);
  if (test == null) test = hoh_make_test_dma(name, env);
  if (test == null) test = hoh_make_test_eq(name, env);
  if (test == null) test = hoh_make_scanner_test(name, env);
  if (test == null) test = hoh_make_aligned_test(name, env);
  if (test == null) test = hoh_make_targets_test(name, env);
  if (test == null) test = hoh_make_cover_test(name, env);
  if (test == null) test = hoh_make_restart_test(name, env);
  if (test == null) test = hoh_make_drop_test(name, env);
  if (test == null) test = hoh_make_start_test(name, env);
  if (test == null) test = hoh_make_release_test(name, env);
  if (test == null) test = hoh_make_reseed_test(name, env);
  if (test == null) $fatal(1, "no test named %s", name);
  fork
    hoh_watchdog::run(env.pins, max_cycles);
  join_none
  if ($value$plusargs("stop_cycles=%d", stop_cycles)) begin
    fork
      hoh_watchdog::stop(env.pins, stop_cycles);
    join_none
  end
  test.run($test$plusargs("scenario_only"), seed);
  $finish;
endtask
