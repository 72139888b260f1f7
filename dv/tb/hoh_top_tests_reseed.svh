// Two FDD cells on carrier 0, single path at equal power, whose pilots lie on other subcarriers.
// The second cell's frames start a fixed number of samples after the first's. The scanner's
// carrier 1 has no cell and is left off.
class hoh_scn_reseed extends hoh_scenario;
  hoh_bw_e reseed_bw = BW_20M;
  int unsigned lead = 3000;
  int unsigned spacing = 14000;
  int freq_q8 = 0;
  int first_count = -1;
  string folder;

  constraint c_reseed { bw0 == reseed_bw; carriers == 2 -> bw1 == BW_1M4; cells0 == 2; cells1 == 0; tdd0 == 0;
                        extended_cp0 == 0; snr_db inside {[20:30]}; gap_bursts == 0; overflow_bursts == 0; }
  constraint c_frames { frames == 1; }
  constraint c_wrap { near_wrap == 0; }

  // The pilots of both ports of a window lie on the subcarriers of one residue of the identity
  // modulo 3. With residues 0 and 2 a change of identity inside the window's band changes the
  // number of pilots for two of every three bins it can fall on. The frames lie half a sample off
  // the grid, so that the loops keep every window on the same whole sample in the design and the
  // model.
  function void post_randomize();
    super.post_randomize();
    cells[0][0].cell_id -= cells[0][0].cell_id % 3;
    while (cells[0][1].cell_id % 3 != 2) cells[0][1].cell_id = (cells[0][1].cell_id + 1) % 504;
    for (int n = 0; n < 2; n++) begin
      cells[0][n].timing_q8 = (lead + n * spacing) * 256 + 128;
      cells[0][n].paths = PATHS_SINGLE;
      cells[0][n].power_db = 0;
      cells[0][n].freq_q8 = freq_q8;
    end
    if (first_count >= 0) write_seed_file();
  endfunction

  // the model tracks the second cell from the slot it is seeded for
  function void write_seed_file();
    int handle;
    handle = $fopen({folder, "/seed.json"}, "w");
    if (handle == 0) begin
      hoh_tb_log::fail("scenario", $sformatf("cannot write %s/seed.json", folder));
      return;
    end
    $fdisplay(handle, "[[0, 1, 0.0, 0.0, %0d]]", first_count);
    $fclose(handle);
  endfunction
endclass

// one seeded tracking interval of entry 0
typedef struct {
  int unsigned cell_id;
  longint ready_cycle;
  longint drop_cycle;
} hoh_reseed_span_t;

// Entry 0 of carrier 0 is dropped while a window of its cell leaves the transform, and the same
// entry is seeded at once with the other planted identity. The drop and the seed are placed by
// cycle from the tick of the window's last sample.
class hoh_test_reseed_base extends hoh_top_test_sized;
  localparam int unsigned ENTRY = 0;
  localparam int unsigned FDD_MASK = 10'h3ff;
  hoh_scn_reseed reseed;
  hoh_reseed_span_t spans[$];
  int unsigned gen;
  int unsigned seeds_accepted = 0;

  function new(hoh_env env);
    super.new(env);
  endfunction

  virtual function void shape(hoh_scn_reseed scenario);
  endfunction

  virtual function hoh_scenario make_scenario();
    reseed = new();
    reseed.folder = env.folder;
    shape(reseed);
    return reseed;
  endfunction

  virtual function int unsigned started_carriers();
    return 1;
  endfunction

  // every access of the drop and the seed in the cycle after the one before
  virtual function void configure();
    env.bus.max_delay = 0;
  endfunction

  function hoh_bw_e bandwidth();
    return env.scenario.bw(0);
  endfunction

  function hoh_truth_cell planted(int n);
    int found;
    found = 0;
    foreach (env.truth.cells[m])
      if (env.truth.cells[m].carrier == 0) begin
        if (found == n) return env.truth.cells[m];
        found++;
      end
    return null;
  endfunction

  // Last sample of a normal-prefix window with no backoff: the first symbol's prefix is 160 N/2048
  // samples and the others' 144 N/2048.
  function longint unsigned window_last_index(longint unsigned frame_start, int slot, int symbol);
    longint unsigned points;
    points = bw_fft_points(bandwidth());
    return (frame_start + longint'(slot) * bw_slot_samples(bandwidth()) + 160 * points / 2048
            + longint'(symbol) * (points + 144 * points / 2048) + points - 1) & INDEX_MASK;
  endfunction

  function longint window_tick(longint unsigned frame_start, int slot, int symbol);
    return env.sync[0].grid.index_tick(window_last_index(frame_start, slot, symbol));
  endfunction

  function longint release_cycle(hoh_record record);
    return env.sync[0].grid.index_tick(record.fields.w7.last_index) + hoh_spec_latency(bandwidth());
  endfunction

  task read_entry(output int unsigned state, output int unsigned entry_gen, output int unsigned cell_id);
    logic [31:0] status;
    env.bus.read_ok(env.firmware.cell_reg(ENTRY, HOH_CELL_STATUS), status);
    state = status & HOH_CELL_STATUS_STATE_MASK;
    entry_gen = (status >> HOH_CELL_STATUS_GEN_SHIFT) & HOH_CELL_STATUS_GEN_MASK;
    cell_id = (status >> HOH_CELL_STATUS_CELL_ID_SHIFT) & HOH_CELL_STATUS_CELL_ID_MASK;
  endtask

  // Seed registers in the order the firmware writes them, then the seed command, offered in the
  // given cycle where one is given.
  task seed_entry(hoh_truth_cell target, longint seed_cycle = -1);
    int unsigned result;
    int unsigned reason;
    int unsigned state;
    int unsigned entry_gen;
    int unsigned cell_id;
    longint unsigned frame_start;
    frame_start = target.first_index;
    env.bus.write_ok(env.firmware.cell_reg(ENTRY, HOH_SEED_TIMING_LO), frame_start[31:0]);
    env.bus.write_ok(env.firmware.cell_reg(ENTRY, HOH_SEED_TIMING_HI),
                     ((int'(target.first_frac * 256.0) & 8'hff) << HOH_TIMING_HI_FRAC_SHIFT) | 32'(frame_start[47:32]));
    env.bus.write_ok(env.firmware.cell_reg(ENTRY, HOH_SEED_FREQ), int'(target.freq_offset * 65536.0));
    env.bus.write_ok(env.firmware.cell_reg(ENTRY, HOH_SEED_CFG), target.cell_id | (FDD_MASK << HOH_SEED_CFG_DL_MASK_SHIFT));
    if (seed_cycle < 0) begin
      env.firmware.command(ENTRY, HOH_CMD_SEED, gen, result, reason);
    end else begin
      hoh_axi_resp_e resp;
      logic [31:0] status;
      env.bus.write_in_cycle(seed_cycle, env.firmware.cell_reg(ENTRY, HOH_CELL_CMD), HOH_CELL_CMD_VALUE(HOH_CMD_SEED, gen),
                             resp);
      env.bus.read_ok(env.firmware.cell_reg(ENTRY, HOH_CELL_CMD_STATUS), status);
      result = (status >> HOH_CMD_STATUS_RESULT_SHIFT) & HOH_CMD_STATUS_RESULT_MASK;
      reason = (status >> HOH_CMD_STATUS_REASON_SHIFT) & HOH_CMD_STATUS_REASON_MASK;
    end
    if (result == HOH_CMD_RESULT_ACCEPTED) seeds_accepted++;
    read_entry(state, entry_gen, cell_id);
    void'(hoh_tb_log::check(result == HOH_CMD_RESULT_ACCEPTED && state == CELL_PENDING && entry_gen == gen
                            && cell_id == target.cell_id, "reseed_seed",
                            $sformatf("cycle %0d: seed of cell %0d result %0d reason %0d, entry in state %0d gen %0d with cell %0d",
                                      env.pins.cb.cycle, target.cell_id, result, reason, state, entry_gen, cell_id)));
    env.scoreboard.process();
    env.scoreboard.entry_cell_id[ENTRY] = target.cell_id;
    env.scoreboard.cell_mask[$sformatf("0/%0d", target.cell_id)] = FDD_MASK;
  endtask

  // pilot table in PENDING, then table-ready
  task make_ready(hoh_truth_cell target);
    hoh_reseed_span_t span;
    int unsigned result;
    int unsigned reason;
    int unsigned state;
    int unsigned entry_gen;
    int unsigned cell_id;
    env.firmware.load_pilots(ENTRY, 0, target.cell_id);
    span.cell_id = target.cell_id;
    span.ready_cycle = env.pins.cb.cycle;
    span.drop_cycle = -1;
    env.firmware.command(ENTRY, HOH_CMD_TABLE_READY, gen, result, reason);
    read_entry(state, entry_gen, cell_id);
    void'(hoh_tb_log::check(result == HOH_CMD_RESULT_ACCEPTED && state == CELL_TRACK && cell_id == target.cell_id,
                            "reseed_track", $sformatf("cycle %0d: table-ready of cell %0d result %0d reason %0d, state %0d",
                                                      env.pins.cb.cycle, target.cell_id, result, reason, state)));
    spans.push_back(span);
  endtask

  // The drop is offered in exactly the given cycle, and the next cell is seeded after its response,
  // at once or with the seed command in the given cycle. The entry must read FREE with its
  // generation advanced in between.
  task drop_and_seed(longint drop_cycle, hoh_truth_cell incoming, longint window_cycle, longint seed_cycle = -1);
    hoh_axi_resp_e resp;
    int unsigned state;
    int unsigned entry_gen;
    int unsigned cell_id;
    longint answered;
    env.firmware.serve(drop_cycle - 400);
    env.bus.write_in_cycle(drop_cycle, env.firmware.cell_reg(ENTRY, HOH_CELL_CMD), HOH_CELL_CMD_VALUE(HOH_CMD_DROP, gen),
                           resp);
    answered = env.pins.cb.cycle;
    spans[$].drop_cycle = answered;
    read_entry(state, entry_gen, cell_id);
    void'(hoh_tb_log::check(resp == AXI_OKAY && state == CELL_FREE && entry_gen == (gen + 1) % 16, "reseed_drop",
                            $sformatf("cycle %0d: drop answered %s, entry in state %0d gen %0d, gen %0d before",
                                      drop_cycle, resp.name(), state, entry_gen, gen)));
    gen = entry_gen;
    seed_entry(incoming, seed_cycle);
    hoh_tb_log::note($sformatf("window tick %0d: drop of cell %0d in cycle %0d (+%0d), answered in %0d, cell %0d seeded by cycle %0d (+%0d)",
                               window_cycle, spans[$].cell_id, drop_cycle, drop_cycle - window_cycle, answered, incoming.cell_id,
                               env.pins.cb.cycle, env.pins.cb.cycle - window_cycle));
  endtask

  task start_first(hoh_truth_cell target);
    int unsigned state;
    int unsigned cell_id;
    env.bus.write_ok(env.firmware.carrier_reg(0, HOH_BACKOFF), 0);
    while (env.sync[0].grid == null) @(env.pins.cb);
    read_entry(state, gen, cell_id);
    seed_entry(target);
    make_ready(target);
  endtask

  // A record belongs to the latest interval of its cell that entered TRACK before its last sample,
  // and must be released no later than that interval's drop.
  function void check_spans();
    foreach (env.scoreboard.records[n]) begin
      hoh_record record;
      longint tick;
      int owner;
      record = env.scoreboard.records[n];
      tick = env.sync[0].grid.index_tick(record.fields.w7.last_index);
      owner = -1;
      foreach (spans[s])
        if (spans[s].cell_id == record.fields.w0.cell_id && spans[s].ready_cycle <= tick + bw_cycles_per_sample(bandwidth()))
          owner = s;
      if (!hoh_tb_log::check(owner >= 0 && record.fields.w0.entry == ENTRY, "reseed_records",
                             {"record outside every tracking interval of its cell: ", record.describe()}))
        continue;
      void'(hoh_tb_log::check(spans[owner].drop_cycle < 0 || release_cycle(record) <= spans[owner].drop_cycle,
                              "reseed_records", $sformatf("%s: released in cycle %0d, after the drop answered in %0d",
                                                          record.describe(), release_cycle(record), spans[owner].drop_cycle)));
    end
  endfunction

  function int unsigned records_after(int unsigned cell_id, longint cycle);
    int unsigned count;
    count = 0;
    foreach (env.scoreboard.records[n])
      if (env.scoreboard.records[n].fields.w0.cell_id == cell_id && release_cycle(env.scoreboard.records[n]) > cycle) count++;
    return count;
  endfunction
