// two bandwidths a run, one seeded FDD cell on each carrier
class hoh_scn_bandwidth extends hoh_scenario;
  hoh_bw_e choice0 = BW_1M4;
  hoh_bw_e choice1 = BW_3M;
  int unsigned run_frames = 1;

  constraint c_bandwidth { bw0 == choice0; bw1 == choice1; tdd0 == 0; tdd1 == 0; extended_cp0 == 0; extended_cp1 == 0;
                           cells0 == 1; cells1 == 1; snr_db inside {[15:25]}; gap_bursts == 0; overflow_bursts == 0; }
  constraint c_frames { frames == run_frames; }
  constraint c_wrap { near_wrap == 0; }

  function void post_randomize();
    super.post_randomize();
    hoh_early_cells(this);
  endfunction
endclass

// every record against the model and the latency table, at 1.4 and 3, 5 and 10, or 15 and 20 MHz
class hoh_test_bandwidth extends hoh_top_test_sized;
  hoh_bw_e choice[2];

  function new(hoh_env env, hoh_bw_e bw0, hoh_bw_e bw1);
    super.new(env);
    choice[0] = bw0;
    choice[1] = bw1;
  endfunction

  virtual function hoh_scenario make_scenario();
    hoh_scn_bandwidth scenario;
    scenario = new();
    scenario.choice0 = choice[0];
    scenario.choice1 = choice[1];
    scenario.run_frames = frames;
    return scenario;
  endfunction

  virtual task body();
    int unsigned exact[6];
    int unsigned records[6];
    hoh_tb_log::require("record_latency");
    hoh_tb_log::require("spec_latency");
    hoh_tb_log::require("model_exact");
    hoh_tb_log::require("model_frame_start");
    hoh_tb_log::require("model_freq_offset");
    hoh_tb_log::require("bandwidth_records");
    bring_up();
    seed_planted_cells();
    serve_slots();
    stop_run();

    // every record of a carrier at its bandwidth, each compared with the model and timed exactly
    check_spec_latency(exact, records);
    for (int c = 0; c < 2; c++) begin
      int b;
      int unsigned wanted;
      b = int'(choice[c]);
      wanted = (slots > 0) ? slots : 10;
      void'(hoh_tb_log::check(records[b] >= wanted, "bandwidth_records",
                              $sformatf("%s: %0d records, %0d wanted", hoh_bw_name(choice[c]), records[b], wanted)));
      hoh_figure($sformatf("record latency, %s", hoh_bw_name(choice[c])),
                 $sformatf("%0d cycles at %0d of %0d records, the rest queued", hoh_spec_latency(choice[c]), exact[b], records[b]),
                 $sformatf("%0d cycles at every record", hoh_spec_latency(choice[c])),
                 hoh_tb_log::failures.exists("spec_latency") == 0 && records[b] >= wanted);
    end
    check_unmodelled();
  endtask
endclass
