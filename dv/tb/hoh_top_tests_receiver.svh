// one seeded serving cell at 1.4 MHz, high SNR, one frame
class hoh_scn_receiver_smoke extends hoh_scn_seeded;
  constraint c_frames { frames == 1; }
  constraint c_quality { snr_db >= 25; extended_cp0 == 0; }
endclass

// The receiver's elements come out whole and in time order, and the data elements of valid
// windows lie on the 16QAM grid that the model sends at unit power. Symbols read past the end of
// the waveform carry the invalid flag.
class hoh_test_receiver_smoke extends hoh_top_test;
  localparam int MIN_SYMBOLS = 50;
  localparam real MAX_EVM_DB = -15.0;
  int unsigned run_slots = 0;

  // +run_slots stops the run that many slots after the seed instead of at the end of the frame
  function new(hoh_env env);
    super.new(env);
    void'($value$plusargs("run_slots=%d", run_slots));
  endfunction

  virtual function hoh_scenario make_scenario();
    hoh_scn_receiver_smoke scenario;
    scenario = new();
    return scenario;
  endfunction

  virtual function void configure();
    env.sink.ready_percent = 70;
  endfunction

  static function real nearest_error(int code);
    real value;
    real best;
    real level;
    value = $itor(code) / 8192.0 * $sqrt(10.0);
    best = 1.0e9;
    for (int point = -3; point <= 3; point += 2) begin
      level = (value - $itor(point)) ** 2;
      if (level < best) best = level;
    end
    return best / 10.0;
  endfunction

  function bit is_pilot(int cell_id, int symbol, int k);
    int position;
    if (symbol != 0 && symbol != 4) return 1'b0;
    position = k < 0 ? k + 36 : k + 35;
    return (position % 3) == (cell_id % 3);
  endfunction

  // A run stopped before the end of the waveform can cut the symbol on the stream, so its last
  // symbol may be incomplete and is then left out.
  task check_elements(int cell_id, bit cut = 1'b0);
    int symbols;
    int index;
    real error;
    real power;
    int used;
    int last_position;
    symbols = 0;
    error = 0.0;
    power = 0.0;
    used = 0;
    last_position = -1;
    index = 0;
    while (index < env.sink.elements.size()) begin
      int first;
      int slot;
      int symbol;
      int position;
      bit whole;
      bit ended;
      first = index;
      ended = 1'b0;
      slot = int'(env.sink.elements[first].data[116:112]);
      symbol = int'(env.sink.elements[first].data[111:108]);
      whole = 1'b1;
      for (int n = 0; n < 72; n++) begin
        hoh_element_t element;
        int k;
        if (first + n >= env.sink.elements.size()) begin
          whole = 1'b0;
          ended = 1'b1;
          break;
        end
        element = env.sink.elements[first + n];
        k = int'($signed(element.data[107:96]));
        whole &= k == (n < 36 ? n - 36 : n - 35);
        whole &= int'(element.data[116:112]) == slot && int'(element.data[111:108]) == symbol;
        whole &= element.last == (n == 71) && !element.user[0] && !element.data[117];
        if (!whole) break;
        // data elements of valid windows only: no pilots, and nothing in the PSS and SSS symbols
        if (!element.user[1] && !is_pilot(cell_id, symbol, k) && !((slot % 10) == 0 && symbol >= 5)) begin
          for (int layer = 0; layer < 2; layer++) begin
            int re;
            int im;
            re = int'($signed(element.data[32*layer+:16]));
            im = int'($signed(element.data[32*layer+16+:16]));
            error += nearest_error(re) + nearest_error(im);
            power += ($itor(re) ** 2 + $itor(im) ** 2) / 8192.0 ** 2;
            used++;
          end
        end
      end
      if (cut && ended) begin
        hoh_tb_log::note($sformatf("last symbol cut by the stop after %0d beats", env.sink.elements.size() - first));
        break;
      end
      void'(hoh_tb_log::check(whole, "eq_symbol_whole",
                              $sformatf("symbol at element %0d (slot %0d symbol %0d) not whole", first,
                                        slot, symbol)));
      if (!whole) return;
      position = 7 * slot + symbol;
      void'(hoh_tb_log::check(last_position < 0 || position == (last_position + 1) % 140,
                              "eq_symbol_order",
                              $sformatf("slot %0d symbol %0d after position %0d", slot, symbol, last_position)));
      last_position = position;
      symbols++;
      index = first + 72;
    end
    void'(hoh_tb_log::check(symbols >= MIN_SYMBOLS, "eq_symbols",
                            $sformatf("%0d symbols on the stream, at least %0d expected", symbols, MIN_SYMBOLS)));
    if (used > 0) begin
      real evm_db;
      real power_db;
      evm_db = 10.0 * $log10(error / used + 1.0e-12);
      power_db = 10.0 * $log10(power / used);
      hoh_tb_log::note($sformatf("%0d symbols, %0d data estimates, EVM to the grid %0.1f dB, mean power %0.2f dB",
                                 symbols, used, evm_db, power_db));
      void'(hoh_tb_log::check(evm_db < MAX_EVM_DB, "eq_grid_evm", $sformatf("EVM %0.1f dB", evm_db)));
      void'(hoh_tb_log::check(power_db > -1.0 && power_db < 1.0, "eq_unit_power",
                              $sformatf("mean power %0.2f dB", power_db)));
    end
  endtask

  virtual task body();
    logic [31:0] drops;
    hoh_tb_log::require("eq_symbols");
    hoh_tb_log::require("eq_grid_evm");
    hoh_tb_log::require("record_latency");
    bring_up();
    seed_planted_cells();
    if (run_slots == 0) wind_down();
    else env.firmware.serve(env.pins.cb.cycle + longint'(run_slots) * bw_slot_samples(BW_1M4) * bw_cycles_per_sample(BW_1M4));
    env.bus.read_ok(env.firmware.carrier_reg(0, HOH_EQ_DROPS), drops);
    void'(hoh_tb_log::check(drops == 0 && env.sink.drop_beats == 0, "eq_no_drops",
                            $sformatf("EQ_DROPS %0d, drop beats %0d", drops, env.sink.drop_beats)));
    check_elements(env.truth.cells[0].cell_id, run_slots != 0);

    // a stop in mid-stream ends the symbol on the stream with a drop beat, so it comes after the checks
    if (run_slots != 0) stop_carriers();
  endtask
endclass
