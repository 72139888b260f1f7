// the model's equalized symbols of the serving cell, with what was sent on every element
class hoh_eq_expected_symbol;
  int count;
  int slot;
  int symbol;
  bit invalid;
  int mode;
  int k[$];
  bit data[$];
  real sent[4][$];
  real estimate[4][$];
  int sinr[2][$];
endclass

class hoh_eq_expected;
  hoh_eq_expected_symbol symbols[$];

  function bit load(string path);
    int handle;
    string kind;
    int elements;
    int invalid;
    hoh_eq_expected_symbol entry;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      hoh_tb_log::fail("expected_elements", $sformatf("cannot open %s", path));
      return 1'b0;
    end
    while (!$feof(handle)) begin
      if ($fscanf(handle, "%s", kind) != 1) break;
      entry = new();
      if (kind != "symbol" || $fscanf(handle, "%d %d %d %d %d %d", entry.count, entry.slot, entry.symbol, invalid,
                                      entry.mode, elements) != 6) begin
        hoh_tb_log::fail("expected_elements", $sformatf("%s: bad symbol line", path));
        $fclose(handle);
        return 1'b0;
      end
      entry.invalid = invalid != 0;
      for (int n = 0; n < elements; n++) begin
        int k;
        int data;
        real values[8];
        int codes[2];
        if ($fscanf(handle, "%d %d %f %f %f %f %f %f %f %f %d %d", k, data, values[0], values[1], values[2], values[3],
                    values[4], values[5], values[6], values[7], codes[0], codes[1]) != 12) begin
          hoh_tb_log::fail("expected_elements", $sformatf("%s: bad element line", path));
          $fclose(handle);
          return 1'b0;
        end
        entry.k.push_back(k);
        entry.data.push_back(data != 0);
        for (int v = 0; v < 4; v++) begin
          entry.sent[v].push_back(values[v]);
          entry.estimate[v].push_back(values[4 + v]);
        end
        entry.sinr[0].push_back(codes[0]);
        entry.sinr[1].push_back(codes[1]);
      end
      symbols.push_back(entry);
    end
    $fclose(handle);
    return hoh_tb_log::check(symbols.size() > 0, "expected_elements", $sformatf("%s holds no symbol", path));
  endfunction
endclass

