typedef enum {
  ALIGNED_NONE,
  ALIGNED_SECTORS,
  ALIGNED_PAIR,
  ALIGNED_SITES
} hoh_aligned_case_e;

function automatic int unsigned hoh_aligned_cells(hoh_aligned_case_e kind);
  case (kind)
    ALIGNED_NONE:    return 0;
    ALIGNED_SECTORS: return 3;
    ALIGNED_PAIR:    return 2;
    default:         return 6;
  endcase
endfunction

// One case per carrier, every cell on a single path:
// - sectors: three sectors of one site, one N1, roots 25, 29 and 34, one timing, offset and power
// - pair: a strong cell and a cell 9 dB weaker on another root at the same timing
// - sites: two such sites 3 dB apart, the weaker site 12 search samples later
class hoh_scn_aligned extends hoh_scenario;
  hoh_aligned_case_e kind[2];
  hoh_bw_e carrier_bw[2];
  bit carrier_tdd[2];
  bit carrier_extended[2];
  int unsigned run_frames = 6;

  int unsigned count0;
  int unsigned count1;
  hoh_bw_e chosen_bw0;
  hoh_bw_e chosen_bw1;
  bit chosen_tdd0;
  bit chosen_tdd1;
  bit chosen_extended0;
  bit chosen_extended1;

  constraint c_aligned { bw0 == chosen_bw0; bw1 == chosen_bw1; tdd0 == chosen_tdd0; tdd1 == chosen_tdd1;
                         extended_cp0 == chosen_extended0; extended_cp1 == chosen_extended1; tdd_config0 == 1;
                         tdd_config1 == 1; cells0 == count0; cells1 == count1; snr_db == 10; gap_bursts == 0;
                         overflow_bursts == 0; }
  constraint c_frames { frames == run_frames; }
  constraint c_wrap { near_wrap == 0; }

  function void pre_randomize();
    count0 = hoh_aligned_cells(kind[0]);
    count1 = hoh_aligned_cells(kind[1]);
    chosen_bw0 = carrier_bw[0];
    chosen_bw1 = carrier_bw[1];
    chosen_tdd0 = carrier_tdd[0];
    chosen_tdd1 = carrier_tdd[1];
    chosen_extended0 = carrier_extended[0];
    chosen_extended1 = carrier_extended[1];
  endfunction

  function void site(int c, int first, int unsigned group, int power_db, int unsigned timing_q8, int freq_q8);
    for (int n = 0; n < 3; n++) begin
      cells[c][first + n].cell_id = 3 * group + n;
      cells[c][first + n].timing_q8 = timing_q8;
      cells[c][first + n].freq_q8 = freq_q8;
      cells[c][first + n].power_db = power_db;
    end
  endfunction

  function void post_randomize();
    super.post_randomize();
    for (int c = 0; c < 2; c++) begin
      int unsigned group;
      int unsigned other_group;
      int unsigned step_q8;
      if (cells[c].size() == 0) continue;
      // Records are compared with the model's of the same last_index, which follows from the
      // integer frame start. A planted fraction of one half keeps a confirmed frame start within
      // half a sample on the model's slot boundaries.
      for (int n = 0; n < cells[c].size(); n++) begin
        cells[c][n].paths = PATHS_SINGLE;
        cells[c][n].timing_q8 = (cells[c][n].timing_q8 & ~32'hff) | 32'h80;
      end
      group = cells[c][0].cell_id / 3;
      other_group = (group + 1 + cells[c][1].cell_id % 160) % 168;
      step_q8 = 12 * bw_fft_points(bw(c)) / 128 * 256;
      case (kind[c])
        ALIGNED_SECTORS: site(c, 0, group, 0, cells[c][0].timing_q8, cells[c][0].freq_q8);

        // Roots 25 and 34 correlate at -8.3 dB at lag 0, enough to cancel a cell 9 dB down on its own,
        // so the pair takes root 29 and one of the others.
        ALIGNED_PAIR: begin
          cells[c][0].power_db = 0;
          cells[c][1].power_db = -9;
          cells[c][1].cell_id = 3 * other_group + ((cells[c][0].cell_id % 3 == 1) ? 2 : 1);
          cells[c][1].timing_q8 = cells[c][0].timing_q8;
        end

        ALIGNED_SITES: begin
          site(c, 0, group, 0, cells[c][0].timing_q8, cells[c][0].freq_q8);
          site(c, 3, other_group, -3, (cells[c][0].timing_q8 + step_q8) % (frame_samples(c) * 256), cells[c][3].freq_q8);
        end
      endcase

      // The record RMS counts the silent uplink subframes, so a TDD carrier at the usual backoff
      // clips its downlink, and the overflow flags spoil the search windows of the PSS.
      backoff_db[c] = ((c == 0) ? tdd0 : tdd1) ? 16 : 12;
    end
  endfunction
endclass

// Cold search on both carriers with every search and confirmation register at its reset value.
// PENDING entries are answered at once, and the run ends when every planted cell has a measured
// record that the model also gives, or at the limit that the reset settings allow.
class hoh_test_aligned extends hoh_top_test_search;
  hoh_aligned_case_e kind[2];
  hoh_bw_e carrier_bw[2];
  bit carrier_tdd[2];
  bit carrier_extended[2];
  int unsigned half_frames;
  int unsigned confirm_max;
  int unsigned limit_ms;
  longint search_start;
  longint held_cycle[string];

  function new(hoh_env env, hoh_aligned_case_e kind0, hoh_bw_e bw0, bit tdd0, bit extended0, hoh_aligned_case_e kind1,
               hoh_bw_e bw1, bit tdd1, bit extended1);
    int unsigned lists;
    super.new(env);
    carriers_started = (kind1 == ALIGNED_NONE) ? 1 : 2;
    kind = '{kind0, kind1};
    carrier_bw = '{bw0, bw1};
    carrier_tdd = '{tdd0, tdd1};
    carrier_extended = '{extended0, extended1};
    half_frames = (HOH_SEARCH_CFG_RESET >> HOH_SEARCH_CFG_HALF_FRAMES_SHIFT) & HOH_SEARCH_CFG_HALF_FRAMES_MASK;
    confirm_max = (HOH_CONFIRM_CFG_RESET >> HOH_CONFIRM_CFG_MAX_SHIFT) & HOH_CONFIRM_CFG_MAX_MASK;

    // Each list starts at most CONFIRM_MAX confirmations, so the last cell of a carrier comes from
    // list ceil(cells / CONFIRM_MAX). Its confirmation gets three PSS occurrences (CP average, SSS
    // windows, and one occurrence lost to the other carrier), then 6 ms for a measured record,
    // because a TDD cell found by search is measured in subframes 0 and 5 only.
    lists = 1;
    for (int c = 0; c < 2; c++)
      if ((hoh_aligned_cells(kind[c]) + confirm_max - 1) / confirm_max > lists)
        lists = (hoh_aligned_cells(kind[c]) + confirm_max - 1) / confirm_max;
    limit_ms = (lists * half_frames + 3) * 5 + 6;
    frames = (limit_ms + 9) / 10;
  endfunction

  virtual function void configure();
    env.firmware.search_half_frames = half_frames;
    env.scoreboard.check_model_loops = 1'b0;
  endfunction

  virtual function hoh_scenario make_scenario();
    hoh_scn_aligned scenario;
    scenario = new();
    scenario.kind = kind;
    scenario.carrier_bw = carrier_bw;
    scenario.carrier_tdd = carrier_tdd;
    scenario.carrier_extended = carrier_extended;
    scenario.run_frames = frames;
    return scenario;
  endfunction

  function int unsigned modelled_measured(hoh_truth_cell planted);
    int unsigned count;
    count = 0;
    foreach (env.scoreboard.records[n]) begin
      hoh_record record;
      record = env.scoreboard.records[n];
      if (record.fields.w0.carrier != planted.carrier || record.fields.w0.cell_id != planted.cell_id) continue;
      if (!record.flag(REC_FLAG_NO_MEAS) && env.expected.by_key.exists(record.key())) count++;
    end
    return count;
  endfunction

  function bit all_shown();
    foreach (env.truth.cells[n]) if (modelled_measured(env.truth.cells[n]) == 0) return 1'b0;
    return 1'b1;
  endfunction

  function string key(hoh_truth_cell planted);
    return $sformatf("%0d/%0d", planted.carrier, planted.cell_id);
  endfunction

  function string since_start(string cell_key);
    if (!held_cycle.exists(cell_key)) return "never";
    return $sformatf("%.1f ms", real'(held_cycle[cell_key] - search_start) / 337_920.0);
  endfunction

  // entries polled every 20,000 cycles, each identity dated when an entry first holds it
  task watch(longint limit);
    int unsigned holders[string];
    while (env.pins.cb.cycle < limit && !all_shown()) begin
      env.firmware.serve(env.pins.cb.cycle + 20_000);
      check_entries(holders);
      foreach (holders[cell_key])
        if (!held_cycle.exists(cell_key)) begin
          held_cycle[cell_key] = env.pins.cb.cycle;
          hoh_tb_log::note($sformatf("cycle %0d: identity %s held, %s after the search started", env.pins.cb.cycle,
                                     cell_key, since_start(cell_key)));
        end
    end
  endtask

  function real first_timing_error(hoh_truth_cell planted);
    foreach (env.scoreboard.records[n]) begin
      hoh_record record;
      record = env.scoreboard.records[n];
      if (record.fields.w0.carrier == planted.carrier && record.fields.w0.cell_id == planted.cell_id
          && !record.flag(REC_FLAG_NO_MEAS))
        return env.scoreboard.timing_error(record, planted);
    end
    return 0.0;
  endfunction

  function string case_name(int c);
    string duplex;
    duplex = $sformatf("%s, %s prefix %s", hoh_bw_name(carrier_bw[c]), carrier_extended[c] ? "extended" : "normal",
                       carrier_tdd[c] ? "TDD" : "FDD");
    case (kind[c])
      ALIGNED_SECTORS: return {"three aligned sectors, ", duplex};
      ALIGNED_PAIR:    return {"strong cell and a cell 9 dB weaker on another root, same timing, ", duplex};
      default:         return {"two aligned sites of three sectors 3 dB apart, ", duplex};
    endcase
  endfunction

  virtual task body();
    hoh_tb_log::require("record_latency");
    hoh_tb_log::require("truth_identity");
    hoh_tb_log::require("truth_frame_type");
    hoh_tb_log::require("search_identity");
    hoh_tb_log::require("aligned_confirmed");
    start_searching();
    search_start = env.pins.cb.cycle;
    hoh_tb_log::note($sformatf("%0d half-frames a search cycle, %0d confirmations a list, limit %0d ms", half_frames,
                               confirm_max, limit_ms));
    watch(search_start + longint'(limit_ms) * 337_920);
    note_confirmations();
    stop_run();

    foreach (env.truth.cells[n]) begin
      hoh_truth_cell planted;
      int unsigned checked;
      planted = env.truth.cells[n];
      checked = modelled_measured(planted);
      void'(hoh_tb_log::check(held_cycle.exists(key(planted)) && checked > 0, "aligned_confirmed",
                              $sformatf("carrier %0d identity %0d (%0.0f dB): held %s, %0d measured records beside the model",
                                        planted.carrier, planted.cell_id, planted.power_db, since_start(key(planted)),
                                        checked)));
      hoh_tb_log::note($sformatf("carrier %0d identity %0d: held %s, %0d records, %0d measured beside the model, first measured frame start %.2f sample from the planted",
                                 planted.carrier, planted.cell_id, since_start(key(planted)),
                                 cell_records(planted.carrier, planted.cell_id), checked, first_timing_error(planted)));
    end

    for (int c = 0; c < int'(carriers_started); c++) begin
      int unsigned found;
      int unsigned planted_count;
      string times;
      found = 0;
      planted_count = 0;
      times = "";
      foreach (env.truth.cells[n]) begin
        if (env.truth.cells[n].carrier != c) continue;
        planted_count++;
        if (held_cycle.exists(key(env.truth.cells[n])) && modelled_measured(env.truth.cells[n]) > 0) found++;
        times = {times, (times.len() > 0) ? ", " : "", since_start(key(env.truth.cells[n]))};
      end
      hoh_figure(case_name(c), $sformatf("%0d of %0d confirmed and tracked, entries held at %s", found, planted_count, times),
                 "every cell with its identity, prefix and duplex, no wrong or second entry",
                 found == planted_count && !hoh_tb_log::failures.exists("search_identity")
                 && !hoh_tb_log::failures.exists("search_one_entry") && !hoh_tb_log::failures.exists("truth_identity")
                 && !hoh_tb_log::failures.exists("truth_frame_type") && !hoh_tb_log::failures.exists("record_one_entry"));
    end
  endtask
endclass

function automatic hoh_top_test hoh_make_aligned_test(string name, hoh_env env);
  hoh_test_aligned aligned;
  case (name)
    "top_aligned_20m": aligned = new(env, ALIGNED_SECTORS, BW_20M, 1'b1, 1'b1, ALIGNED_NONE, BW_20M, 1'b0, 1'b0);
    "top_aligned_1m4": aligned = new(env, ALIGNED_SECTORS, BW_1M4, 1'b1, 1'b0, ALIGNED_NONE, BW_1M4, 1'b0, 1'b0);
    "top_aligned_pairs": aligned = new(env, ALIGNED_PAIR, BW_15M, 1'b0, 1'b0, ALIGNED_PAIR, BW_1M4, 1'b0, 1'b1);
    "top_aligned_sites": aligned = new(env, ALIGNED_SITES, BW_20M, 1'b1, 1'b0, ALIGNED_SITES, BW_5M, 1'b0, 1'b1);
    default: aligned = null;
  endcase
  return aligned;
endfunction
