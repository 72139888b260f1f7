// record latency table of the interface manual, kept apart from the design's package
function automatic longint hoh_spec_latency(hoh_bw_e bw);
  case (bw)
    BW_1M4:  return 54_272;
    BW_3M:   return 55_296;
    BW_5M:   return 57_856;
    BW_10M:  return 62_976;
    BW_15M:  return 74_240;
    default: return 82_432;
  endcase
endfunction

function automatic string hoh_bw_name(hoh_bw_e bw);
  case (bw)
    BW_1M4:  return "1.4 MHz";
    BW_3M:   return "3 MHz";
    BW_5M:   return "5 MHz";
    BW_10M:  return "10 MHz";
    BW_15M:  return "15 MHz";
    default: return "20 MHz";
  endcase
endfunction

// One line of the measurement summary. make measure collects these lines from every log.
function automatic void hoh_figure(string name, string value, string requirement, bit met);
  $display("FIGURE %s | %s | %s | %s", name, value, requirement, met ? "met" : "NOT MET");
endfunction

// One line per target figure. make measure prints these lines from every log.
function automatic void hoh_target_figure(string name, string value, string requirement);
  $display("FIGURE %s: %s (requirement %s)", name, value, requirement);
endfunction

localparam int unsigned FALSE_CELLS_ALLOWED = 1;
localparam int unsigned FALSE_CELL_RUNS = 8;
// 20 ms at 337.92 MHz
localparam longint NOISE_RUN_CYCLES = 6_758_400;

function automatic longint hoh_signed48(longint unsigned value);
  longint unsigned wrapped;
  wrapped = value & INDEX_MASK;
  return (wrapped >= (64'd1 << (INDEX_W - 1))) ? longint'(wrapped) - longint'(INDEX_MASK) - 1 : longint'(wrapped);
endfunction

// FDD cells whose first frame starts in the first two slots of the waveform, so that short runs
// still see every cell
function automatic void hoh_early_cells(hoh_scenario scenario);
  for (int c = 0; c < 2; c++)
    for (int n = 0; n < scenario.cells[c].size(); n++)
      scenario.cells[c][n].timing_q8 = scenario.cells[c][n].timing_q8 % (2 * bw_slot_samples(scenario.bw(c)) * 256);
endfunction

// Runs sized by plusargs: +frames is the waveform length in radio frames and +slots, when given,
// stops the run once every planted cell has that many records in the ring.
class hoh_top_test_sized extends hoh_top_test;
  int unsigned frames = 1;
  int unsigned slots = 0;
  int unsigned extra_gaps = 0;

  function new(hoh_env env);
    super.new(env);
    if (!$value$plusargs("frames=%d", frames)) frames = 1;
    if (!$value$plusargs("slots=%d", slots)) slots = 0;
  endfunction

  function int unsigned cell_records(int c, int unsigned cell_id);
    int unsigned count;
    count = 0;
    foreach (env.scoreboard.records[n])
      if (env.scoreboard.records[n].fields.w0.carrier == c && env.scoreboard.records[n].fields.w0.cell_id == cell_id) count++;
    return count;
  endfunction

  virtual function bit records_done();
    foreach (env.truth.cells[n])
      if (cell_records(env.truth.cells[n].carrier, env.truth.cells[n].cell_id) < slots) return 1'b0;
    return 1'b1;
  endfunction

  // Interrupt service until the records are in or the waveform has run out. Records that stop
  // for four slots while some are still due end the run early, so that its records are kept.
  task serve_slots();
    longint limit;
    longint last_change;
    int unsigned last_count;
    limit = env.pins.cb.cycle + env.run_cycles();
    last_change = env.pins.cb.cycle;
    last_count = 0;
    while (env.pins.cb.cycle < limit && (slots == 0 || !records_done())) begin
      env.firmware.serve(env.pins.cb.cycle + 20_000);
      if (env.pins.cb.cycle % 500_000 < 20_000)
        hoh_tb_log::note($sformatf("cycle %0d: %0d records", env.pins.cb.cycle, env.scoreboard.records.size()));
      if (env.scoreboard.records.size() != last_count) begin
        last_count = env.scoreboard.records.size();
        last_change = env.pins.cb.cycle;
      end
      if (slots > 0 && last_count > 0 && env.pins.cb.cycle - last_change > 4 * 168_960) begin
        hoh_tb_log::fail("records_flow", $sformatf("no record since cycle %0d, %0d records in all", last_change, last_count));
        break;
      end
    end
  endtask

  // A run stopped early has no gaps after the end of its files. Released records still in the
  // queue are written before the drop counters are compared with the sequence numbers.
  task stop_run();
    longint stopped;
    env.firmware.set_ctrl(2'b00, 2'b00);
    stopped = env.pins.cb.cycle;
    env.firmware.serve(stopped + 20_000);
    for (int c = 0; c < int'(env.carriers); c++) begin
      longint after_end;
      after_end = 2 + extra_gaps;
      if (env.sync[c].grid != null && stopped > env.sync[c].grid.tick(env.files[2 * c].size()))
        after_end += (stopped - env.sync[c].grid.tick(env.files[2 * c].size()))
                     / (bw_cycles_per_sample(env.scenario.bw(c)) - ((env.scenario.bw(c) == BW_15M) ? 1 : 0));
      env.firmware.check_stream_counters(c, '{env.drivers[2 * c], env.drivers[2 * c + 1]}, after_end);
    end
    env.firmware.check_drops();
    hoh_tb_log::note($sformatf("carriers stopped in cycle %0d", stopped));
  endtask

  // The model tracks a seeded cell from the frame start of the seed, and the interface manual does
  // not say which slot a seeded cell reports first. A record outside the model is accepted only
  // before that frame start and without a measurement.
  function void check_unmodelled();
    foreach (env.scoreboard.records[n]) begin
      hoh_record record;
      hoh_truth_cell planted;
      record = env.scoreboard.records[n];
      if (env.scoreboard.model_record(record) != null) continue;
      planted = env.truth.find(record.fields.w0.carrier, record.fields.w0.cell_id);
      void'(hoh_tb_log::check(planted != null && record.flag(REC_FLAG_NO_MEAS)
                              && hoh_signed48(record.fields.w7.last_index - planted.first_index) < 0, "model_exact",
                              {"record outside the model's slots: ", record.describe()}));
    end
  endfunction

  // Release of every record against the latency table of the interface manual. A record released
  // while the previous burst was outstanding waited in the queue and is not timed exactly.
  function void check_spec_latency(output int unsigned exact[6], output int unsigned records[6]);
    longint previous_b;
    previous_b = -1;
    foreach (exact[b]) begin
      exact[b] = 0;
      records[b] = 0;
    end
    foreach (env.scoreboard.records[n]) begin
      hoh_record record;
      hoh_tick_grid grid;
      longint release_cycle;
      longint expected_cycle;
      int b;
      record = env.scoreboard.records[n];
      grid = env.sync[record.fields.w0.carrier].grid;
      b = int'(record.fields.w0.bw);
      if (grid == null || b > 5) continue;
      records[b]++;
      release_cycle = grid.index_tick(record.fields.w7.last_index) + hoh_spec_latency(hoh_bw_e'(b));
      void'(hoh_tb_log::check(record.aw_first_cycle >= release_cycle, "spec_latency",
                              $sformatf("%s: awvalid in cycle %0d, %0d cycles before its release", record.describe(),
                                        record.aw_first_cycle, release_cycle - record.aw_first_cycle)));
      if (previous_b < release_cycle) begin
        expected_cycle = (previous_b >= 0 && previous_b + 4 > release_cycle) ? previous_b + 4 : release_cycle;
        if (hoh_tb_log::check(record.aw_first_cycle == expected_cycle, "spec_latency",
                              $sformatf("%s: awvalid in cycle %0d, %0d expected", record.describe(),
                                        record.aw_first_cycle, expected_cycle)))
          exact[b]++;
      end
      previous_b = record.b_cycle;
    end
  endfunction
endclass