// The element stream against the model: symbols whole and in order, the fields of every beat, and
// EVM over the data elements against the model's EVM on the same symbols.
class hoh_eq_checker;
  hoh_eq_expected expected;
  int unsigned layers = 2;
  int unsigned elements_per_symbol;
  real evm_tolerance_db = 0.5;
  int unsigned matched = 0;
  int unsigned skipped_after_first = 0;
  int skipped_slot[$];
  int skipped_symbol[$];
  int unsigned drop_beats = 0;
  real design_error = 0.0;
  real model_error = 0.0;
  real sent_power = 0.0;
  real sinr_difference = 0.0;
  int unsigned sinr_count = 0;
  // Each symbol's mean element SINR is held to the model too, because a noise term taken from
  // another record moves a whole symbol and disappears in the overall mean.
  real symbol_sinr_tolerance_db = 0.2;
  real symbol_sinr_worst_db = 0.0;
  real design_evm_db;
  real model_evm_db;

  function new(hoh_eq_expected expected, hoh_bw_e bw, int unsigned layers);
    this.expected = expected;
    this.layers = layers;
    elements_per_symbol = 12 * bw_resource_blocks(bw);
  endfunction

  function real field(logic [127:0] data, int unsigned low);
    return real'($signed(data[low+:16])) / 8192.0;
  endfunction

  // split the sink's beats into symbols and compare each with the model's symbol of the same slot
  function void check(hoh_element_t elements[$]);
    hoh_element_t beats[$];
    int position;
    position = 0;
    foreach (elements[n]) begin
      beats.push_back(elements[n]);
      if (elements[n].last) begin
        check_symbol(beats, position);
        beats.delete();
      end
    end
    void'(hoh_tb_log::check(beats.size() == 0, "eq_symbol_whole", $sformatf("%0d beats after the last tlast", beats.size())));
    if (sent_power > 0.0) begin
      design_evm_db = 10.0 * $log10(design_error / sent_power);
      model_evm_db = 10.0 * $log10(model_error / sent_power);
    end
  endfunction

  function void check_symbol(hoh_element_t beats[$], ref int position);
    int slot;
    int symbol;
    hoh_eq_expected_symbol model;
    bit fields_ok;
    real symbol_difference;
    int unsigned symbol_count;
    slot = beats[0].data[116:112];
    symbol = beats[0].data[111:108];

    // a drop beat ends a symbol cut short by a soft reset
    if (beats[$].user[0]) begin
      drop_beats++;
      void'(hoh_tb_log::check(beats[$].data[95:0] == 0, "eq_drop_beat", "drop beat with estimates or SINR"));
      return;
    end
    if (!hoh_tb_log::check(beats.size() == elements_per_symbol, "eq_symbol_whole",
                           $sformatf("slot %0d symbol %0d: %0d beats, %0d expected", slot, symbol, beats.size(),
                                     elements_per_symbol)))
      return;

    // the model's next symbol of this slot and symbol number, in time order
    while (position < expected.symbols.size()
           && !(expected.symbols[position].slot == slot && expected.symbols[position].symbol == symbol)) begin
      if (matched > 0) begin
        skipped_after_first++;
        skipped_slot.push_back(expected.symbols[position].slot);
        skipped_symbol.push_back(expected.symbols[position].symbol);
      end
      position++;
    end
    if (!hoh_tb_log::check(position < expected.symbols.size(), "eq_symbol_order",
                           $sformatf("slot %0d symbol %0d not among the model's remaining symbols", slot, symbol)))
      return;
    model = expected.symbols[position];
    position++;
    matched++;

    fields_ok = 1'b1;
    symbol_difference = 0.0;
    symbol_count = 0;
    foreach (beats[n]) begin
      logic [127:0] data;
      data = beats[n].data;
      fields_ok &= data[116:112] == slot && data[111:108] == symbol && $signed(data[107:96]) == model.k[n]
                   && data[117] == model.mode && data[127:118] == 0 && beats[n].user[1] == model.invalid
                   && !beats[n].user[0] && beats[n].last == (n == elements_per_symbol - 1);
      if (layers == 1) fields_ok &= data[63:32] == 0 && data[95:80] == 0;
      if (!model.data[n]) continue;
      for (int layer = 0; layer < int'(layers); layer++) begin
        real design_re;
        real design_im;
        real sent_re;
        real sent_im;
        design_re = field(data, 32 * layer);
        design_im = field(data, 32 * layer + 16);
        sent_re = model.sent[2 * layer][n];
        sent_im = model.sent[2 * layer + 1][n];
        design_error += (design_re - sent_re) ** 2 + (design_im - sent_im) ** 2;
        model_error += (model.estimate[2 * layer][n] - sent_re) ** 2 + (model.estimate[2 * layer + 1][n] - sent_im) ** 2;
        sent_power += sent_re ** 2 + sent_im ** 2;
        sinr_difference += real'($signed(data[64 + 16 * layer+:16])) - real'(model.sinr[layer][n]);
        sinr_count++;
        symbol_difference += real'($signed(data[64 + 16 * layer+:16])) - real'(model.sinr[layer][n]);
        symbol_count++;
      end
    end
    if (symbol_count > 0) begin
      real symbol_db;
      symbol_db = symbol_difference / symbol_count / 256.0;
      if (symbol_db > symbol_sinr_worst_db || -symbol_db > symbol_sinr_worst_db)
        symbol_sinr_worst_db = symbol_db < 0.0 ? -symbol_db : symbol_db;
      void'(hoh_tb_log::check(symbol_db <= symbol_sinr_tolerance_db && -symbol_db <= symbol_sinr_tolerance_db,
                              "eq_symbol_sinr", $sformatf("slot %0d symbol %0d: element SINR %.3f dB from the model",
                                                          slot, symbol, symbol_db)));
    end
    void'(hoh_tb_log::check(fields_ok, "eq_fields", $sformatf("slot %0d symbol %0d: subcarrier, mode, flags or reserved bits",
                                                              slot, symbol)));
  endfunction

  function void report();
    real mean_sinr;
    bit evm_met;
    bit sinr_met;
    mean_sinr = (sinr_count == 0) ? 0.0 : sinr_difference / sinr_count / 256.0;
    hoh_tb_log::note($sformatf("elements: %0d symbols against the model, EVM %.2f dB, model %.2f dB, SINR %.2f dB from the model",
                               matched, design_evm_db, model_evm_db, mean_sinr));
    hoh_tb_log::note($sformatf("element SINR of a symbol at most %.3f dB from the model", symbol_sinr_worst_db));
    if (!hoh_tb_log::check(matched > 0 && sent_power > 0.0, "eq_evm", "no symbol to measure")) return;
    evm_met = design_evm_db - model_evm_db <= evm_tolerance_db && model_evm_db - design_evm_db <= evm_tolerance_db;
    sinr_met = mean_sinr <= 1.0 && mean_sinr >= -1.0;
    hoh_figure("equalized-element EVM", $sformatf("%.2f dB, model %.2f dB, %0d symbols", design_evm_db, model_evm_db, matched),
               "within 0.5 dB of the model", evm_met);
    hoh_figure("element SINR", $sformatf("%.2f dB from the model on average", mean_sinr), "within 1 dB of the model", sinr_met);
    void'(hoh_tb_log::check(evm_met, "eq_evm", $sformatf("EVM %.2f dB against the model's %.2f dB", design_evm_db, model_evm_db)));
    void'(hoh_tb_log::check(sinr_met, "eq_sinr", $sformatf("element SINR %.2f dB from the model on average", mean_sinr)));
  endfunction
endclass

