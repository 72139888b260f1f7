module sched_deadline_formal
  import hoh_pkg::*;
  import hoh_sched_pkg::*;
#(
    // the progress bound holds for jobs admitted at least ADMIT_AHEAD cycles ahead
    parameter bit PROGRESS = 1'b1,
    parameter int unsigned ADMIT_AHEAD = 16
) (
    input logic                clk,
    input logic                enq_valid,
    input hoh_job_type_e       enq_type,
    input logic                enq_carrier,
    input logic [ENTRY_W-1:0]  enq_entry,
    input logic [GEN_W-1:0]    enq_gen,
    input logic [SYMBOL_W-1:0] enq_symbol,
    input logic                enq_extended,
    input hoh_fft_size_e       enq_size,
    input logic [CYCLE_W-1:0]  enq_deadline,
    input logic [1:0]          soft_reset,
    input logic                cp_ready,
    input logic                chest_ready,
    input logic                pssgen_ready,
    input logic [15:0]         cell_hold,
    input logic                pair_free_any,
    input logic                pdp_free_any,
    input logic [15:0][GEN_W-1:0] cell_gen
);

  localparam int unsigned BOUND = 6;

  logic past_valid_q;
  initial past_valid_q = 1'b0;
  always_ff @(posedge clk) past_valid_q <= 1'b1;

  logic rst_n;
  assign rst_n = past_valid_q;

  // the cycle count starts anywhere, so that deadlines meet its wrap
  logic [CYCLE_W-1:0] now_q;
  always_ff @(posedge clk) now_q <= now_q + 1'b1;

  hoh_job_t enq_job;
  always_comb begin
    enq_job = '0;
    enq_job.job_type = enq_type;
    enq_job.carrier = enq_carrier;
    enq_job.entry = enq_entry;
    enq_job.gen = enq_gen;
    enq_job.symbol = enq_symbol;
    enq_job.extended_cp = enq_extended;
    enq_job.size = enq_size;
    enq_job.deadline = enq_deadline;
  end

  // executor occupancy, as the window scheduler keeps it, starting with any job of an earlier
  // run still in the executors
  logic [BUSY_W-1:0] fft_count_q;
  logic [BUSY_W-1:0] reader_count_q;

  logic start_valid;
  hoh_job_t start_job;
  logic start_old;
  logic start_pdp_new;
  logic [PDP_W-1:0] start_pdp;
  logic drop_valid;
  logic drop_silent;
  hoh_job_t drop_job;
  logic [QUEUE_SLOT_W:0] occupancy;
  logic [QUEUE_SLOT_W:0] grid_jobs;
  logic [QUEUE_SLOT_W:0] confirm_jobs;
  logic [15:0] old_jobs;

  hoh_edf_queue #(
      .NUM_CARRIERS(2),
      .NUM_ENTRIES (8)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .soft_reset_i   (soft_reset),
      .now_i          (now_q),
      .enq_valid_i    (enq_valid),
      .enq_job_i      (enq_job),
      .enq_old_i      (1'b0),
      .mark_old_i     ('0),
      .old_jobs_o     (old_jobs),
      .fft_free_i     (fft_count_q == '0),
      .fft_soon_i     (fft_count_q <= BUSY_W'(4)),
      .reader_free_i  (reader_count_q == '0),
      .reader_soon_i  (reader_count_q <= BUSY_W'(4)),
      .cp_ready_i     (cp_ready),
      .chest_ready_i  (chest_ready),
      .pssgen_ready_i (pssgen_ready),
      .cell_hold_i    (cell_hold),
      .pair_free_any_i(pair_free_any),
      .pdp_free_any_i (pdp_free_any),
      .pdp_busy_i     ('0),
      .pdp_owner_i    ('0),
      .cell_gen_i     (cell_gen),
      .start_valid_o  (start_valid),
      .start_job_o    (start_job),
      .start_old_o    (start_old),
      .start_pdp_new_o(start_pdp_new),
      .start_pdp_o    (start_pdp),
      .drop_valid_o   (drop_valid),
      .drop_silent_o  (drop_silent),
      .drop_job_o     (drop_job),
      .occupancy_o    (occupancy),
      .grid_jobs_o    (grid_jobs),
      .confirm_jobs_o (confirm_jobs)
  );

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (start_valid && start_job.job_type != JOB_CP) begin
        fft_count_q <= job_busy(start_job.job_type, start_job.size) - 1'b1;
      end else if (fft_count_q != '0) begin
        fft_count_q <= fft_count_q - 1'b1;
      end
      if (start_valid && is_capture_job(start_job.job_type)) begin
        reader_count_q <= job_busy(start_job.job_type, start_job.size) - 1'b1;
      end else if (reader_count_q != '0) begin
        reader_count_q <= reader_count_q - 1'b1;
      end
    end
  end

  // The admission rule: a job enters only where a place is free, and ahead of its deadline. The
  // progress proof takes every job to enter at least ADMIT_AHEAD cycles before its deadline,
  // because a job that wins the tree with four cycles or fewer left is not started and holds the
  // tree until it is removed. Every other input of the queue holds still over the run, because the
  // progress bound is stated for a job whose executor and reservations stay free.

  logic [CYCLE_W-1:0] enq_left;
  assign enq_left = enq_deadline - now_q;
  logic [1:0] soft_reset_q;
  logic cp_ready_q;
  logic chest_ready_q;
  logic pssgen_ready_q;
  logic [15:0] cell_hold_q;
  logic pair_free_any_q;
  logic pdp_free_any_q;
  logic [15:0][GEN_W-1:0] cell_gen_q;

  always_ff @(posedge clk) begin
    soft_reset_q <= soft_reset;
    cp_ready_q <= cp_ready;
    chest_ready_q <= chest_ready;
    pssgen_ready_q <= pssgen_ready;
    cell_hold_q <= cell_hold;
    pair_free_any_q <= pair_free_any;
    pdp_free_any_q <= pdp_free_any;
    cell_gen_q <= cell_gen;
  end

  always_comb begin
    if (!rst_n) assume (!enq_valid);
    assume (fft_count_q < BUSY_W'(1024) && reader_count_q < BUSY_W'(1024));
    assume (!enq_valid || dut.free_any);
    assume (!enq_valid || (!enq_left[CYCLE_W-1] && enq_left >= CYCLE_W'(ADMIT_AHEAD)));
    assume (enq_size inside {FFT_128, FFT_256, FFT_512, FFT_1024, FFT_1536, FFT_2048});
    assume (enq_type <= JOB_REPLICA);
    if (past_valid_q) begin
      assume (soft_reset == soft_reset_q);
      assume (cp_ready == cp_ready_q);
      assume (chest_ready == chest_ready_q);
      assume (pssgen_ready == pssgen_ready_q);
      assume (cell_hold == cell_hold_q);
      assume (pair_free_any == pair_free_any_q);
      assume (pdp_free_any == pdp_free_any_q);
      assume (cell_gen == cell_gen_q);
    end
  end

  // a place whose job the queue must start: current generation, deadline more than the tree's
  // age ahead, executor free, reservations free, cell not held, carrier not in soft reset
  function automatic logic startable(hoh_job_type_e job_type, logic carrier,
                                     logic [ENTRY_W-1:0] entry, logic [GEN_W-1:0] gen,
                                     logic [SYMBOL_W-1:0] symbol, logic extended,
                                     logic [CYCLE_W-1:0] deadline, logic [CYCLE_W-1:0] now);
    logic [CYCLE_W-1:0] left;
    logic cell_job;
    logic ok;
    left = deadline - now;
    cell_job = is_cell_job(job_type);
    ok = !left[CYCLE_W-1] && left > CYCLE_W'(2 * BOUND);
    ok &= !cell_job || (cell_gen[{carrier, entry}] == gen && !soft_reset[carrier]);
    ok &= job_type == JOB_CP || fft_count_q == '0;
    if (is_capture_job(job_type)) ok &= reader_count_q == '0 && !cell_hold[{carrier, entry}];
    if (job_type == JOB_CP) ok &= cp_ready;
    if (job_type == JOB_CIR) ok &= chest_ready;
    if (job_type == JOB_REPLICA) ok &= pssgen_ready;
    if (is_grid_job(job_type, extended, symbol)) ok &= pair_free_any && pdp_free_any;
    return ok;
  endfunction

  logic ready_any;
  always_comb begin
    ready_any = 1'b0;
    for (int place = 0; place < QUEUE_DEPTH; place++) begin
      if (dut.slot_valid_q[place] && startable(
              dut.slot_small_q[place].job_type,
              dut.slot_small_q[place].carrier,
              dut.slot_small_q[place].entry,
              dut.slot_small_q[place].gen,
              dut.slot_small_q[place].symbol,
              dut.slot_small_q[place].extended_cp,
              dut.slot_small_q[place].deadline,
              now_q
          )) begin
        ready_any = 1'b1;
      end
    end
  end

  logic [CYCLE_W-1:0] start_left;
  assign start_left = start_job.deadline - now_q;

  logic [3:0] idle_q;
  always_ff @(posedge clk) begin
    if (!rst_n || start_valid || !ready_any) idle_q <= '0;
    else if (idle_q != '1) idle_q <= idle_q + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // a started job's deadline is still ahead
      if (start_valid) assert (!start_left[CYCLE_W-1] && start_left != '0);

      // an fft job starts only when the last job's input beats have all been given, and a
      // capture job only when the reader has issued its last read
      if (start_valid && start_job.job_type != JOB_CP) assert (fft_count_q == '0);
      if (start_valid && is_capture_job(start_job.job_type)) assert (reader_count_q == '0);

      // a startable job, or one ahead of it, starts within the bound
      if (PROGRESS) assert (idle_q < 4'(BOUND));
    end
  end

endmodule