endclass

// Cell A tracks from its first frame, and three times the window of a slot's symbol 4 of the
// entry's cell is in the transform when the entry is dropped and seeded with the other cell: A in
// its slot 1, B in its slot 1, A in its slot 3, after which B tracks from its slot 3. The seed
// command comes about a hundred cycles into the antenna-0 job's output, one cycle later at each
// drop, so that the three changes fall on bins of every residue modulo 3. Each table-ready comes
// 1,000 samples before the slot the cell starts with, after its last window of the slot before,
// so that slot is the first the cell measures, and B's last interval is held to the model that
// tracks B from its slot 3.
class hoh_test_reseed_window extends hoh_test_reseed_base;
  localparam int unsigned READY_LEAD = 1000;
  int drop_after;
  int seed_after;
  int drop_slots[3] = '{1, 1, 3};
  int unsigned records_wanted = 2;

  function new(hoh_env env, int drop_after, int seed_after);
    super.new(env);
    this.drop_after = drop_after;
    this.seed_after = seed_after;
  endfunction

  virtual function void shape(hoh_scn_reseed scenario);
    scenario.first_count = 3;
  endfunction

  // table-ready of the cell a little before the slot it starts with
  task ready_before(hoh_truth_cell target, int slot);
    longint ready_cycle;
    ready_cycle = env.sync[0].grid.index_tick((target.first_index + longint'(slot) * bw_slot_samples(bandwidth()) - READY_LEAD)
                                              & INDEX_MASK);
    env.firmware.load_pilots(ENTRY, 0, target.cell_id);
    void'(hoh_tb_log::check(env.pins.cb.cycle < ready_cycle && ready_cycle > window_tick(target.first_index, slot - 1, 4),
                            "reseed_case", $sformatf("cell %0d: table-ready due in cycle %0d, now %0d", target.cell_id,
                                                     ready_cycle, env.pins.cb.cycle)));
    env.firmware.serve(ready_cycle);
    make_ready(target);
  endtask

  virtual task body();
    hoh_truth_cell cells[2];
    hoh_truth_cell last;
    hoh_record model_window;
    hoh_record model_first;
    hoh_record design_first;
    string window_key;
    longint window_cycle;
    longint last_release;
    hoh_tb_log::require("reseed_drop");
    hoh_tb_log::require("reseed_seed");
    hoh_tb_log::require("reseed_track");
    hoh_tb_log::require("reseed_records");
    hoh_tb_log::require("reseed_new_cell");
    hoh_tb_log::require("record_latency");
    hoh_tb_log::require("model_exact");
    hoh_tb_log::require("model_frame_start");
    cells[0] = planted(0);
    cells[1] = planted(1);
    bring_up();
    start_first(cells[0]);

    // the first window's last sample by the slot layout, against the model's record of the slot
    window_key = $sformatf("0/%0d/%0d", cells[0].cell_id, window_last_index(cells[0].first_index, 1, 4));
    model_window = env.expected.by_key.exists(window_key) ? env.expected.by_key[window_key] : null;
    void'(hoh_tb_log::check(model_window != null && model_window.fields.w0.slot == 1, "reseed_case",
                            {"no model record of the first cell's slot 1: ", window_key}));

    foreach (drop_slots[n]) begin
      window_cycle = window_tick(cells[n % 2].first_index, drop_slots[n], 4);
      drop_and_seed(window_cycle + drop_after, cells[(n + 1) % 2], window_cycle, window_cycle + seed_after + n);
      ready_before(cells[(n + 1) % 2], (n + 1 < $size(drop_slots)) ? drop_slots[n + 1] : reseed.first_count);
    end
    last = cells[$size(drop_slots) % 2];

    // the last cell's records against the model
    model_first = env.expected.first(0, last.cell_id);
    if (!hoh_tb_log::check(model_first != null, "reseed_new_cell", "no model record of the last cell")) return;
    last_release = window_tick(last.first_index, model_first.fields.w0.slot + int'(records_wanted) - 1, 4)
                   + hoh_spec_latency(bandwidth()) + 2_000;
    while (env.pins.cb.cycle < last_release && records_after(last.cell_id, spans[$].ready_cycle) < records_wanted)
      env.firmware.serve(env.pins.cb.cycle + 5_000);
    stop_run();
    check_unmodelled();
    check_spans();

    design_first = null;
    foreach (env.scoreboard.records[n])
      if (design_first == null && env.scoreboard.records[n].fields.w0.cell_id == last.cell_id)
        design_first = env.scoreboard.records[n];
    void'(hoh_tb_log::check(cell_records(0, last.cell_id) >= records_wanted && design_first != null
                            && design_first.key() == model_first.key()
                            && design_first.flag(REC_FLAG_TIMING_VALID) && model_first.flag(REC_FLAG_TIMING_VALID),
                            "reseed_new_cell", $sformatf("cell %0d: %0d records, first %s, the model's first %s", last.cell_id,
                                                         cell_records(0, last.cell_id),
                                                         (design_first == null) ? "none" : design_first.describe(),
                                                         model_first.describe())));
    void'(hoh_tb_log::check(cell_records(0, cells[0].cell_id) >= 1, "reseed_records",
                            $sformatf("no record of cell %0d before its first drop", cells[0].cell_id)));
  endtask