// the serving cell alone on the receiver's carrier, drawn from the plusargs of both passes
class hoh_scn_rx extends hoh_scenario;
  hoh_bw_e rx_bw = BW_1M4;
  int rx_snr = 20;
  int unsigned rx_layers = 2;
  int unsigned rx_order = 16;
  bit rx_tdd = 1'b0;
  int unsigned rx_frames = 1;
  int unsigned rx_cells = 1;
  bit rx_wrap = 1'b0;
  int unsigned rx_start_eighths = 1;

  function new();
    int value;
    carriers = 1;
    max_cells = 4;
    if ($value$plusargs("eq_wrap=%d", value)) rx_wrap = value != 0;
    if ($value$plusargs("eq_start_eighths=%d", value)) rx_start_eighths = value;
    if ($value$plusargs("eq_bw=%d", value)) rx_bw = hoh_bw_e'(value);
    if ($value$plusargs("eq_snr=%d", value)) rx_snr = value;
    if ($value$plusargs("eq_layers=%d", value)) rx_layers = value;
    if ($value$plusargs("eq_order=%d", value)) rx_order = value;
  endfunction

  constraint c_rx { bw0 == rx_bw; bw1 == rx_bw; snr_db == rx_snr; tdd0 == rx_tdd; tdd_config0 == 1; cells0 == rx_cells;
                    cells1 == 0; gap_bursts == 0; overflow_bursts == 0; extended_cp0 == 0; jitter != JITTER_EDGE; }
  constraint c_frames { frames == rx_frames; }
  constraint c_wrap { near_wrap == 0; }

  // The serving cell's first slot starts rx_start_eighths to twice that many eighths of a slot in,
  // after the bring-up, at full power on a single path. Neighbours start in the first two slots, so
  // that a short run measures them too.
  function void post_randomize();
    int unsigned slot_q8;
    int unsigned lead_q8;
    super.post_randomize();
    slot_q8 = 256 * bw_slot_samples(rx_bw);
    lead_q8 = rx_start_eighths * slot_q8 / 8;
    for (int n = 0; n < cells[0].size(); n++) begin
      cells[0][n].layers = rx_layers;
      cells[0][n].data_order = rx_order;
      if (n > 0) begin
        cells[0][n].timing_q8 = cells[0][n].timing_q8 % (2 * slot_q8);
        continue;
      end
      cells[0][n].timing_q8 = lead_q8 + cells[0][n].timing_q8 % lead_q8;
      cells[0][n].paths = PATHS_SINGLE;
      cells[0][n].power_db = 0;
    end
    // The index wraps 200 samples after the serving cell's first symbol-4 window, so the first
    // measured record lies before the wrap and the windows that take its SINR after it.
    if (rx_wrap) begin
      int unsigned points;
      int unsigned symbol4_end;
      points = bw_fft_points(rx_bw);
      symbol4_end = (160 + 4 * 144) * points / 2048 + 5 * points;
      preload[0] = ((64'd1 << INDEX_W) - cells[0][0].timing_q8 / 256 - symbol4_end - 200) & INDEX_MASK;
    end
  endfunction
endclass

// Element tests on the receiver: a seeded serving cell equalized in MMSE (two layers) or MRC (one
// layer), the stream checked against the model's elements.
class hoh_test_rx extends hoh_test_short;
  hoh_eq_expected expected;
  hoh_eq_checker element_check;
  int unsigned rx_slots = 3;
  int unsigned dl_mask = 10'h3ff;

  function new(hoh_env env);
    super.new(env);
  endfunction

  virtual function hoh_scenario make_scenario();
    hoh_scn_rx scenario;
    scenario = new();
    return scenario;
  endfunction

  function int unsigned layers();
    hoh_scn_rx scenario;
    void'($cast(scenario, env.scenario));
    return scenario.rx_layers;
  endfunction

  task load_elements();
    expected = new();
    void'(expected.load({env.folder, "/elements_c0.txt"}));
    element_check = new(expected, env.scenario.bw(0), layers());
  endtask

  task bring_up_receiver();
    env.firmware.identify();
    env.firmware.wait_replicas();
    configure_receiver(env.firmware.irq_mask | HOH_IRQ_EQ_DROP);
    env.start_carrier(0, 1'b0, 2'b01);
  endtask

  // tables, ring, enables and equalizer mode; EQ_CTRL follows its written value until the carrier runs
  task configure_receiver(logic [31:0] enables);
    env.firmware.load_sync_tables();
    env.firmware.setup_ring(env.firmware.ring_base, env.firmware.ring_size);
    env.bus.write_ok(HOH_IRQ_ENABLE, enables);
    env.bus.write_ok(env.firmware.carrier_reg(0, HOH_EQ_CTRL), (layers() == 1) ? HOH_EQ_CTRL_MRC : 0);
  endtask

  task seed_serving();
    hoh_truth_cell planted;
    planted = env.truth.cells[0];
    env.firmware.seed(0, planted.cell_id, planted.first_index, int'(planted.first_frac * 256.0) & 8'hff,
                      int'(planted.freq_offset * 65536.0), planted.extended_cp, planted.tdd, dl_mask);
  endtask

  virtual task body();
    hoh_tb_log::require("eq_evm");
    hoh_tb_log::require("eq_fields");
    hoh_tb_log::require("eq_symbol_whole");
    hoh_tb_log::require("record_latency");
    load_elements();
    bring_up_receiver();
    seed_serving();
    service(env.sync[0].grid.tick(int'(env.truth.cells[0].first_index - env.scenario.preload[0])
                                  + rx_slots * bw_slot_samples(env.scenario.bw(0))) + 20_000);
    element_check.check(env.sink.elements);
    element_check.report();
    void'(hoh_tb_log::check(element_check.skipped_after_first == 0, "eq_symbol_order",
                            $sformatf("%0d of the model's symbols missing after the first", element_check.skipped_after_first)));
    expect_field(env.firmware.carrier_reg(0, HOH_EQ_DROPS), '1, 0, "eq_drops", "EQ_DROPS with a ready sink");
    wind_down_now();
  endtask
endclass

// TDD with the reset value of DL_MASK (subframes 0 and 5), so that held symbols before a masked
// subframe are equalized with the last estimate. The run ends in the first masked subframe, and
// +rx_slots=12 takes it on through subframe 5.
class hoh_test_rx_tdd extends hoh_test_rx;
  function new(hoh_env env);
    super.new(env);
    dl_mask = 10'h021;
    void'($value$plusargs("rx_slots=%d", rx_slots));
  endfunction

  // symbol 6 of slot 1 has no reference symbol after it before subframe 5
  virtual task body();
    bit sent;
    hoh_tb_log::require("eq_tdd_held");
    super.body();
    sent = 1'b0;
    foreach (env.sink.elements[n])
      sent |= env.sink.elements[n].last && env.sink.elements[n].data[116:112] == 1
              && env.sink.elements[n].data[111:108] == 6;
    void'(hoh_tb_log::check(sent, "eq_tdd_held", "slot 1 symbol 6, before the masked subframes, not on the stream"));
  endtask

  virtual function hoh_scenario make_scenario();
    hoh_scn_rx scenario;
    scenario = new();
    scenario.rx_tdd = 1'b1;
    return scenario;
  endfunction
endclass

// A slow sink with long stalls loses whole symbols, each counted and raising EQ_DROP, while records
// keep their release times. EQ_DROPS also counts symbols lost before the first one received and
// after the last, so the sink is always ready until the first symbol and for the last slot, and every
// counted symbol is then one missing between the first and last received.
class hoh_test_rx_backpressure extends hoh_test_rx;
  function new(hoh_env env);
    super.new(env);
    rx_slots = 3;
  endfunction

  virtual function void configure();
    sink_pressure(1'b0);
  endfunction

  function void sink_pressure(bit on);
    env.sink.ready_percent = on ? 60 : 100;
    env.sink.stall_percent = on ? 1 : 0;
    env.sink.stall_cycles = 40_000;
  endfunction

  virtual task body();
    logic [31:0] drops;
    longint finish;
    hoh_tb_log::require("eq_fields");
    hoh_tb_log::require("eq_symbol_whole");
    hoh_tb_log::require("eq_drops");
    hoh_tb_log::require("record_latency");
    load_elements();
    bring_up_receiver();
    seed_serving();
    finish = env.sync[0].grid.tick(int'(env.truth.cells[0].first_index - env.scenario.preload[0])
                                   + rx_slots * bw_slot_samples(env.scenario.bw(0))) + 20_000;

    // pressure from the first whole symbol until a slot before the end
    while (now() < finish && env.sink.symbols == 0) service(now() + 256);
    sink_pressure(1'b1);
    service(finish - slot_cycles());
    sink_pressure(1'b0);
    service(finish);
    element_check.check(env.sink.elements);
    element_check.report();
    read(env.firmware.carrier_reg(0, HOH_EQ_DROPS), drops);
    hoh_tb_log::note($sformatf("EQ_DROPS %0d, %0d of the model's symbols missing", drops, element_check.skipped_after_first));
    void'(hoh_tb_log::check(drops > 0 && drops == element_check.skipped_after_first && env.firmware.irq_seen.exists(10),
                            "eq_drops", $sformatf("EQ_DROPS %0d, %0d symbols missing, EQ_DROP interrupt %0b", drops,
                                                  element_check.skipped_after_first, env.firmware.irq_seen.exists(10))));
    expect_field(env.firmware.carrier_reg(0, HOH_DEADLINE_DROPS), '1, 0, "eq_no_stall", "DEADLINE_DROPS under backpressure");
    wind_down_now();
  endtask
endclass

// a hard reset while a symbol is on the stream, then a soft reset of the carrier while one is
class hoh_test_rx_reset extends hoh_test_rx;
  function new(hoh_env env);
    super.new(env);
  endfunction

  // a slow sink, so that a symbol is on the stream for several sample periods
  virtual function void configure();
    env.sink.ready_percent = 15;
  endfunction

  task wait_mid_symbol(longint limit);
    longint deadline;
    deadline = now() + limit;
    while (now() < deadline && !(env.eq_vif.cb.tvalid && env.sink.elements.size() > 0 && !env.sink.elements[$].last))
      @(env.pins.cb);
    void'(hoh_tb_log::check(env.eq_vif.cb.tvalid, "eq_mid_symbol", "no symbol on the stream to reset into"));
  endtask

  virtual task body();
    int unsigned beats;
    longint restart;
    longint performed;
    hoh_axi_resp_e resp;
    hoh_tb_log::require("eq_mid_symbol");
    hoh_tb_log::require("eq_soft_reset_quiet");
    hoh_tb_log::require("soft_reset_ready_low");
    hoh_tb_log::require("eq_symbol_whole");
    hoh_tb_log::require("eq_evm");
    hoh_tb_log::require("axil_first_cycle");
    hoh_tb_log::require("sample_beat_first_cycle");
    hoh_tb_log::require("record_latency");
    load_elements();
    bring_up_receiver();
    seed_serving();

    // hard reset inside a symbol, then an access and a beat in the first cycle after it
    wait_mid_symbol(4 * slot_cycles());
    fork
      env.reset.reset(20, 60);
    join_none
    @(env.pins.cb iff !env.pins.cb.rst_n);
    @(env.pins.cb iff env.pins.cb.rst_n);
    env.scoreboard.process();
    env.scoreboard.restart();
    restart = env.reset.first_cycle;
    env.drivers[0].start(env.scenario.bw(0), env.scenario.preload[0]);
    env.drivers[1].start(env.scenario.bw(0), env.scenario.preload[0]);
    env.sync[0].go_cycle = restart;
    beats = env.drivers[0].accepted.size();
    fork
      begin
        @(env.sample_vif[0].mon iff env.sample_vif[0].mon.cycle == restart);
        void'(hoh_tb_log::check(env.sample_vif[0].mon.tvalid && !env.sample_vif[0].mon.tready, "sample_beat_first_cycle",
                                $sformatf("cycle %0d: tvalid %0b tready %0b", restart, env.sample_vif[0].mon.tvalid,
                                          env.sample_vif[0].mon.tready)));
      end
    join_none
    env.bus.write_in_cycle(restart, HOH_IRQ_ENABLE, env.firmware.irq_mask, resp);
    void'(hoh_tb_log::check(resp == AXI_OKAY, "axil_first_cycle", "write after reset not OKAY"));
    void'(hoh_tb_log::check(env.drivers[0].accepted.size() == beats, "sample_ready_after_reset",
                            "a beat was taken after reset before the carrier was enabled"));

    // the run again from the first sample, its elements against the model
    env.sink.elements.delete();
    forget_lock(0, env.truth.cells[0].cell_id);
    bring_up_receiver();
    seed_serving();
    service_slots(1.5);
    element_check.check(env.sink.elements);
    element_check.report();

    // Soft reset inside a symbol: the beat presented and one drop beat at most after the write's
    // response, then nothing. The sink slows down so that the symbol outlasts the sample period
    // before the write.
    env.sink.ready_percent = 3;
    wait_mid_symbol(2 * slot_cycles());
    beats = env.sink.elements.size();
    enter_soft_reset(0, (32'h1 << HOH_CTRL_SOFT_RESET_SHIFT) | 32'h1, performed);
    repeat (2000) @(env.pins.cb);
    check_drop_ending(beats, performed);
    beats = env.sink.elements.size();
    service_slots(0.5);
    void'(hoh_tb_log::check(env.sink.elements.size() == beats, "eq_soft_reset_quiet",
                            $sformatf("%0d beats during the soft reset", env.sink.elements.size() - beats)));
    watch_active = 1'b0;

    // the carrier again from its first sample, and the serving cell's records and elements
    env.sink.ready_percent = 80;
    restart_carrier(0, 32'h1);
    beats = env.sink.elements.size();
    forget_lock(0, env.truth.cells[0].cell_id);
    seed_serving();
    service_slots(1.5);
    element_check = new(expected, env.scenario.bw(0), layers());
    element_check.check(env.sink.elements[beats:$]);
    element_check.report();
    wind_down_now();
  endtask

  // one drop beat with tlast ends the symbol, and at most two beats come after the write's response
  function void check_drop_ending(int unsigned first, longint performed);
    int unsigned drop_beats;
    int unsigned late_beats;
    drop_beats = 0;
    late_beats = 0;
    for (int unsigned n = first; n < env.sink.elements.size(); n++) begin
      if (env.sink.elements[n].user[0]) drop_beats++;
      if (env.sink.elements[n].cycle > performed) late_beats++;
    end
    void'(hoh_tb_log::check(drop_beats == 1 && late_beats <= 2 && env.sink.elements[$].last && env.sink.elements[$].user[0],
                            "eq_soft_reset_quiet",
                            $sformatf("%0d beats since the CTRL write, %0d after its response in cycle %0d, %0d drop beats, the last with tlast %0b and drop %0b",
                                      env.sink.elements.size() - first, late_beats, performed, drop_beats,
                                      env.sink.elements[$].last, env.sink.elements[$].user[0])));
  endfunction
