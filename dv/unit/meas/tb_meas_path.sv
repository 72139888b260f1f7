// Worst case of the measurement path: all 16 cells time aligned at 20 MHz, so that every
// cell's measurement arrives in one burst, one a cycle, and the next burst follows after one
// slot less the record latency, the closest two measurements of one cell can be.
module tb_meas_path;
  import hoh_pkg::*;

  localparam int NUM_CELLS = NUM_CARRIERS_MAX * ENTRIES_PER_CARRIER_MAX;
  localparam longint SLOT_CYCLES = 168_960;
  localparam longint RECORD_LATENCY = 82_432;
  localparam longint BURST_SPACING = SLOT_CYCLES - RECORD_LATENCY;
  localparam int BURSTS = 3;
  // the scheduler takes a command in at most 13 cycles: 7 to apply one and 6 while the
  // generator visits the cell
  localparam int ACCEPT_CYCLES = 13;
  localparam longint WATCHDOG_CYCLES = 400_000;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  logic [NUM_CARRIERS_MAX-1:0] soft_reset;
  hoh_bw_e [NUM_CARRIERS_MAX-1:0] cfg_bw;
  logic [NUM_CARRIERS_MAX-1:0][31:0] cfg_gains;
  logic [NUM_CARRIERS_MAX-1:0][15:0] cfg_lock_windows;
  logic [NUM_CARRIERS_MAX-1:0][31:0] cfg_lock_errors;
  logic [NUM_CARRIERS_MAX-1:0][15:0] cfg_lock_sinr;
  logic [NUM_CELLS-1:0][GEN_W-1:0] entry_gen;
  logic load_valid;
  logic load_ready;
  logic [CARRIER_W-1:0] load_carrier;
  logic [ENTRY_W-1:0] load_entry;
  logic meas_valid;
  logic meas_ready;
  hoh_meas_t meas;
  logic cmd_valid;
  logic cmd_ready;
  hoh_loop_cmd_t cmd;
  logic track_valid;
  logic [CARRIER_W-1:0] track_carrier;
  logic [ENTRY_W-1:0] track_entry;

  hoh_track_loop u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .soft_reset_i        (soft_reset),
      .cfg_bw_i            (cfg_bw),
      .cfg_dll_acq_i       (cfg_gains),
      .cfg_dll_trk_i       (cfg_gains),
      .cfg_fll_acq_i       (cfg_gains),
      .cfg_fll_trk_i       (cfg_gains),
      .cfg_lock_windows_i  (cfg_lock_windows),
      .cfg_lock_errors_i   (cfg_lock_errors),
      .cfg_lock_sinr_i     (cfg_lock_sinr),
      .entry_gen_i         (entry_gen),
      .carrier_index_i     ('0),
      .cell_cfg_i          ('0),
      .load_valid_i        (load_valid),
      .load_ready_o        (load_ready),
      .load_carrier_i      (load_carrier),
      .load_entry_i        (load_entry),
      .load_gen_i          (GEN_W'(1)),
      .load_frame_start_i  (INDEX_W'(1_000_000)),
      .load_frame_frac_i   (FRAC_W'(0)),
      .load_freq_i         (FREQ_W'(12_000)),
      .load_ifo_i          (IFO_W'(0)),
      .load_freq_word_i    (PHASE_W'(0)),
      .load_lock_i         (LOCK_ACQUIRING),
      .meas_valid_i        (meas_valid),
      .meas_ready_o        (meas_ready),
      .meas_i              (meas),
      .loop_cmd_valid_o    (cmd_valid),
      .loop_cmd_ready_i    (cmd_ready),
      .loop_cmd_o          (cmd),
      .track_valid_o       (track_valid),
      .track_carrier_o     (track_carrier),
      .track_entry_o       (track_entry),
      .track_gen_o         (),
      .track_slot_o        (),
      .track_frame_start_o (),
      .track_frame_frac_o  (),
      .track_freq_offset_o (),
      .track_freq_word_o   (),
      .track_lock_o        (),
      .track_timing_valid_o(),
      .track_freq_valid_o  (),
      .track_timing_error_o(),
      .track_freq_error_o  (),
      .track_earlier_set_o (),
      .track_stale_count_o ()
  );

  // scheduler model, one command taken every ACCEPT_CYCLES
  int accept_phase;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) accept_phase <= 0;
    else accept_phase <= (accept_phase == ACCEPT_CYCLES - 1) ? 0 : accept_phase + 1;
  end
  assign cmd_ready = accept_phase == ACCEPT_CYCLES - 1;

  // observation
  longint cycle;
  int errors;
  int results;
  int results_of[NUM_CELLS];
  int level_max;
  longint burst_start;
  longint last_result;
  longint service_max;
  longint drain_max;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (meas_valid && !meas_ready) begin
        $error("measurement of carrier %0d entry %0d refused", meas.carrier, meas.entry);
        errors++;
      end
      if (int'(u_dut.u_queue.meas_level) > level_max) level_max = int'(u_dut.u_queue.meas_level);
      if (track_valid) begin
        // service time while measurements wait
        if (results % NUM_CELLS != 0 && cycle - last_result > service_max) begin
          service_max = cycle - last_result;
        end
        last_result = cycle;
        results++;
        results_of[int'(track_carrier)*ENTRIES_PER_CARRIER_MAX+int'(track_entry)]++;
        if (results % NUM_CELLS == 0 && cycle - burst_start > drain_max) begin
          drain_max = cycle - burst_start;
        end
      end
    end
  end

  task automatic load_cells();
    for (int index = 0; index < NUM_CELLS; index++) begin
      @(posedge clk);
      load_valid   <= 1'b1;
      load_carrier <= CARRIER_W'(index / ENTRIES_PER_CARRIER_MAX);
      load_entry   <= ENTRY_W'(index % ENTRIES_PER_CARRIER_MAX);
      @(posedge clk);
      while (!load_ready) @(posedge clk);
      load_valid <= 1'b0;
    end
  endtask

  // every cell measured in one burst, with both loops and both divides in use
  task automatic burst(int slot);
    burst_start = cycle + 1;
    for (int index = 0; index < NUM_CELLS; index++) begin
      hoh_meas_t value;
      value = '0;
      value.carrier = CARRIER_W'(index / ENTRIES_PER_CARRIER_MAX);
      value.entry = ENTRY_W'(index % ENTRIES_PER_CARRIER_MAX);
      value.gen = GEN_W'(1);
      value.slot = SLOT_W'(slot);
      value.timing_valid = 1'b1;
      value.timing_error = 16'($urandom_range(0, 400)) - 16'sd200;
      value.freq_valid = 1'b1;
      value.freq_angle = 16'($urandom_range(0, 4000)) - 16'sd2000;
      value.freq_span = (SYMBOL_W + 8)'(4 * 2048 / 128);
      value.sinr = DB_W'(20 * 256);
      @(posedge clk);
      meas_valid <= 1'b1;
      meas <= value;
    end
    @(posedge clk);
    meas_valid <= 1'b0;
  endtask

  initial begin
    errors = 0;
    results = 0;
    results_of = '{default: 0};
    level_max = 0;
    service_max = 0;
    drain_max = 0;
    last_result = 0;
    soft_reset = '0;
    cfg_bw = {BW_20M, BW_20M};
    cfg_gains = {2{32'h0800_2000}};
    cfg_lock_windows = {2{16'h0404}};
    cfg_lock_errors = {2{32'h0100_0100}};
    cfg_lock_sinr = '0;
    entry_gen = {NUM_CELLS{GEN_W'(1)}};
    load_valid = 1'b0;
    load_carrier = '0;
    load_entry = '0;
    meas_valid = 1'b0;
    meas = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    load_cells();
    repeat (200) @(posedge clk);
    results = 0;
    for (int number = 0; number < BURSTS; number++) begin
      longint next;
      next = cycle + BURST_SPACING;
      burst(number);
      while (cycle < next) @(posedge clk);
    end
    foreach (results_of[index]) begin
      if (results_of[index] != BURSTS) begin
        $error("cell %0d: %0d results, expected %0d", index, results_of[index], BURSTS);
        errors++;
      end
    end
    if (drain_max >= BURST_SPACING) begin
      $error("a burst took %0d cycles, more than the %0d to the next", drain_max, BURST_SPACING);
      errors++;
    end
    $display("meas_aligned_burst: %0d bursts of %0d, service at most %0d cycles, burst drained in %0d cycles of %0d, queue level at most %0d of %0d",
             BURSTS, NUM_CELLS, service_max, drain_max, BURST_SPACING, level_max, NUM_CELLS);
    if (errors == 0) $display("TEST PASSED");
    else $error("meas_aligned_burst: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog: %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule
