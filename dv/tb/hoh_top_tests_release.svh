// Four FDD cells on one frame start on each carrier, with every sample a gap, so that the records
// of a slot fall due in one cycle and carry NO_MEAS. Sample 0 of each stream is sent as an
// overflow beat, which starts the carrier without a valid sample.
class hoh_scn_release extends hoh_scenario;
  hoh_bw_e bw_first = BW_20M;
  hoh_bw_e bw_second = BW_1M4;
  int unsigned lead = 300;

  constraint c_release { bw0 == bw_first; cells0 == 4; tdd0 == 0; tdd1 == 0; extended_cp0 == 0; extended_cp1 == 0;
                         carriers == 2 -> (bw1 == bw_second && cells1 == 4); gap_bursts == 0; overflow_bursts == 0; }
  constraint c_frames { frames == 1; }
  constraint c_wrap { near_wrap == 0; }

  function void post_randomize();
    hoh_fault_span_t span;
    super.post_randomize();
    for (int c = 0; c < 2; c++) begin
      for (int n = 0; n < cells[c].size(); n++) begin
        cells[c][n].timing_q8 = lead * 256;
        cells[c][n].freq_q8 = 0;
        cells[c][n].paths = PATHS_SINGLE;
        cells[c][n].power_db = 0;
      end
      for (int antenna = 0; antenna < 2; antenna++) begin
        span.antenna = antenna;
        span.offset = 0;
        span.count = 1;
        overflow_list[c].push_back(span);
        span.offset = 1;
        span.count = length(c) - 1;
        gap_list[c].push_back(span);
      end
    end
  endfunction
endclass

// a record left in a group, with the cycle it falls due and the cycle of its place
typedef struct {
  string key;
  int c;
  int unsigned entry;
  longint due;
  longint release_cycle;
} hoh_release_due_t;