endclass

// The serving cell and three neighbours seeded, records of all four against the model. The sink is
// ready in 70 % of cycles, which loses no symbol.
class hoh_test_rx_seeded extends hoh_test_rx;
  function new(hoh_env env);
    super.new(env);
    rx_slots = 5;
    void'($value$plusargs("rx_slots=%d", rx_slots));
  endfunction

  virtual function void configure();
    env.sink.ready_percent = 70;
  endfunction

  virtual function hoh_scenario make_scenario();
    hoh_scn_rx scenario;
    scenario = new();
    scenario.rx_cells = 4;
    return scenario;
  endfunction

  virtual task body();
    hoh_tb_log::require("eq_evm");
    hoh_tb_log::require("record_latency");
    hoh_tb_log::require("model_frame_start");
    hoh_tb_log::require("eq_no_drops");
    load_elements();
    bring_up_receiver();
    seed_planted_cells();
    service(env.sync[0].grid.tick(int'(env.truth.cells[0].first_index - env.scenario.preload[0])
                                  + rx_slots * bw_slot_samples(env.scenario.bw(0))) + 20_000);
    element_check.check(env.sink.elements);
    element_check.report();
    void'(hoh_tb_log::check(element_check.skipped_after_first == 0, "eq_symbol_order",
                            $sformatf("%0d of the model's symbols missing after the first", element_check.skipped_after_first)));
    expect_field(env.firmware.carrier_reg(0, HOH_EQ_DROPS), '1, 0, "eq_no_drops",
                 "EQ_DROPS with a sink ready in 70 % of cycles");
    void'(hoh_tb_log::check(env.sink.drop_beats == 0, "eq_no_drops", $sformatf("%0d drop beats", env.sink.drop_beats)));
    wind_down_now();
  endtask