endclass

// At 10 MHz with both cells 10 subcarriers low, the entry changes identity at every drop. The drops
// are placed across the transform output of symbol-0 and symbol-4 windows, each in the first slot
// of its cell that starts after that cell entered TRACK. The cells do not run long enough to be
// held to the model.
class hoh_test_reseed_sweep extends hoh_test_reseed_base;
  int drop_after[$] = '{2150, 2400, 2650, 2900, 3150, 3400};

  function new(hoh_env env);
    super.new(env);
  endfunction

  virtual function void shape(hoh_scn_reseed scenario);
    scenario.reseed_bw = BW_10M;
    scenario.spacing = 3300;
    scenario.freq_q8 = -10 * 256;
  endfunction

  virtual function void configure();
    super.configure();
    env.scoreboard.check_model = 1'b0;
  endfunction

  // first window of the symbol in a slot whose symbol-0 window starts after the cycle
  function longint next_window(hoh_truth_cell target, int symbol, longint after);
    for (int slot = 0; slot < 40; slot++)
      if (window_tick(target.first_index, slot, 0) - longint'(bw_fft_points(bandwidth())) * bw_cycles_per_sample(bandwidth()) > after)
        return window_tick(target.first_index, slot, symbol);
    return -1;
  endfunction

  virtual task body();
    hoh_truth_cell cells[2];
    longint window_cycle;
    hoh_tb_log::require("reseed_drop");
    hoh_tb_log::require("reseed_seed");
    hoh_tb_log::require("reseed_track");
    hoh_tb_log::require("reseed_records");
    hoh_tb_log::require("record_latency");
    cells[0] = planted(0);
    cells[1] = planted(1);
    bring_up();
    start_first(cells[0]);
    foreach (drop_after[n]) begin
      window_cycle = next_window(cells[n % 2], (n % 2 == 0) ? 0 : 4, spans[$].ready_cycle + 2_000);
      if (!hoh_tb_log::check(window_cycle > env.pins.cb.cycle + 1_000, "reseed_case",
                             $sformatf("drop %0d: window in cycle %0d, now %0d", n, window_cycle, env.pins.cb.cycle)))
        return;
      drop_and_seed(window_cycle + drop_after[n], cells[(n + 1) % 2], window_cycle);
      make_ready(cells[(n + 1) % 2]);
    end

    // the last cell's first record
    window_cycle = next_window(cells[drop_after.size() % 2], 4, spans[$].ready_cycle + 2_000);
    env.firmware.serve(window_cycle + hoh_spec_latency(bandwidth()) + 2_000);
    stop_run();
    check_spans();
    void'(hoh_tb_log::check(seeds_accepted == drop_after.size() + 1
                            && records_after(cells[drop_after.size() % 2].cell_id, spans[$].ready_cycle) >= 1,
                            "reseed_records", $sformatf("%0d seeds accepted, no record of the last cell %0d", seeds_accepted,
                                                        cells[drop_after.size() % 2].cell_id)));
  endtask
endclass

function automatic hoh_top_test hoh_make_reseed_test(string name, hoh_env env);
  hoh_test_reseed_window window;
  hoh_test_reseed_sweep sweep;
  if (name == "top_reseed_window" || name == "top_rx_reseed_window") begin
    window = new(env, env.receiver ? 2271 : 2314, env.receiver ? 2377 : 2420);
    return window;
  end
  if (name == "top_reseed_sweep") begin
    sweep = new(env);
    return sweep;
  end
  return null;
endfunction
