// a checker reads only the parts of the bound module's buses that its properties need
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module hoh_window_sched_chk
  import hoh_pkg::*;
  import hoh_sched_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 2,
    parameter int unsigned NUM_ENTRIES = 8,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        start_valid,
    input hoh_job_t                                    start_job,
    input logic                                        sched_reader_start_o,
    input hoh_job_t                                    sched_reader_job_o,
    input logic                                        sched_chest_start_o,
    input logic                                        sched_pssgen_start_o,
    input logic                                        sched_drop_valid_o,
    input logic                                        sched_irq_drop_o,
    input logic            [ NUM_GRIDS-1:0]            grid_busy,
    input hoh_owner_t      [ NUM_GRIDS-1:0]            grid_owner,
    input logic            [   NUM_PDP-1:0]            pdp_busy,
    input logic                                        chest_job_valid_i,
    input logic                                        chest_job_ready_o,
    input logic                                        pssgen_job_valid_i,
    input logic                                        pssgen_job_ready_o,
    input logic                                        ctrl_job_valid_i,
    input logic                                        ctrl_job_ready_o,
    input logic                                        loop_cmd_valid_i,
    input logic                                        loop_cmd_ready_o,
    input logic            [QUEUE_SLOT_W:0]            occupancy,
    input logic                                        gen_accept,
    input hoh_job_t                                    gen_job,
    input hoh_rot_params_t [ NUM_CELLS-1:0]            params,
    input logic            [ NUM_CELLS-1:0][GEN_W-1:0] cell_gen
);

  // fft input kept by the checker itself
  logic [BUSY_W-1:0] fft_left_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fft_left_q <= '0;
    else if (start_valid && start_job.job_type != JOB_CP) begin
      fft_left_q <= job_busy(start_job.job_type, start_job.size) - 1'b1;
    end else if (fft_left_q != '0) begin
      fft_left_q <= fft_left_q - 1'b1;
    end
  end

  fft_input_apart_a :
  assert property (@(posedge clk) rst_n && start_valid && start_job.job_type != JOB_CP |->
      fft_left_q == '0);

  one_start_a :
  assert property (@(posedge clk) rst_n |-> $onehot0(
      {sched_reader_start_o, sched_chest_start_o, sched_pssgen_start_o}
  ));

  // a started grid job holds both grids of its pair and a pdp buffer
  logic [GRID_W-1:0] grid_base;
  assign grid_base = {sched_reader_job_o.grid[GRID_W-1:1], 1'b0};

  grid_job_reserved_a :
  assert property (@(posedge clk) rst_n && sched_reader_start_o && is_grid_job(
      sched_reader_job_o.job_type, sched_reader_job_o.extended_cp, sched_reader_job_o.symbol
  ) |-> sched_reader_job_o.grid_valid && sched_reader_job_o.pdp_valid && grid_busy[grid_base] &&
      grid_busy[grid_base+1] && pdp_busy[sched_reader_job_o.pdp] &&
      grid_owner[grid_base] == job_owner(
      sched_reader_job_o
  ));

  drop_interrupt_a :
  assert property (@(posedge clk) rst_n && sched_drop_valid_o |-> sched_irq_drop_o);

  queue_bound_a :
  assert property (@(posedge clk) rst_n |-> occupancy <= (QUEUE_SLOT_W + 1)'(QUEUE_DEPTH));

  // sources hold a request until it is taken
  chest_hold_a :
  assert property (@(posedge clk) rst_n && chest_job_valid_i && !chest_job_ready_o |=>
      !rst_n || chest_job_valid_i);

  pssgen_hold_a :
  assert property (@(posedge clk) rst_n && pssgen_job_valid_i && !pssgen_job_ready_o |=>
      !rst_n || pssgen_job_valid_i);

  ctrl_hold_a :
  assert property (@(posedge clk) rst_n && ctrl_job_valid_i && !ctrl_job_ready_o |=>
      !rst_n || ctrl_job_valid_i);

  loop_hold_a :
  assert property (@(posedge clk) rst_n && loop_cmd_valid_i && !loop_cmd_ready_o |=>
      !rst_n || loop_cmd_valid_i);

  // A new set takes effect exactly at its index, so no window made before the set is written may
  // read a sample at or after that index.
  logic [NUM_CELLS-1:0][INDEX_W-1:0] made_last_q;
  logic [NUM_CELLS-1:0][GEN_W-1:0] made_gen_q;
  logic [NUM_CELLS-1:0] made_valid_q;
  hoh_rot_params_t [NUM_CELLS-1:0] params_q;
  logic [NUM_CELLS-1:0] set_after_window;
  int unsigned made_cell;

  assign made_cell = 32'(gen_job.carrier) * NUM_ENTRIES + 32'(gen_job.entry);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      made_last_q <= '0;
      made_gen_q <= '0;
      made_valid_q <= '0;
      params_q <= '0;
    end else begin
      params_q <= params;
      if (gen_accept) begin
        made_last_q[made_cell] <= gen_job.start_index + INDEX_W'(fft_size_points(gen_job.size) - 1);
        made_gen_q[made_cell] <= gen_job.gen;
        made_valid_q[made_cell] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
      logic [INDEX_W-1:0] distance;
      distance = params[cell_index].effective_index - made_last_q[cell_index];
      set_after_window[cell_index] = params[cell_index] != params_q[cell_index] &&
          made_valid_q[cell_index] && made_gen_q[cell_index] == cell_gen[cell_index] &&
          (distance == '0 || distance[INDEX_W-1]);
    end
  end

  set_at_index_a :
  assert property (@(posedge clk) rst_n |-> set_after_window == '0);

endmodule

bind hoh_window_sched hoh_window_sched_chk #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .NUM_ENTRIES (NUM_ENTRIES)
) u_chk (.*);
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