endclass

// The receiver's interrupts: enables of all twelve bits, EQ_DROP raised while masked by a stalled
// sink, seen at irq_o once enabled and cleared by W1C, and PPS0 raised while masked with PPS1
// enabled and never raised. The firmware reads the ring and advances RING_RD throughout.
class hoh_test_rx_irq extends hoh_test_rx;
  function new(hoh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.sink.ready_percent = 0;
  endfunction

  virtual task body();
    logic [31:0] data;
    logic [31:0] drops;
    longint deadline;
    int unsigned unexpected[$] = '{1, 2, 3, 4, 5, 6, 7, 9};
    hoh_tb_log::require("irq_replica_raw");
    hoh_tb_log::require("irq_enable_bits");
    hoh_tb_log::require("irq_w1c");
    hoh_tb_log::require("irq_masked_event");
    hoh_tb_log::require("irq_level");
    hoh_tb_log::require("irq_absent_sources");
    hoh_tb_log::require("eq_drops");
    hoh_tb_log::require("eq_symbol_whole");
    hoh_tb_log::require("ring_rd_readback");
    hoh_tb_log::require("record_latency");
    load_elements();

    // REPLICA_READY raw only, then every enable bit and W1C
    env.firmware.identify();
    env.firmware.wait_replicas();
    expect_field(HOH_IRQ_RAW, '1, HOH_IRQ_REPLICA_READY, "irq_replica_raw", "IRQ_RAW after reset");
    expect_field(HOH_IRQ_STATUS, '1, 0, "irq_replica_raw", "IRQ_STATUS with every enable clear");
    check_level("every enable clear");
    env.bus.write_ok(HOH_IRQ_ENABLE, 32'hffff_ffff);
    expect_field(HOH_IRQ_ENABLE, '1, 32'h0000_0fff, "irq_enable_bits", "IRQ_ENABLE after writing all ones");
    expect_field(HOH_IRQ_STATUS, '1, HOH_IRQ_REPLICA_READY, "irq_enable_bits", "IRQ_STATUS with every enable set");
    check_level("replica bit enabled");
    env.bus.write_ok(HOH_IRQ_STATUS, HOH_IRQ_REPLICA_READY);
    expect_field(HOH_IRQ_RAW, '1, 0, "irq_w1c", "W1C of REPLICA_READY");
    check_level("all clear");

    // the stalled sink fills the FIFO until symbols are discarded, with EQ_DROP masked
    configure_receiver(env.firmware.irq_mask | HOH_IRQ_PPS1);
    env.start_carrier(0, 1'b0, 2'b01);
    seed_serving();
    deadline = now() + 6 * slot_cycles();
    do begin
      service(now() + 1024);
      read(HOH_IRQ_RAW, data);
    end while (now() < deadline && !(data & HOH_IRQ_EQ_DROP));
    service_slots(0.5);
    read(HOH_IRQ_RAW, data);
    read(env.firmware.carrier_reg(0, HOH_EQ_DROPS), drops);
    void'(hoh_tb_log::check((data & HOH_IRQ_EQ_DROP) && drops > 0, "eq_drops",
                            $sformatf("stalled sink: IRQ_RAW 0x%03x, EQ_DROPS %0d", data, drops)));
    expect_field(HOH_IRQ_STATUS, HOH_IRQ_EQ_DROP, 0, "irq_masked_event", "IRQ_STATUS with EQ_DROP masked");
    check_level("EQ_DROP masked");

    // the sink drains, then EQ_DROP is enabled, taken and cleared
    env.sink.ready_percent = 100;
    service_slots(0.5);
    read(env.firmware.carrier_reg(0, HOH_EQ_DROPS), drops);
    env.bus.write_ok(HOH_IRQ_ENABLE, env.firmware.irq_mask | HOH_IRQ_PPS1 | HOH_IRQ_EQ_DROP);
    repeat (4) @(env.pins.cb);
    void'(hoh_tb_log::check(env.pins.cb.irq, "irq_level", "irq_o low with EQ_DROP raised and enabled"));
    service(now() + 2000);
    void'(hoh_tb_log::check(env.firmware.irq_seen.exists(10) && env.firmware.irq_seen[10] == 1, "irq_w1c",
                            "EQ_DROP not taken once by the interrupt service"));
    expect_field(HOH_IRQ_RAW, HOH_IRQ_EQ_DROP, 0, "irq_w1c", "IRQ_RAW after W1C of EQ_DROP");
    check_level("EQ_DROP cleared");
    service_slots(0.5);
    expect_field(env.firmware.carrier_reg(0, HOH_EQ_DROPS), '1, drops, "eq_drops", "EQ_DROPS with a ready sink");

    // whole symbols against the model, every discarded one missing between the first and last
    element_check.check(env.sink.elements);
    element_check.report();
    hoh_tb_log::note($sformatf("EQ_DROPS %0d, %0d of the model's symbols missing", drops, element_check.skipped_after_first));
    void'(hoh_tb_log::check(element_check.skipped_after_first == drops, "eq_drops",
                            $sformatf("EQ_DROPS %0d, %0d of the model's symbols missing", drops,
                                      element_check.skipped_after_first)));

    // A PPS edge with PPS0 masked sets PPS0 alone. It comes after the frame start of every record
    // of the run, so no record relates to it and the model's PPS fields still hold.
    env.pps.pulse(now() + 100, 40);
    repeat (10) @(env.pins.cb);
    expect_field(HOH_IRQ_RAW, HOH_IRQ_PPS0 | HOH_IRQ_PPS1, HOH_IRQ_PPS0, "irq_masked_event", "IRQ_RAW after a PPS edge");
    expect_field(HOH_IRQ_STATUS, HOH_IRQ_PPS0 | HOH_IRQ_PPS1, 0, "irq_masked_event", "IRQ_STATUS while PPS0 is masked");
    check_level("PPS masked");

    // the read pointer as the firmware last wrote it, and no other source raised
    env.firmware.service_ring();
    expect_field(HOH_RING_RD, '1, env.firmware.ring_rd, "ring_rd_readback", "RING_RD after the ring service");
    void'(hoh_tb_log::check(env.memory.bursts.size() > 2, "ring_rd_readback", "fewer than three records written"));
    read(HOH_IRQ_RAW, data);
    foreach (unexpected[n])
      void'(hoh_tb_log::check(!env.firmware.irq_seen.exists(unexpected[n]) && !data[unexpected[n]], "irq_absent_sources",
                              $sformatf("interrupt %0d raised, IRQ_RAW 0x%03x", unexpected[n], data)));
    wind_down_now();
  endtask
