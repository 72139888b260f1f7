// Both carriers with four seeded cells each are soft reset and stopped while the channel estimator still takes
// the elements of the cells' first windows, and started again at another bandwidth with four new
// seeds of the same entries.
class hoh_test_carrier_restart extends hoh_test_cover_walk;
  hoh_bw_e order[2];

  function new(hoh_env env, hoh_bw_e first, hoh_bw_e second);
    super.new(env);
    order = '{first, second};
  endfunction

  task stop_now();
    for (int s = 0; s < int'(env.streams); s++) env.drivers[s].stop();
    for (int s = 0; s < int'(env.streams); s++) while (!env.drivers[s].done()) @(env.pins.cb);
    env.firmware.set_ctrl(2'b11, 2'b11);
    repeat (64) @(env.pins.cb);
    env.firmware.set_ctrl(2'b00, 2'b00);
    repeat (64) @(env.pins.cb);
  endtask

  virtual task body();
    hoh_tb_log::require("cover_command");
    hoh_tb_log::require("cover_state");
    env.firmware.identify();
    env.firmware.wait_replicas();
    for (int c = 0; c < 2; c++)
      for (int unsigned n = 0; n < CELLS; n++) load_pilots(8 * c + n);

    foreach (order[step]) begin
      hoh_bw_e bw;
      longint unsigned preload[2];
      longint unsigned slot_start[2];
      int unsigned lead;
      bw = order[step];
      lead = (SEED_CYCLES + bw_cycles_per_sample(bw) - 1) / bw_cycles_per_sample(bw);
      for (int c = 0; c < 2; c++) begin
        preload[c] = 64'h10_0000_0000 * (step + 1) + 64'h1_0000_0000 * c;
        slot_start[c] = preload[c] + lead;
      end
      start_both(bw, preload);
      hoh_tb_log::note($sformatf("step %0d: carriers at %s from cycle %0d", step, hoh_bw_name(bw), env.sync[0].t0));

      for (int c = 0; c < 2; c++) begin
        for (int unsigned n = 0; n < CELLS; n++) begin
          int unsigned cell_number;
          int unsigned gen;
          int unsigned state;
          cell_number = 8 * c + n;
          write_seed(cell_number, slot_start[c] + INDEX_SPAN - bw_slot_samples(bw), n[0], n[1]);
          env.firmware.cell_gen(cell_number, gen, state);
          expect_command(cell_number, HOH_CMD_SEED, gen, HOH_CMD_RESULT_ACCEPTED, HOH_CMD_REASON_NONE, "seed");
          expect_command(cell_number, HOH_CMD_TABLE_READY, gen, HOH_CMD_RESULT_ACCEPTED, HOH_CMD_REASON_NONE,
                         "table-ready");
        end
      end

      // At the first step the cells are dropped and the carriers stopped while the estimator still
      // works on their windows. The second step runs past both reference symbols of slot 1.
      if (step == 0) begin
        env.firmware.serve(env.sync[0].t0
                           + longint'(lead + bw_cp_extended(bw) + bw_fft_points(bw)) * bw_cycles_per_sample(bw)
                           + 4 * bw_fft_points(bw) + 3000);
        for (int c = 0; c < 2; c++) begin
          for (int unsigned n = 0; n < CELLS; n++) begin
            int unsigned gen;
            int unsigned state;
            env.firmware.cell_gen(8 * c + n, gen, state);
            expect_command(8 * c + n, HOH_CMD_DROP, gen, HOH_CMD_RESULT_ACCEPTED, HOH_CMD_REASON_NONE,
                           "drop in TRACK");
          end
        end
        stop_now();
      end else begin
        env.firmware.serve(env.sync[0].t0 + SEED_CYCLES + 120_000);
        for (int c = 0; c < 2; c++)
          for (int unsigned n = 0; n < CELLS; n++) expect_state(8 * c + n, CELL_TRACK, "after the restart");
      end
    end
  endtask
endclass

// Cells seeded right after the carriers start at 1.4 MHz, with slot 1 starting 200 samples before
// the first sample, so that its symbol-0 windows lie before the start and must come out invalid.
class hoh_test_seed_before_start extends hoh_test_cover_walk;
  localparam int unsigned EARLY_SAMPLES = 200;

  function new(hoh_env env);
    super.new(env);
  endfunction

  virtual task body();
    longint unsigned preload[2];
    hoh_tb_log::require("cover_command");
    hoh_tb_log::require("cover_state");
    env.firmware.identify();
    env.firmware.wait_replicas();
    for (int c = 0; c < 2; c++) begin
      for (int unsigned n = 0; n < CELLS; n++) load_pilots(8 * c + n);
      preload[c] = 64'h10_0000_0000 + 64'h1_0000_0000 * c;
    end
    start_both(BW_1M4, preload);

    for (int c = 0; c < 2; c++) begin
      for (int unsigned n = 0; n < CELLS; n++) begin
        int unsigned cell_number;
        int unsigned gen;
        int unsigned state;
        cell_number = 8 * c + n;
        write_seed(cell_number, preload[c] - EARLY_SAMPLES + INDEX_SPAN - bw_slot_samples(BW_1M4), n[0], n[1]);
        env.firmware.cell_gen(cell_number, gen, state);
        expect_command(cell_number, HOH_CMD_SEED, gen, HOH_CMD_RESULT_ACCEPTED, HOH_CMD_REASON_NONE, "seed");
        expect_command(cell_number, HOH_CMD_TABLE_READY, gen, HOH_CMD_RESULT_ACCEPTED, HOH_CMD_REASON_NONE,
                       "table-ready");
      end
    end

    env.firmware.serve(env.sync[0].t0 + 60_000);
    for (int c = 0; c < 2; c++)
      for (int unsigned n = 0; n < CELLS; n++) expect_state(8 * c + n, CELL_TRACK, "after the early windows");
  endtask
endclass

function automatic hoh_top_test hoh_make_restart_test(string name, hoh_env env);
  hoh_test_carrier_restart restart;
  hoh_test_seed_before_start early;
  if (name == "top_restart_soft_reset") begin
    restart = new(env, BW_15M, BW_20M);
    return restart;
  end
  if (name == "top_seed_before_start") begin
    early = new(env);
    return early;
  end
  return null;
endfunction
