// FDD cells of equal power at 1.4 MHz, single path, on frame starts a fixed number of samples
// apart, the entries of carrier 0 first
class hoh_scn_spaced extends hoh_scenario;
  int unsigned per_carrier = 8;
  int unsigned spacing = 60;
  int unsigned lead = 240;

  constraint c_spaced { bw0 == BW_1M4; bw1 == BW_1M4; cells0 == per_carrier; cells1 == per_carrier; tdd0 == 0; tdd1 == 0;
                        extended_cp0 == 0; extended_cp1 == 0; snr_db inside {[20:30]}; gap_bursts == 0;
                        overflow_bursts == 0; }
  constraint c_frames { frames == 1; }
  constraint c_wrap { near_wrap == 0; }

  function void post_randomize();
    super.post_randomize();
    for (int c = 0; c < 2; c++)
      for (int n = 0; n < cells[c].size(); n++) begin
        cells[c][n].timing_q8 = (lead + (per_carrier * c + n) * spacing) * 256 + cells[c][n].timing_q8 % 256;
        cells[c][n].paths = PATHS_SINGLE;
        cells[c][n].power_db = 0;
      end
  endfunction
endclass

// Tests that stop once their case is shown, with the release cycle of every model record
class hoh_test_drop_base extends hoh_top_test_sized;
  longint due[$];
  string due_key[longint];

  function new(hoh_env env);
    super.new(env);
  endfunction

  // every model record at the nominal tick of its last_index plus the latency table; records due
  // in one cycle leave in the cycles after it
  task schedule();
    for (int c = 0; c < int'(env.carriers); c++) while (env.sync[c].grid == null) @(env.pins.cb);
    foreach (env.expected.by_key[key]) begin
      hoh_record record;
      hoh_tick_grid grid;
      longint cycle;
      record = env.expected.by_key[key];
      grid = env.sync[record.fields.w0.carrier].grid;
      cycle = grid.index_tick(record.fields.w7.last_index) + hoh_spec_latency(grid.bw);
      while (due_key.exists(cycle)) cycle++;
      due_key[cycle] = key;
      due.push_back(cycle);
    end
    due.sort();
  endtask

  // interrupt service until every planted cell has a record in the ring
  task serve_first_records();
    longint limit;
    bit all;
    limit = env.pins.cb.cycle + 3_000_000;
    forever begin
      all = 1'b1;
      foreach (env.truth.cells[n])
        if (cell_records(env.truth.cells[n].carrier, env.truth.cells[n].cell_id) == 0) all = 1'b0;
      if (all || env.pins.cb.cycle >= limit) break;
      env.firmware.serve(env.pins.cb.cycle + 5_000);
    end
    void'(hoh_tb_log::check(all, "records_flow", $sformatf("cycle %0d: a planted cell has no record", env.pins.cb.cycle)));
    hoh_tb_log::note($sformatf("cycle %0d: %0d records, every cell written", env.pins.cb.cycle,
                               env.scoreboard.records.size()));
  endtask

  function logic [31:0] register_field(logic [31:0] value, int unsigned shift, int unsigned mask);
    return (value >> shift) & mask;
  endfunction
endclass

// sixteen cells a sixteenth of a slot apart, a record about every 10,560 cycles
class hoh_scn_queue extends hoh_scn_spaced;
  function new();
    per_carrier = 8;
    spacing = 60;
  endfunction
endclass

// m_axi_awready is held low from just before a release until 36 records are released: the master
// takes one, 32 fill the queue and 3 are dropped.
class hoh_test_queue_full extends hoh_test_drop_base;
  localparam int unsigned QUEUE_RECORDS = 32;
  localparam int unsigned DROPS = 3;
  localparam int unsigned RING_SLOTS = 64;

  function new(hoh_env env);
    super.new(env);
  endfunction

  virtual function hoh_scenario make_scenario();
    hoh_scn_queue scenario;
    scenario = new();
    return scenario;
  endfunction

  // Eight cells on one 1.4 MHz carrier hold each other near -7 dB SINR, where the design and the
  // model part on the first-path decision of some slots, so records are matched to the model by
  // carrier, identity and last_index only.
  virtual function void configure();
    env.firmware.ring_size = RING_SLOTS;
    env.bus.max_delay = 0;
    env.scoreboard.check_model = 1'b0;
  endfunction

  task read_counters(output int unsigned seq_next, output int unsigned queue_drops, output int unsigned ring_wr);
    logic [31:0] value;
    env.bus.read_ok(HOH_SEQ_NEXT, value);
    seq_next = value & HOH_SEQ_NEXT_MASK;
    env.bus.read_ok(HOH_RING_QUEUE_DROPS, value);
    queue_drops = value;
    env.bus.read_ok(HOH_RING_WR, value);
    ring_wr = value[15:0];
  endtask

  virtual task body();
    int first;
    int unsigned released;
    int unsigned seq_start;
    int unsigned drops_start;
    int unsigned wr_start;
    int unsigned seq_next;
    int unsigned queue_drops;
    int unsigned ring_wr;
    int unsigned written_before;
    longint stall_start;
    longint stall_end;
    hoh_record next_record;
    hoh_tb_log::require("record_latency");
    hoh_tb_log::require("queue_stall");
    hoh_tb_log::require("queue_written");
    hoh_tb_log::require("queue_drops");
    hoh_tb_log::require("queue_seq_next");
    hoh_tb_log::require("queue_resume");
    released = 1 + QUEUE_RECORDS + DROPS;

    bring_up();
    seed_planted_cells();
    schedule();
    serve_first_records();

    // a release with the master idle and no release in the 2,000 cycles before it
    first = -1;
    foreach (due[k])
      if (k > 0 && due[k] > env.pins.cb.cycle + 4_000 && due[k] - due[k-1] > 2_000 && k + int'(released) < due.size()) begin
        first = k;
        break;
      end
    if (!hoh_tb_log::check(first >= 0, "queue_stall", "no release left for the stall")) return;
    stall_start = due[first] - 1_000;
    stall_end = due[first + released - 1] + 100;
    if (!hoh_tb_log::check(due[first + released] > stall_end + 8_000, "queue_stall",
                           $sformatf("release in cycle %0d too close to the stall end in %0d", due[first + released],
                                     stall_end)))
      return;
    env.firmware.serve(stall_start);
    env.scoreboard.process();
    void'(hoh_tb_log::check(env.memory.open_burst == null, "queue_stall",
                            $sformatf("cycle %0d: a burst is still open at the stall", env.pins.cb.cycle)));

    // awready low through 36 releases, the 34th and later dropped
    env.memory.aw_ready_percent = 0;
    written_before = env.scoreboard.records.size();
    read_counters(seq_start, drops_start, wr_start);
    hoh_tb_log::note($sformatf("cycle %0d: awready held low, SEQ_NEXT %0d, RING_QUEUE_DROPS %0d, RING_WR %0d, releases %0d to %0d",
                               env.pins.cb.cycle, seq_start, drops_start, wr_start, due[first], due[first + released - 1]));
    for (int k = 0; k < int'(released); k++) begin
      env.firmware.serve(due[first + k] + 50);
      read_counters(seq_next, queue_drops, ring_wr);
      void'(hoh_tb_log::check(seq_next == (seq_start + k + 1) % 65536, "queue_seq_next",
                              $sformatf("release %0d of the stall: SEQ_NEXT %0d, expected %0d", k + 1, seq_next,
                                        (seq_start + k + 1) % 65536)));
      void'(hoh_tb_log::check(queue_drops - drops_start == ((k > int'(QUEUE_RECORDS)) ? k - QUEUE_RECORDS : 0),
                              "queue_drops", $sformatf("release %0d of the stall: RING_QUEUE_DROPS %0d, %0d before",
                                                       k + 1, queue_drops, drops_start)));
      void'(hoh_tb_log::check(ring_wr == wr_start, "queue_stall", $sformatf("RING_WR moved to %0d while stalled", ring_wr)));
    end
    env.firmware.serve(stall_end);
    env.scoreboard.process();
    void'(hoh_tb_log::check(env.scoreboard.records.size() == written_before, "queue_stall", "a burst completed while stalled"));

    // the held record and the queue drain in release order once awready returns
    env.memory.aw_ready_percent = 100;
    stall_end = env.pins.cb.cycle;
    env.firmware.serve(stall_end + 3_000);
    void'(hoh_tb_log::check(env.scoreboard.records.size() - written_before == QUEUE_RECORDS + 1, "queue_written",
                            $sformatf("%0d records written after the stall, %0d expected",
                                      env.scoreboard.records.size() - written_before, QUEUE_RECORDS + 1)));
    for (int k = 0; k <= int'(QUEUE_RECORDS) && written_before + k < env.scoreboard.records.size(); k++) begin
      hoh_record record;
      record = env.scoreboard.records[written_before + k];
      void'(hoh_tb_log::check(record.key() == due_key[due[first + k]] && record.fields.w0.seq_number == (seq_start + k) % 65536,
                              "queue_written", $sformatf("record %0d after the stall: %s, expected model record %s with seq %0d",
                                                         k, record.describe(), due_key[due[first + k]],
                                                         (seq_start + k) % 65536)));
    end
    read_counters(seq_next, queue_drops, ring_wr);
    void'(hoh_tb_log::check(queue_drops - drops_start == DROPS, "queue_drops",
                            $sformatf("RING_QUEUE_DROPS %0d after the stall, %0d before", queue_drops, drops_start)));
    void'(hoh_tb_log::check(seq_next == (seq_start + released) % 65536, "queue_seq_next",
                            $sformatf("SEQ_NEXT %0d after the stall, expected %0d", seq_next, (seq_start + released) % 65536)));

    // the next release goes out at once with the number after the dropped ones
    env.firmware.serve(due[first + released] + 2_000);
    next_record = null;
    foreach (env.scoreboard.records[n])
      if (env.scoreboard.records[n].key() == due_key[due[first + released]]) next_record = env.scoreboard.records[n];
    if (hoh_tb_log::check(next_record != null, "queue_resume",
                          $sformatf("no record for model record %s", due_key[due[first + released]])))
      void'(hoh_tb_log::check(next_record.aw_first_cycle == due[first + released]
                              && next_record.fields.w0.seq_number == (seq_start + released) % 65536, "queue_resume",
                              $sformatf("%s: awvalid in cycle %0d, released in %0d, seq %0d expected", next_record.describe(),
                                        next_record.aw_first_cycle, due[first + released], (seq_start + released) % 65536)));
    hoh_figure("record queue full", $sformatf("%0d released while stalled, %0d written after it, %0d dropped",
                                              released, QUEUE_RECORDS + 1, queue_drops - drops_start),
               "32 queued, the rest dropped and counted", hoh_tb_log::errors == 0);
    stop_run();
    check_unmodelled();
  endtask