endclass

// Cold search on the receiver. A found cell takes about 30 slots after table-ready to lock, so the
// run is four frames, one more than the scanner's smoke test.
class hoh_test_rx_search extends hoh_test_smoke;
  function new(hoh_env env);
    super.new(env);
  endfunction

  virtual function hoh_scenario make_scenario();
    hoh_scn_search scenario;
    scenario = new();
    scenario.search_frames = 4;
    return scenario;
  endfunction
endclass

// the serving cell at 1.4 MHz with a gap on antenna 0 inside the symbol 4 window (samples 558 to
// 685 of the slot) of one slot
class hoh_scn_rx_lost extends hoh_scn_rx;
  int unsigned gap_slot = 2;

  function void post_randomize();
    hoh_fault_span_t span;
    super.post_randomize();
    span.antenna = 0;
    span.offset = cells[0][0].timing_q8 / 256 + gap_slot * bw_slot_samples(BW_1M4) + 600;
    span.count = 16;
    gap_list[0].push_back(span);
  endfunction
endclass

// The serving cell locks after two slots, loses lock in the slot whose reference window is cut and
// locks again two slots later. Records go on in LOST, CELL_LOST is raised, CELL_LOST_MAP follows the
// state, only the reference windows reach the FFT in LOST, and the stream leaves out the symbols from
// the loss to the first reference symbol after the lock, and nothing else.
class hoh_test_rx_lost extends hoh_test_rx;
  localparam int unsigned LOST_LOCK_SLOTS = 2;
  localparam int unsigned JOB_INPUT_CYCLES = 128 / 2;
  longint map_cycle[$];
  bit map_lost[$];
  hoh_record lost_record;
  hoh_record relock_record;

  function new(hoh_env env);
    super.new(env);
    rx_slots = 8;
  endfunction

  virtual function hoh_scenario make_scenario();
    hoh_scn_rx_lost scenario;
    scenario = new();
    return scenario;
  endfunction

  virtual function void configure();
    env.scoreboard.lock_slots = LOST_LOCK_SLOTS;
    env.scoreboard.unlock_slots = 1;
    env.scoreboard.check_model_loops = 1'b0;
  endfunction

  function int position(int slot, int symbol);
    return 7 * slot + symbol;
  endfunction

  // the serving cell's first LOST record and its first LOCKED record after it
  function void find_records();
    lost_record = null;
    relock_record = null;
    foreach (env.scoreboard.records[n]) begin
      hoh_record record;
      record = env.scoreboard.records[n];
      if (record.fields.w0.entry != 0) continue;
      if (lost_record == null && record.fields.w0.lock == LOCK_LOST) lost_record = record;
      if (lost_record != null && relock_record == null && record.fields.w0.lock == LOCK_LOCKED) relock_record = record;
    end
  endfunction

  virtual task body();
    longint finish;
    longint window_start;
    longint slot_length;
    logic [31:0] data;
    logic [31:0] windows_before;
    logic [31:0] windows;
    longint busy_lost;
    longint busy_track;
    int first_skipped;
    bit skipped_ok;
    hoh_tb_log::require("eq_evm");
    hoh_tb_log::require("eq_fields");
    hoh_tb_log::require("eq_symbol_whole");
    hoh_tb_log::require("record_latency");
    hoh_tb_log::require("lock_rule");
    hoh_tb_log::require("rx_lost_records");
    hoh_tb_log::require("rx_lost_map");
    hoh_tb_log::require("rx_lost_elements");
    hoh_tb_log::require("rx_lost_fft");
    load_elements();

    // lock windows written before the carrier runs, so that they apply at once
    env.firmware.identify();
    env.firmware.wait_replicas();
    configure_receiver(env.firmware.irq_mask);
    env.bus.write_ok(env.firmware.carrier_reg(0, HOH_LOCK_WINDOWS),
                     (1 << HOH_UNLOCK_SLOTS_SHIFT) | (LOST_LOCK_SLOTS << HOH_LOCK_SLOTS_SHIFT));
    env.start_carrier(0, 1'b0, 2'b01);
    seed_serving();

    // CELL_LOST_MAP sampled through the run. Once the LOST record is in, FFT_WINDOW is set to one
    // slot from 80 samples into the next slot, where no job of the cell takes input, so that the
    // first window lies in LOST and the third in TRACK again. The run ends once the third window
    // has been read.
    finish = env.sync[0].grid.tick(int'(env.truth.cells[0].first_index - env.scenario.preload[0])
                                   + rx_slots * bw_slot_samples(env.scenario.bw(0))) + 20_000;
    slot_length = slot_cycles();
    window_start = -1;
    busy_lost = -1;
    busy_track = -1;
    while (now() < finish && busy_track < 0) begin
      service(now() + 2048);
      read(HOH_CELL_LOST_MAP, data);
      map_cycle.push_back(now());
      map_lost.push_back(data[0]);
      if (window_start < 0) begin
        find_records();
        if (lost_record == null) continue;
        window_start = env.sync[0].grid.index_tick(lost_record.fields.w7.last_index + 275 + 80);
        void'(hoh_tb_log::check(now() < window_start, "rx_lost_fft", "LOST record seen after the window start"));
        service(window_start);
        env.bus.write_ok(HOH_FFT_WINDOW, 32'(slot_length));
        read(HOH_FFT_WINDOWS, windows_before);
      end else if (busy_lost < 0 && now() >= window_start + slot_length + 2000) begin
        read(HOH_FFT_BUSY, data);
        read(HOH_FFT_WINDOWS, windows);
        busy_lost = (windows == windows_before + 1) ? longint'(data) : 0;
      end else if (busy_track < 0 && now() >= window_start + 3 * slot_length + 2000) begin
        read(HOH_FFT_BUSY, data);
        read(HOH_FFT_WINDOWS, windows);
        busy_track = (windows == windows_before + 3) ? longint'(data) : 0;
      end
    end
    find_records();
    if (!hoh_tb_log::check(lost_record != null && relock_record != null, "rx_lost_records",
                           $sformatf("LOST record %0b, LOCKED record after it %0b", lost_record != null,
                                     relock_record != null))) begin
      wind_down_now();
      return;
    end
    hoh_tb_log::note($sformatf("LOST in slot %0d, LOCKED again in slot %0d", lost_record.fields.w0.slot,
                               relock_record.fields.w0.slot));
    void'(hoh_tb_log::check(lost_record.flag(REC_FLAG_NO_MEAS) && lost_record.flag(REC_FLAG_INVALID)
                            && relock_record.fields.w0.slot == (lost_record.fields.w0.slot + LOST_LOCK_SLOTS) % 20,
                            "rx_lost_records", $sformatf("LOST %s, LOCKED again %s", lost_record.describe(),
                                                         relock_record.describe())));
    void'(hoh_tb_log::check(env.firmware.irq_seen.exists(5), "rx_lost_records", "no CELL_LOST interrupt"));
    check_map(lost_record, relock_record);

    // In LOST the cell's reference windows alone are transformed, so the slot in LOST takes the
    // input cycles of the ten data windows fewer than the slot in TRACK, with the same CIR jobs.
    hoh_tb_log::note($sformatf("FFT_BUSY %0d in the slot in LOST, %0d in the slot in TRACK", busy_lost, busy_track));
    void'(hoh_tb_log::check(busy_lost >= 4 * JOB_INPUT_CYCLES && busy_track - busy_lost == 10 * JOB_INPUT_CYCLES,
                            "rx_lost_fft", $sformatf("FFT_BUSY %0d in LOST and %0d in TRACK, %0d apart, %0d expected",
                                                     busy_lost, busy_track, busy_track - busy_lost,
                                                     10 * JOB_INPUT_CYCLES)));

    // The stream leaves out symbols 5 and 6 of the lost slot up to symbol 6 of the slot that locks
    // again. At 1.4 MHz a record is released 308 samples after its symbol 4 window, before the next
    // symbol 0 window ends 412 samples after it, so symbols 5 and 6 of both slots are still held at
    // each transition. Symbols 1 to 4 of the lost slot are sent when the invalid symbol 4 has been
    // read, which may come after the loss, so the left-out run may start with any of them.
    element_check.check(env.sink.elements);
    element_check.report();
    first_skipped = element_check.skipped_slot.size() == 0 ? -1
                    : position(element_check.skipped_slot[0], element_check.skipped_symbol[0]);
    skipped_ok = first_skipped >= position(lost_record.fields.w0.slot, 1)
                 && first_skipped <= position(lost_record.fields.w0.slot, 5);
    foreach (element_check.skipped_slot[n])
      skipped_ok &= position(element_check.skipped_slot[n], element_check.skipped_symbol[n]) == first_skipped + n;
    skipped_ok &= first_skipped + element_check.skipped_slot.size() == position(relock_record.fields.w0.slot, 7);
    hoh_tb_log::note($sformatf("%0d of the model's symbols left out, the first at slot %0d symbol %0d",
                               element_check.skipped_slot.size(), first_skipped / 7, first_skipped % 7));
    void'(hoh_tb_log::check(skipped_ok && element_check.matched > 0, "rx_lost_elements",
                            $sformatf("%0d of the model's symbols left out from position %0d, expected from slot %0d symbol 1 to 5 up to slot %0d symbol 6",
                                      element_check.skipped_slot.size(), first_skipped, lost_record.fields.w0.slot,
                                      relock_record.fields.w0.slot)));
    expect_field(env.firmware.carrier_reg(0, HOH_EQ_DROPS), '1, 0, "rx_lost_elements", "EQ_DROPS with a ready sink");
    wind_down_now();
  endtask

  // The bit is set from the release of the LOST record until the symbol 4 window of the slot that
  // locks again, and clear before the lost slot's symbol 4 window and after the LOCKED record.
  function void check_map(hoh_record lost_record, hoh_record relock_record);
    hoh_tick_grid grid;
    int unsigned wrong;
    int unsigned set_samples;
    grid = env.sync[0].grid;
    wrong = 0;
    set_samples = 0;
    foreach (map_cycle[n]) begin
      if (map_cycle[n] >= lost_record.aw_first_cycle && map_cycle[n] < grid.index_tick(relock_record.fields.w7.last_index)) begin
        set_samples++;
        if (!map_lost[n]) wrong++;
      end
      if ((map_cycle[n] < grid.index_tick(lost_record.fields.w7.last_index) || map_cycle[n] >= relock_record.aw_first_cycle)
          && map_lost[n])
        wrong++;
    end
    void'(hoh_tb_log::check(wrong == 0 && set_samples > 0, "rx_lost_map",
                            $sformatf("CELL_LOST_MAP wrong in %0d of %0d reads, %0d reads while LOST", wrong,
                                      map_cycle.size(), set_samples)));
  endfunction