// In each of the first slots that every cell tracks, the lowest entry left in the group is dropped
// halfway between the tick of the slot's last_index and the release of its records. The records
// left must go out in the release cycle and the ones after it, in order of carrier and entry, and
// every awvalid is checked to the cycle: in the release cycle of a record when no burst is
// outstanding, else 4 cycles after the previous B handshake (control manual, Latencies).
class hoh_test_release_drop extends hoh_top_test_sized;
  int unsigned dropped_slots = 2;
  longint unsigned group_last[2][$];
  longint drop_cycle[int unsigned];
  hoh_release_due_t due[$];

  function new(hoh_env env);
    super.new(env);
  endfunction

  virtual function hoh_scenario make_scenario();
    hoh_scn_release scenario;
    scenario = new();
    if (env.receiver) scenario.bw_first = BW_10M;
    return scenario;
  endfunction

  function longint nominal_release(int c, longint unsigned last_index);
    return env.sync[c].grid.index_tick(last_index) + hoh_spec_latency(env.sync[c].grid.bw);
  endfunction

  function hoh_truth_cell planted(int c, int unsigned entry);
    int unsigned count;
    count = 0;
    foreach (env.truth.cells[n])
      if (env.truth.cells[n].carrier == c) begin
        if (count == entry) return env.truth.cells[n];
        count++;
      end
    return null;
  endfunction

  function hoh_record model(int c, int unsigned entry, longint unsigned last_index);
    hoh_truth_cell seeded;
    string key;
    seeded = planted(c, entry);
    if (seeded == null) return null;
    key = $sformatf("%0d/%0d/%0d", c, seeded.cell_id, last_index);
    return env.expected.by_key.exists(key) ? env.expected.by_key[key] : null;
  endfunction

  // slots whose last reference window ends after every cell is in TRACK, from the model's entry 0
  function void pick_groups(int c, longint after);
    hoh_record first;
    longint unsigned slot_samples;
    first = null;
    foreach (env.expected.by_key[key]) begin
      hoh_record record;
      record = env.expected.by_key[key];
      if (record.fields.w0.carrier != c || record.fields.w0.entry != 0) continue;
      if (env.sync[c].grid.index_tick(record.fields.w7.last_index) <= after) continue;
      if (first == null || hoh_signed48(record.fields.w7.last_index - first.fields.w7.last_index) < 0) first = record;
    end
    if (!hoh_tb_log::check(first != null, "release_case", $sformatf("carrier %0d: no model slot after cycle %0d", c, after)))
      return;
    slot_samples = bw_slot_samples(hoh_bw_e'(first.fields.w0.bw));
    for (int k = 0; k < int'(dropped_slots); k++) begin
      longint unsigned last_index;
      last_index = (first.fields.w7.last_index + k * slot_samples) & INDEX_MASK;
      group_last[c].push_back(last_index);
      for (int unsigned entry = 0; entry < 4; entry++)
        void'(hoh_tb_log::check(model(c, entry, last_index) != null, "release_case",
                                $sformatf("carrier %0d entry %0d: no model record with last_index %0d", c, entry,
                                          last_index)));
      hoh_tb_log::note($sformatf("carrier %0d: group of slot %0d, last_index %0d at tick %0d, due in cycle %0d", c,
                                 (first.fields.w0.slot + k) % 20, last_index, env.sync[c].grid.index_tick(last_index),
                                 nominal_release(c, last_index)));
    end
  endfunction

  task drop(int c, int unsigned entry);
    int unsigned cell_number;
    int unsigned gen;
    int unsigned state;
    int unsigned result;
    int unsigned reason;
    cell_number = 8 * c + entry;
    env.firmware.cell_gen(cell_number, gen, state);
    void'(hoh_tb_log::check(state == CELL_TRACK, "release_drop",
                            $sformatf("cell %0d in state %0d before its drop", cell_number, state)));
    env.firmware.command(cell_number, HOH_CMD_DROP, gen, result, reason);
    drop_cycle[cell_number] = env.pins.cb.cycle;
    void'(hoh_tb_log::check(result == HOH_CMD_RESULT_ACCEPTED, "release_drop",
                            $sformatf("cell %0d: drop result %0d reason %0d", cell_number, result, reason)));
    hoh_tb_log::note($sformatf("cell %0d dropped by cycle %0d", cell_number, drop_cycle[cell_number]));
  endtask

  // drops in cycle order over both carriers
  task drop_groups();
    for (int k = 0; k < int'(dropped_slots); k++) begin
      int order[$];
      for (int c = 0; c < int'(started_carriers()); c++) if (group_last[c].size() > k) order.push_back(c);
      order.sort(c) with (env.sync[c].grid.index_tick(group_last[c][k]));
      foreach (order[n]) begin
        env.firmware.serve(env.sync[order[n]].grid.index_tick(group_last[order[n]][k])
                           + hoh_spec_latency(env.sync[order[n]].grid.bw) / 2);
        drop(order[n], k);
      end
    end
  endtask

  // release cycles of the records left, each group in order of carrier and entry
  function void plan_releases();
    due.delete();
    for (int c = 0; c < int'(started_carriers()); c++)
      for (int k = 0; k < group_last[c].size(); k++)
        for (int unsigned entry = 0; entry < 4; entry++) begin
          hoh_release_due_t item;
          hoh_record record;
          record = model(c, entry, group_last[c][k]);
          if (record == null) continue;
          item.key = record.key();
          item.c = c;
          item.entry = entry;
          item.due = nominal_release(c, group_last[c][k]);
          if (drop_cycle.exists(8 * c + entry) && drop_cycle[8 * c + entry] < item.due) continue;
          due.push_back(item);
        end
    due.sort(item) with ({item.due, 64'(8 * item.c + item.entry)});
    foreach (due[n]) due[n].release_cycle = (n > 0 && due[n].due <= due[n-1].release_cycle) ? due[n-1].release_cycle + 1
                                                                                          : due[n].due;
  endfunction

  function void check_releases();
    int first;
    int count;
    if (!hoh_tb_log::check(due.size() > 0, "release_order", "no record left to release")) return;
    first = -1;
    foreach (env.scoreboard.records[n])
      if (first < 0 && env.scoreboard.records[n].aw_first_cycle >= due[0].due) first = n;
    count = (first < 0) ? 0 : env.scoreboard.records.size() - first;
    void'(hoh_tb_log::check(count == due.size(), "release_order",
                            $sformatf("%0d records written from cycle %0d, %0d expected", count, due[0].due, due.size())));
    for (int n = 0; n < due.size() && n < count; n++) begin
      hoh_record record;
      longint previous_b;
      longint expected_cycle;
      record = env.scoreboard.records[first + n];
      if (!hoh_tb_log::check(record.key() == due[n].key, "release_order",
                             $sformatf("record %0d of the groups: %s, expected carrier %0d entry %0d (%s)", n,
                                       record.describe(), due[n].c, due[n].entry, due[n].key)))
        continue;
      previous_b = (first + n > 0) ? env.scoreboard.records[first + n - 1].b_cycle : -1000;
      expected_cycle = (previous_b + 4 > due[n].release_cycle) ? previous_b + 4 : due[n].release_cycle;
      void'(hoh_tb_log::check(record.aw_first_cycle == expected_cycle, "release_cycle",
                              $sformatf("%s: awvalid in cycle %0d, expected %0d (due %0d, released %0d, previous B %0d)",
                                        record.describe(), record.aw_first_cycle, expected_cycle, due[n].due,
                                        due[n].release_cycle, previous_b)));
      hoh_tb_log::note($sformatf("carrier %0d entry %0d slot %0d: due %0d, awvalid %0d, B %0d", due[n].c, due[n].entry,
                                 record.fields.w0.slot, due[n].due, record.aw_first_cycle, record.b_cycle));
    end
  endfunction

  // The drivers count every gap of a file without beats as soon as they start, so the gap counters
  // are held to the sample periods closed by the stop instead.
  task stop_gaps_only();
    longint stopped;
    env.firmware.set_ctrl(2'b00, 2'b00);
    stopped = env.pins.cb.cycle;
    env.firmware.serve(stopped + 20_000);
    for (int c = 0; c < int'(started_carriers()); c++) begin
      longint closed;
      closed = env.sync[c].grid.sample_at(stopped);
      for (int a = 0; a < 2; a++) begin
        logic [31:0] gaps;
        logic [31:0] overflows;
        env.bus.read_ok(env.firmware.carrier_reg(c, HOH_STREAM_GAPS(a)), gaps);
        env.bus.read_ok(env.firmware.carrier_reg(c, HOH_STREAM_OVERFLOWS(a)), overflows);
        void'(hoh_tb_log::check(longint'(gaps) <= closed && longint'(gaps) + 3 >= closed && overflows == 1,
                                "release_streams", $sformatf("stream %0d: %0d gaps and %0d overflows, %0d periods closed",
                                                             2 * c + a, gaps, overflows, closed)));
      end
    end
    env.firmware.check_drops();
  endtask

  virtual function int unsigned started_carriers();
    return env.receiver ? 1 : 2;
  endfunction

  virtual task body();
    longint tracked;
    hoh_tb_log::require("record_latency");
    hoh_tb_log::require("release_case");
    hoh_tb_log::require("release_drop");
    hoh_tb_log::require("release_order");
    hoh_tb_log::require("release_cycle");
    hoh_tb_log::require("release_streams");
    bring_up();
    seed_planted_cells();
    tracked = env.pins.cb.cycle;
    for (int c = 0; c < int'(started_carriers()); c++) pick_groups(c, tracked + 2_000);
    drop_groups();
    plan_releases();
    if (due.size() > 0) env.firmware.serve(due[due.size() - 1].release_cycle + 2_000);
    stop_gaps_only();
    check_unmodelled();
    check_releases();
  endtask
endclass

function automatic hoh_top_test hoh_make_release_test(string name, hoh_env env);
  hoh_test_release_drop release_drop;
  if (name == "top_release_drop" || name == "top_rx_release_drop") begin
    release_drop = new(env);
    return release_drop;
  end
  return null;
endfunction
