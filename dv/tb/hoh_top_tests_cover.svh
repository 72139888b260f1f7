// Every bandwidth on both carriers, each with four seeded cells of every prefix and duplex, up to
// the first capture window of each cell. The last step places that window of carrier 0 across the
// index wrap. The waveform is the 1.4 MHz one of the scenario, played at each step's bandwidth
// from its start, so no record is compared with the model.
class hoh_test_cover_walk extends hoh_top_test;
  localparam int unsigned CELLS = 4;
  localparam int unsigned SEED_CYCLES = 3000;
  localparam longint unsigned INDEX_SPAN = 64'd1 << INDEX_W;

  function new(hoh_env env);
    super.new(env);
  endfunction

  virtual function hoh_scenario make_scenario();
    hoh_scn_short scenario;
    scenario = new();
    return scenario;
  endfunction

  task expect_command(int unsigned cell_number, int unsigned op, int unsigned gen, int unsigned result_wanted,
                      int unsigned reason_wanted, string what);
    int unsigned result;
    int unsigned reason;
    env.firmware.command(cell_number, op, gen, result, reason);
    void'(hoh_tb_log::check(result == result_wanted && reason == reason_wanted, "cover_command",
                            $sformatf("cell %0d, %s: result %0d reason %0d, expected %0d and %0d", cell_number, what,
                                      result, reason, result_wanted, reason_wanted)));
  endtask

  task expect_state(int unsigned cell_number, int unsigned state_wanted, string what);
    int unsigned gen;
    int unsigned state;
    env.firmware.cell_gen(cell_number, gen, state);
    void'(hoh_tb_log::check(state == state_wanted, "cover_state",
                            $sformatf("cell %0d %s: state %0d, expected %0d", cell_number, what, state, state_wanted)));
  endtask

  // seed registers of one cell, frame start modulo the index range
  task write_seed(int unsigned cell_number, longint unsigned frame_start, bit extended_cp, bit tdd);
    int unsigned cell_id;
    cell_id = 3 * cell_number + 1;
    frame_start = frame_start % INDEX_SPAN;
    env.bus.write_ok(env.firmware.cell_reg(cell_number, HOH_SEED_TIMING_LO), frame_start[31:0]);
    env.bus.write_ok(env.firmware.cell_reg(cell_number, HOH_SEED_TIMING_HI), 32'(frame_start[47:32]));
    env.bus.write_ok(env.firmware.cell_reg(cell_number, HOH_SEED_FREQ), 0);
    env.bus.write_ok(env.firmware.cell_reg(cell_number, HOH_SEED_CFG),
                     cell_id | (extended_cp ? HOH_SEED_CFG_EXTENDED_CP : 0) | (tdd ? HOH_SEED_CFG_TDD : 0)
                     | (hoh_downlink_mask(tdd, 1) << HOH_SEED_CFG_DL_MASK_SHIFT));
  endtask

  // pilot words of any value, so that no estimator reads an unwritten word
  task load_pilots(int unsigned cell_number);
    for (int unsigned word = 0; word < HOH_PILOT_WORDS; word++)
      env.bus.write_ok(HOH_PILOT_BASE(cell_number) + 4 * word, $urandom);
  endtask

  // Soft reset ahead of the disable. A plain disable in the middle of a slot left the channel
  // estimator with unknown words at the next bandwidth.
  task stop_both();
    for (int s = 0; s < int'(env.streams); s++) env.drivers[s].stop();
    for (int s = 0; s < int'(env.streams); s++) while (!env.drivers[s].done()) @(env.pins.cb);
    env.firmware.set_ctrl(2'b11, 2'b11);
    repeat (64) @(env.pins.cb);
    env.firmware.set_ctrl(2'b00, 2'b00);
    repeat (64) @(env.pins.cb);
  endtask

  task start_both(hoh_bw_e bw, longint unsigned preload[2]);
    for (int c = 0; c < 2; c++) begin
      env.firmware.configure_carrier(c, bw, preload[c], 1'b0);
      env.drivers[2 * c].start(bw, preload[c]);
      env.drivers[2 * c + 1].start(bw, preload[c]);
    end
    env.firmware.set_ctrl(2'b11, 2'b00);
    while (env.sync[0].t0 < 0 || env.sync[1].t0 < 0) @(env.pins.cb);
  endtask

  // Carrier 1 is stopped and started again 22 times, each stop written a cycle later after a
  // beat than the one before, so that some stop meets a beat in the cycles before the port
  // refuses beats.
  task stop_beside_beats();
    for (int attempt = 0; attempt < 22; attempt++) begin
      int unsigned beats;
      beats = env.drivers[2].accepted.size();
      while (env.drivers[2].accepted.size() == beats) @(env.pins.cb);
      repeat (attempt % 11) @(env.pins.cb);
      env.firmware.set_ctrl(2'b01, 2'b00);
      repeat (16) @(env.pins.cb);
      env.firmware.set_ctrl(2'b11, 2'b00);
      repeat (16) @(env.pins.cb);
    end
  endtask

  // commands that the cell table rejects or takes in each state, on entries 4 and 5 of carrier 0
  task command_states();
    int unsigned gen;
    int unsigned state;
    env.firmware.cell_gen(4, gen, state);
    expect_command(4, HOH_CMD_TABLE_READY, gen, HOH_CMD_RESULT_REJECTED, HOH_CMD_REASON_STATE, "table-ready in FREE");
    expect_command(4, HOH_CMD_DROP, gen, HOH_CMD_RESULT_REJECTED, HOH_CMD_REASON_STATE, "drop in FREE");
    write_seed(4, 0, 1'b0, 1'b0);
    expect_command(4, HOH_CMD_SEED, gen, HOH_CMD_RESULT_ACCEPTED, HOH_CMD_REASON_NONE, "seed in FREE");
    expect_command(4, HOH_CMD_SEED, gen, HOH_CMD_RESULT_REJECTED, HOH_CMD_REASON_STATE, "seed in PENDING");
    expect_command(4, HOH_CMD_DROP, gen, HOH_CMD_RESULT_ACCEPTED, HOH_CMD_REASON_NONE, "drop in PENDING");
    expect_state(4, CELL_FREE, "after the drop in PENDING");
  endtask

  virtual task body();
    hoh_bw_e order[6] = '{BW_1M4, BW_3M, BW_5M, BW_10M, BW_15M, BW_20M};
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

      // Slot 1 of every cell starts SEED_CYCLES after the carrier start, which leaves time to seed
      // the cells, so that slot 0 is passed and no window of the first measured slot reads a sample
      // from before the start.
      for (int c = 0; c < 2; c++) begin
        preload[c] = 64'h10_0000_0000 * (step + 1) + 64'h1_0000_0000 * c;
        if (step == 5 && c == 0) preload[c] = INDEX_SPAN - lead - bw_cp_first(bw) - bw_fft_points(bw) / 2;
        slot_start[c] = preload[c] + lead;
      end
      start_both(bw, preload);
      hoh_tb_log::note($sformatf("step %0d: carriers at %s from cycle %0d", step, hoh_bw_name(bw), env.sync[0].t0));
      if (step == 0) command_states();

      for (int c = 0; c < 2; c++) begin
        for (int unsigned n = 0; n < CELLS; n++) begin
          int unsigned cell_number;
          int unsigned gen;
          int unsigned state;
          bit extended_cp;
          bit tdd;
          cell_number = 8 * c + n;
          extended_cp = n[0];
          tdd = n[1];
          write_seed(cell_number, slot_start[c] + INDEX_SPAN - bw_slot_samples(bw), extended_cp, tdd);
          env.firmware.cell_gen(cell_number, gen, state);
          expect_command(cell_number, HOH_CMD_SEED, gen, HOH_CMD_RESULT_ACCEPTED, HOH_CMD_REASON_NONE, "seed");
          if (step == 0 && n == 0)
            expect_command(cell_number, HOH_CMD_SEED, gen, HOH_CMD_RESULT_REJECTED, HOH_CMD_REASON_STATE,
                           "seed in PENDING");
          expect_command(cell_number, HOH_CMD_TABLE_READY, gen, HOH_CMD_RESULT_ACCEPTED, HOH_CMD_REASON_NONE,
                         "table-ready");
        end
      end

      // past the extended-prefix window and the transforms of eight windows, then every cell is
      // dropped from TRACK
      env.firmware.serve(env.sync[0].t0
                         + longint'(lead + bw_cp_extended(bw) + bw_fft_points(bw)) * bw_cycles_per_sample(bw)
                         + 4 * bw_fft_points(bw) + 3000);
      for (int c = 0; c < 2; c++) begin
        for (int unsigned n = 0; n < CELLS; n++) begin
          int unsigned cell_number;
          int unsigned gen;
          int unsigned state;
          cell_number = 8 * c + n;
          env.firmware.cell_gen(cell_number, gen, state);
          void'(hoh_tb_log::check(state == CELL_TRACK, "cover_state",
                                  $sformatf("cell %0d at %s: state %0d, TRACK expected", cell_number,
                                            hoh_bw_name(bw), state)));
          if (step == 0 && n == 0) begin
            expect_command(cell_number, HOH_CMD_SEED, gen, HOH_CMD_RESULT_REJECTED, HOH_CMD_REASON_STATE,
                           "seed in TRACK");
            expect_command(cell_number, HOH_CMD_TABLE_READY, gen, HOH_CMD_RESULT_REJECTED, HOH_CMD_REASON_STATE,
                           "table-ready in TRACK");
          end
          expect_command(cell_number, HOH_CMD_DROP, gen, HOH_CMD_RESULT_ACCEPTED, HOH_CMD_REASON_NONE, "drop in TRACK");
        end
      end
      // Let the channel estimator finish the cells' jobs before the soft reset. A job still running
      // then failed the noise stage's checker once the next bandwidth was set.
      if (step < 5) repeat (4 * bw_fft_points(bw) + 2000) @(env.pins.cb);
      else stop_beside_beats();
      stop_both();
    end
  endtask
endclass

function automatic hoh_top_test hoh_make_cover_test(string name, hoh_env env);
  hoh_test_cover_walk walk;
  if (name == "top_cover_walk") begin
    walk = new(env);
    return walk;
  end
  return null;
endfunction