endclass

function automatic hoh_top_test hoh_make_test_eq(string name, hoh_env env);
  hoh_test_rx evm;
  hoh_test_rx_tdd tdd;
  hoh_test_rx_backpressure backpressure;
  hoh_test_rx_reset reset;
  hoh_test_rx_seeded seeded;
  hoh_test_rx_irq irq;
  hoh_test_rx_search search;
  hoh_test_rx_lost lost;
  hoh_test_receiver_smoke smoke;
  if (name.substr(0, 10) == "top_rx_evm_") begin
    evm = new(env);
    return evm;
  end
  case (name)
    "top_rx_tdd", "top_rx_tdd_frame": begin
      tdd = new(env);
      return tdd;
    end
    "top_rx_backpressure": begin
      backpressure = new(env);
      return backpressure;
    end
    "top_rx_reset": begin
      reset = new(env);
      return reset;
    end
    "top_rx_seeded", "top_rx_seeded_early": begin
      seeded = new(env);
      return seeded;
    end
    "top_rx_irq": begin
      irq = new(env);
      return irq;
    end
    "top_rx_search": begin
      search = new(env);
      return search;
    end
    "top_rx_lost": begin
      lost = new(env);
      return lost;
    end
    "top_rx_smoke_frame": begin
      smoke = new(env);
      return smoke;
    end
    default: return null;
  endcase
endfunction
