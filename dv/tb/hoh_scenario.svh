typedef struct {
  int antenna;
  int offset;
  int count;
} hoh_fault_span_t;

typedef enum {
  PATHS_SINGLE,
  PATHS_THREE
} hoh_paths_e;

class hoh_cell_spec;
  rand int unsigned cell_id;
  rand int unsigned timing_q8;
  rand int freq_q8;
  rand int power_db;
  rand hoh_paths_e paths;
  rand int unsigned spread;
  bit extended_cp;
  bit tdd;
  int unsigned tdd_config;
  bit serving;
  int entry;
  int unsigned frame_samples;
  int unsigned layers = 2;
  int unsigned data_order = 16;

  constraint c_id { cell_id <= 503; }
  constraint c_timing { timing_q8 < frame_samples * 256; }
  constraint c_freq { freq_q8 inside {[-563:563]}; }
  constraint c_power { power_db inside {[-9:0]}; }
  constraint c_paths { paths dist {PATHS_SINGLE := 3, PATHS_THREE := 1}; }
  constraint c_spread { spread inside {[2:12]}; }

  // taps as [delay in samples, gain in dB], the first path 3 dB below the strongest
  virtual function string taps_json();
    if (paths == PATHS_SINGLE) return "[[0.0, 0.0]]";
    return $sformatf("[[0.0, -3.0], [%0d.0, 0.0], [%0d.0, -6.0]]", spread, 2 * spread);
  endfunction

  function string json();
    return $sformatf({"{\"cell_id\": %0d, \"timing\": %.8f, \"freq_offset\": %.8f, \"power_db\": %0d.0, ",
                      "\"taps\": %s, \"extended_cp\": %s, \"tdd\": %s, \"tdd_config\": %0d, \"serving\": %s, ",
                      "\"layers\": %0d, \"data_order\": %0d}"},
                     cell_id, real'(timing_q8) / 256.0, real'(freq_q8) / 256.0, power_db, taps_json(),
                     extended_cp ? "true" : "false", tdd ? "true" : "false", tdd_config,
                     serving ? "true" : "false", layers, data_order);
  endfunction
endclass

