// everything a top-level test uses, built from the harness's interfaces
class hoh_env;
  bit receiver;
  int unsigned carriers;
  int unsigned streams;
  string folder;

  virtual hoh_pins_if pins;
  virtual hoh_sample_if sample_vif[4];
  virtual hoh_axil_if axil_vif;
  virtual hoh_axi_wr_if axi_vif;
  virtual hoh_eq_if eq_vif;

  hoh_scenario scenario;
  hoh_sample_file files[4];
  hoh_sample_plan plans[4];
  hoh_carrier_sync sync[2];
  hoh_sample_driver drivers[4];
  hoh_pps_driver pps;
  hoh_reset_driver reset;
  hoh_axil_master bus;
  hoh_axi_memory memory;
  hoh_eq_sink sink;
  hoh_expected_records expected;
  hoh_truth truth;
  hoh_scoreboard scoreboard;
  hoh_firmware firmware;

  function new(bit receiver, virtual hoh_pins_if pins, virtual hoh_axil_if axil_vif, virtual hoh_axi_wr_if axi_vif);
    this.receiver = receiver;
    this.carriers = receiver ? 1 : 2;
    this.streams = receiver ? 2 : 4;
    this.pins = pins;
    this.axil_vif = axil_vif;
    this.axi_vif = axi_vif;
  endfunction

  function void build();
    for (int c = 0; c < 2; c++) sync[c] = new();
    for (int s = 0; s < int'(streams); s++) begin
      files[s] = new($sformatf("%s/stream%0d.txt", folder, s));
      plans[s] = new();
      drivers[s] = new(sample_vif[s], s, files[s], sync[s / 2], plans[s]);
    end
    pps = new(pins);
    reset = new(pins);
    bus = new(axil_vif);
    memory = new(axi_vif);
    if (receiver) sink = new(eq_vif);
    expected = new();
    truth = new();
    scoreboard = new(memory, sync[0], receiver ? null : sync[1]);
    scoreboard.expected = expected;
    scoreboard.truth = truth;
    firmware = new(bus, scoreboard, pins, folder);
    firmware.receiver = receiver;
    firmware.carriers = carriers;
  endfunction

  // waveform, truth and expected records of the scenario
  function bit load_run();
    bit ok;
    ok = truth.load({folder, "/truth.txt"});
    for (int s = 0; s < int'(streams); s++) ok &= files[s].load();
    for (int c = 0; c < int'(carriers); c++) ok &= expected.load($sformatf("%s/records_c%0d.hex", folder, c));
    for (int s = 0; s < int'(streams); s++) plans[s].jitter_mode = scenario.jitter;
    return ok;
  endfunction

  task start_components();
    bus.init();
    fork
      memory.run();
      for (int s = 0; s < int'(streams); s++) begin
        automatic int stream = s;
        fork
          drivers[stream].run();
        join_none
      end
    join_none
    if (receiver) fork sink.run(); join_none
  endtask

  // carrier registers, drivers armed, then ENABLE; the first beats fix the tick phase
  task start_carrier(int c, bit search, logic [1:0] enable_mask);
    firmware.configure_carrier(c, scenario.bw(c), scenario.preload[c], search);
    drivers[2 * c].start(scenario.bw(c), scenario.preload[c]);
    drivers[2 * c + 1].start(scenario.bw(c), scenario.preload[c]);
    firmware.set_ctrl(enable_mask, 2'b00);
    hoh_tb_log::note($sformatf("carrier %0d enabled", c));
  endtask

  // cycles until every record of the waveform is out
  function longint run_cycles();
    longint longest;
    longest = 0;
    for (int c = 0; c < int'(carriers); c++) begin
      longint cycles;
      cycles = longint'(scenario.length(c)) * bw_cycles_per_sample(scenario.bw(c)) + bw_record_latency(scenario.bw(c));
      if (cycles > longest) longest = cycles;
    end
    return longest + 20_000;
  endfunction

  function void finish();
    scoreboard.process();
    scoreboard.dump({folder, "/ring_records.txt"});
    scoreboard.summary();
    void'(hoh_tb_log::report());
  endfunction
endclass