endclass

// two cells on each carrier, a sixth of a slot apart
class hoh_scn_pilot_drop extends hoh_scn_spaced;
  function new();
    per_carrier = 2;
    spacing = 160;
  endfunction
endclass

// Entry 0 of each carrier is dropped while the windows of its last reference symbol are in the
// transform, and its pilot table is written and read back at once. The windows of entry 1 follow.

class hoh_test_pilot_drop extends hoh_test_drop_base;
  // Cycles from the nominal tick of the window's last sample to the drop, and from the drop's
  // response to the first table access, for each carrier. At 1.4 MHz the window's job started
  // between 300 and 600 cycles after that tick and its pilots were read about 2,550 cycles after
  // it, so both drops fall while the job is in the transform.
  int drop_after[2] = '{1000, 2000};
  int access_gap[2] = '{0, 2};
  longint dropped_cycle[2];
  longint unsigned dropped_index[2];

  function new(hoh_env env);
    super.new(env);
    void'($value$plusargs("drop_after0=%d", drop_after[0]));
    void'($value$plusargs("drop_after1=%d", drop_after[1]));
  endfunction

  virtual function hoh_scenario make_scenario();
    hoh_scn_pilot_drop scenario;
    scenario = new();
    return scenario;
  endfunction

  // next model record of a cell whose window ends after the given cycle
  function longint unsigned next_window(int c, int unsigned cell_id, longint after);
    longint unsigned best;
    longint best_tick;
    best_tick = -1;
    foreach (env.expected.by_key[key]) begin
      hoh_record record;
      longint tick;
      record = env.expected.by_key[key];
      if (record.fields.w0.carrier != c || record.fields.w0.cell_id != cell_id) continue;
      tick = env.sync[c].grid.index_tick(record.fields.w7.last_index);
      if (tick > after && (best_tick < 0 || tick < best_tick)) begin
        best_tick = tick;
        best = record.fields.w7.last_index;
      end
    end
    return (best_tick < 0) ? 0 : best;
  endfunction

  task drop_and_rewrite(int c);
    hoh_truth_cell planted;
    int unsigned cell_number;
    int unsigned gen;
    int unsigned state;
    int handle;
    int unsigned count;
    int unsigned mismatches;
    logic [31:0] words[$];
    logic [31:0] word;
    logic [31:0] status;
    longint unsigned last_index;
    longint window_tick;
    hoh_axi_resp_e resp;
    cell_number = 8 * c;
    planted = null;
    count = 0;
    foreach (env.truth.cells[n])
      if (env.truth.cells[n].carrier == c) begin
        if (count == 0) planted = env.truth.cells[n];
        count++;
      end
    if (!hoh_tb_log::check(planted != null, "pilot_drop", $sformatf("no entry 0 on carrier %0d", c))) return;
    handle = $fopen($sformatf("%s/pilots_c%0d_id%0d.hex", env.folder, c, planted.cell_id), "r");
    while (handle != 0 && !$feof(handle) && $fscanf(handle, "%h\n", word) == 1) words.push_back(word);
    if (handle != 0) $fclose(handle);
    if (!hoh_tb_log::check(words.size() == HOH_PILOT_WORDS, "pilot_rewrite", "pilot file not read")) return;

    env.firmware.cell_gen(cell_number, gen, state);
    void'(hoh_tb_log::check(state == CELL_TRACK, "pilot_drop", $sformatf("cell %0d in state %0d before the drop", cell_number,
                                                                          state)));
    last_index = next_window(c, planted.cell_id, env.pins.cb.cycle + 2_000);
    if (!hoh_tb_log::check(last_index != 0, "pilot_drop", "no window left to drop the cell in")) return;
    window_tick = env.sync[c].grid.index_tick(last_index);
    dropped_index[c] = last_index;
    env.firmware.serve(window_tick + drop_after[c] - 1);

    // drop, then every word written inverted and read back right after its write
    env.bus.max_delay = 0;
    env.bus.write_ok(env.firmware.cell_reg(cell_number, HOH_CELL_CMD), HOH_CELL_CMD_VALUE(HOH_CMD_DROP, gen));
    dropped_cycle[c] = env.pins.cb.cycle;
    repeat (access_gap[c]) @(env.pins.cb);
    mismatches = 0;
    for (int unsigned n = 0; n < HOH_PILOT_WORDS; n++) begin
      env.bus.write(HOH_PILOT_BASE(cell_number) + 4 * n, ~words[n], resp);
      void'(hoh_tb_log::check(resp == AXI_OKAY, "pilot_rewrite", $sformatf("cell %0d word %0d: write %s", cell_number, n,
                                                                            resp.name())));
      env.bus.read(HOH_PILOT_BASE(cell_number) + 4 * n, word, resp);
      if (!hoh_tb_log::check(resp == AXI_OKAY && word === ~words[n], "pilot_rewrite",
                             $sformatf("cell %0d word %0d: read 0x%08x %s, wrote 0x%08x", cell_number, n, word, resp.name(),
                                       ~words[n])))
        mismatches++;
    end
    env.bus.max_delay = 3;
    env.bus.read_ok(env.firmware.cell_reg(cell_number, HOH_CELL_CMD_STATUS), status);
    void'(hoh_tb_log::check(register_field(status, HOH_CMD_STATUS_RESULT_SHIFT, HOH_CMD_STATUS_RESULT_MASK)
                            == HOH_CMD_RESULT_ACCEPTED
                            && register_field(status, HOH_CMD_STATUS_OP_SHIFT, HOH_CMD_STATUS_OP_MASK) == HOH_CMD_DROP,
                            "pilot_drop", $sformatf("cell %0d: CELL_CMD_STATUS 0x%08x after the drop", cell_number, status)));
    env.firmware.cell_gen(cell_number, gen, state);
    void'(hoh_tb_log::check(state == CELL_FREE, "pilot_drop", $sformatf("cell %0d in state %0d after the drop", cell_number,
                                                                         state)));
    hoh_tb_log::note($sformatf("cell %0d: window ends at tick %0d, drop answered in cycle %0d, %0d words rewritten by cycle %0d, %0d differ",
                               cell_number, window_tick, dropped_cycle[c], HOH_PILOT_WORDS, env.pins.cb.cycle, mismatches));
  endtask

  // records of entry 1 whose last window came after the drop of its carrier's entry 0
  function int unsigned kept_after(int c);
    int unsigned count;
    count = 0;
    foreach (env.scoreboard.records[n]) begin
      hoh_record record;
      record = env.scoreboard.records[n];
      if (record.fields.w0.carrier == c && record.fields.w0.entry == 1
          && env.sync[c].grid.index_tick(record.fields.w7.last_index) > dropped_cycle[c])
        count++;
    end
    return count;
  endfunction

  // no record of a dropped cell released after its drop, and the kept cells write every slot
  function void check_after_drops();
    foreach (env.scoreboard.records[n]) begin
      hoh_record record;
      int c;
      record = env.scoreboard.records[n];
      c = record.fields.w0.carrier;
      if (record.fields.w0.entry == 0)
        void'(hoh_tb_log::check(env.sync[c].grid.index_tick(record.fields.w7.last_index) + hoh_spec_latency(BW_1M4)
                                <= dropped_cycle[c], "pilot_drop_records", {"record of a dropped cell: ", record.describe()}));
    end
    for (int c = 0; c < 2; c++) begin
      int last_slot;
      int unsigned missing;
      last_slot = -1;
      missing = 0;
      foreach (env.scoreboard.records[n]) begin
        hoh_record record;
        record = env.scoreboard.records[n];
        if (record.fields.w0.carrier != c || record.fields.w0.entry != 1) continue;
        if (last_slot >= 0 && (last_slot + 1) % 20 != record.fields.w0.slot) missing++;
        last_slot = record.fields.w0.slot;
      end
      void'(hoh_tb_log::check(missing == 0 && kept_after(c) >= 1, "pilot_kept_records",
                              $sformatf("carrier %0d entry 1: %0d slots missing, %0d records of windows after the drop", c,
                                        missing, kept_after(c))));
    end
  endfunction

  virtual task body();
    longint until_cycle;
    hoh_tb_log::require("record_latency");
    hoh_tb_log::require("model_exact");
    hoh_tb_log::require("model_frame_start");
    hoh_tb_log::require("pilot_drop");
    hoh_tb_log::require("pilot_rewrite");
    hoh_tb_log::require("pilot_drop_records");
    hoh_tb_log::require("pilot_kept_records");
    bring_up();
    seed_planted_cells();
    schedule();
    serve_first_records();
    for (int c = 0; c < 2; c++) drop_and_rewrite(c);

    // a record of each kept cell from windows after the drop
    until_cycle = env.pins.cb.cycle + longint'(bw_slot_samples(BW_1M4)) * bw_cycles_per_sample(BW_1M4)
                  + hoh_spec_latency(BW_1M4);
    while (env.pins.cb.cycle < until_cycle && (kept_after(0) == 0 || kept_after(1) == 0))
      env.firmware.serve(env.pins.cb.cycle + 2_000);
    stop_run();
    check_unmodelled();
    check_after_drops();
  endtask
endclass

function automatic hoh_top_test hoh_make_drop_test(string name, hoh_env env);
  hoh_test_queue_full queue;
  hoh_test_pilot_drop pilot;
  if (name == "top_record_queue_full") begin
    queue = new(env);
    return queue;
  end
  if (name == "top_pilot_drop") begin
    pilot = new(env);
    return pilot;
  end
  return null;
endfunction