// The generator makes the waveform from the JSON written here, so the pass that reads the waveform
// must draw the same scenario.
class hoh_scenario;
  int unsigned carriers = 2;
  int unsigned max_cells = 8;
  int unsigned seed = 1;
  string sss_mode = "random";

  rand hoh_bw_e bw0;
  rand hoh_bw_e bw1;
  rand bit extended_cp0;
  rand bit extended_cp1;
  rand bit tdd0;
  rand bit tdd1;
  rand int unsigned tdd_config0;
  rand int unsigned tdd_config1;
  rand int unsigned cells0;
  rand int unsigned cells1;
  rand int snr_db;
  rand int unsigned frames;
  rand bit near_wrap;
  rand int unsigned gap_bursts;
  rand int unsigned overflow_bursts;
  rand hoh_jitter_e jitter;

  longint unsigned preload[2];
  // RMS of the whole record below full scale, dB
  int unsigned backoff_db[2] = '{12, 12};
  // a carrier's SNR below snr_db, dB
  int unsigned snr_below_db[2] = '{0, 0};
  hoh_cell_spec cells[2][$];
  hoh_fault_span_t gap_list[2][$];
  hoh_fault_span_t overflow_list[2][$];

  constraint c_carriers { carriers == 1 -> (cells1 == 0 && bw1 == bw0); }
  constraint c_cells { cells0 inside {[0:8]}; cells1 inside {[0:8]}; cells0 <= max_cells; cells1 <= max_cells; }
  constraint c_tdd { tdd_config0 <= 6; tdd_config1 <= 6; }
  constraint c_snr { snr_db inside {[0:30]}; }
  constraint c_frames { frames inside {[2:4]}; }
  constraint c_faults { gap_bursts <= 2; overflow_bursts <= 2; }
  constraint c_wrap { near_wrap dist {0 := 7, 1 := 1}; }

  function hoh_bw_e bw(int c);
    return (c == 0) ? bw0 : bw1;
  endfunction

  function int unsigned frame_samples(int c);
    return bw_slot_samples(bw(c)) * 20;
  endfunction

  function int unsigned length(int c);
    return frames * frame_samples(c);
  endfunction

  function hoh_fault_span_t random_span(int c);
    hoh_fault_span_t span;
    span.antenna = $urandom_range(1, 0);
    span.offset = $urandom_range(length(c) - 64, 1000);
    span.count = $urandom_range(40, 1);
    return span;
  endfunction

  function void post_randomize();
    int unsigned count;
    int unsigned used[int unsigned];
    hoh_cell_spec spec;
    for (int c = 0; c < 2; c++) begin
      cells[c].delete();
      gap_list[c].delete();
      overflow_list[c].delete();
      preload[c] = near_wrap ? ((64'd1 << INDEX_W) - longint'($urandom_range(frame_samples(c), 1)))
                             : {$urandom, $urandom} & 64'h0000_00ff_ffff_ffff;
      count = (c == 0) ? cells0 : cells1;
      if (c >= carriers) count = 0;
      used.delete();
      for (int n = 0; n < count; n++) begin
        spec = new();
        spec.frame_samples = frame_samples(c);
        if (!spec.randomize()) hoh_tb_log::fail("scenario", "cell randomization failed");
        while (used.exists(spec.cell_id)) spec.cell_id = (spec.cell_id + 1) % 504;
        used[spec.cell_id] = 1;
        spec.extended_cp = (c == 0) ? extended_cp0 : extended_cp1;
        spec.tdd = (c == 0) ? tdd0 : tdd1;
        spec.tdd_config = (c == 0) ? tdd_config0 : tdd_config1;
        spec.entry = n;
        spec.serving = (carriers == 1 && n == 0);
        cells[c].push_back(spec);
      end
      for (int n = 0; n < int'(gap_bursts); n++) gap_list[c].push_back(random_span(c));
      for (int n = 0; n < int'(overflow_bursts); n++) overflow_list[c].push_back(random_span(c));
    end
  endfunction

  function string list_json(hoh_fault_span_t list[$]);
    string text;
    text = "[";
    foreach (list[n])
      text = {text, (n > 0) ? ", " : "", $sformatf("[%0d, %0d, %0d]", list[n].antenna, list[n].offset, list[n].count)};
    return {text, "]"};
  endfunction

  function string json();
    string text;
    text = $sformatf("{\"seed\": %0d, \"sss_mode\": \"%s\", \"carriers\": [", seed, sss_mode);
    for (int c = 0; c < int'(carriers); c++) begin
      text = {text, (c > 0) ? ", " : "",
              $sformatf({"{\"bandwidth\": %0d, \"extended_cp\": %s, \"tdd\": %s, \"tdd_config\": %0d, ",
                         "\"frames\": %0d, \"start_index\": %0d, \"snr_db\": %0d.0, \"gaps\": %s, ",
                         "\"overflow\": %s, %s\"cells\": ["},
                        bw(c), ((c == 0) ? extended_cp0 : extended_cp1) ? "true" : "false",
                        ((c == 0) ? tdd0 : tdd1) ? "true" : "false", (c == 0) ? tdd_config0 : tdd_config1,
                        frames, preload[c], snr_db - int'(snr_below_db[c]), list_json(gap_list[c]), list_json(overflow_list[c]),
                        (backoff_db[c] != 12) ? $sformatf("\"backoff_db\": %0d.0, ", backoff_db[c]) : "")};
      for (int n = 0; n < cells[c].size(); n++) text = {text, (n > 0) ? ", " : "", cells[c][n].json()};
      text = {text, "]}"};
    end
    return {text, "]}"};
  endfunction

  function void write(string path);
    int handle;
    handle = $fopen(path, "w");
    if (handle == 0) begin
      hoh_tb_log::fail("scenario", $sformatf("cannot write %s", path));
      return;
    end
    $fdisplay(handle, "%s", json());
    $fclose(handle);
  endfunction

  // the waveform on disk must come from this very scenario
  function bit matches_file(string path);
    int handle;
    string line;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      hoh_tb_log::fail("scenario", $sformatf("cannot open %s", path));
      return 1'b0;
    end
    void'($fgets(line, handle));
    $fclose(handle);
    if (line.len() > 0 && line[line.len()-1] == "\n") line = line.substr(0, line.len() - 2);
    return hoh_tb_log::check(line == json(), "scenario_file", $sformatf("%s was drawn from another scenario", path));
  endfunction

  function string describe();
    string text;
    text = $sformatf("seed %0d, %0d frames, snr %0d dB", seed, frames, snr_db);
    for (int c = 0; c < int'(carriers); c++)
      text = {text, $sformatf("; carrier %0d bw %s preload 0x%012x, %0d cells", c, bw(c).name(), preload[c],
                              cells[c].size())};
    return text;
  endfunction
endclass

// One cell seeded by command on one carrier. A second cell at a similar power holds the first below
// the lock SINR at 1.4 MHz, in the model as well.
class hoh_scn_seeded extends hoh_scenario;
  constraint c_seeded { bw0 == BW_1M4; bw1 == BW_1M4; tdd0 == 0; cells0 == 1; cells1 == 0; snr_db >= 10;
                        gap_bursts == 0; overflow_bursts == 0; }

  // Two FDD frames give twenty slots after lock. Any invalid window would restart the twenty slots
  // that lock needs, so the faults are left out.
  constraint c_frames { frames == 2; }
endclass

// one cell at 1.4 MHz, found by search
class hoh_scn_search extends hoh_scenario;
  constraint c_search { bw0 == BW_1M4; bw1 == BW_1M4; tdd0 == 0; cells0 == 1; cells1 == 0; gap_bursts == 0;
                        overflow_bursts == 0; snr_db >= 20; }
  int unsigned search_frames = 3;
  constraint c_frames { frames == search_frames; }

  // replaces the base class's distribution, which some solvers will not combine with a fixed value
  constraint c_wrap { near_wrap == 0; }
endclass

// noise only
class hoh_scn_noise extends hoh_scenario;
  constraint c_noise { cells0 == 0; cells1 == 0; }
endclass

// both carriers at 20 MHz with eight cells each
class hoh_scn_load extends hoh_scenario;
  constraint c_load { bw0 == BW_20M; bw1 == BW_20M; cells0 == 8; cells1 == 8; frames == 2;
                      gap_bursts == 0; overflow_bursts == 0; }
endclass

// serving cell and up to three neighbours on one carrier
class hoh_scn_receiver extends hoh_scenario;
  function new();
    carriers = 1;
    max_cells = 4;
  endfunction
  constraint c_receiver { cells0 inside {[1:4]}; snr_db >= 15; }
endclass

// resets while traffic runs
class hoh_scn_reset extends hoh_scenario;
  constraint c_reset { cells0 == 1; carriers == 2 -> cells1 == 1; bw0 inside {BW_1M4, BW_3M}; bw1 inside {BW_1M4, BW_3M}; }
  constraint c_frames { frames == 2; }
endclass
