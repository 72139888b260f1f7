// a checker reads only the parts of the bound module's buses that its properties need
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module hoh_edf_queue_chk
  import hoh_pkg::*;
  import hoh_sched_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic     [     CYCLE_W-1:0] now_i,
    input logic                        enq_valid_i,
    input logic                        free_any,
    input logic                        start_valid_o,
    input hoh_job_t                    start_job_o,
    input logic                        remove_any,
    input logic     [QUEUE_SLOT_W-1:0] remove_slot,
    input logic     [QUEUE_SLOT_W-1:0] winner_slot,
    input logic     [ QUEUE_DEPTH-1:0] slot_valid_q,
    input logic     [ QUEUE_DEPTH-1:0] slot_keyed_q,
    input logic     [ QUEUE_DEPTH-1:0] slot_eligible_q,
    input logic     [ QUEUE_DEPTH-1:0] slot_overdue_q,
    input logic     [ QUEUE_DEPTH-1:0] slot_stale_q
);

  logic [CYCLE_W-1:0] start_left;
  assign start_left = start_job_o.deadline - now_i;

  // queue
  no_overflow_a :
  assert property (@(posedge clk) rst_n && enq_valid_i |-> free_any);

  start_before_deadline_a :
  assert property (@(posedge clk) rst_n && start_valid_o |->
      !start_left[CYCLE_W-1] && start_left != '0);

  start_occupied_a :
  assert property (@(posedge clk) rst_n && start_valid_o |-> slot_valid_q[winner_slot]);

  remove_not_started_a :
  assert property (@(posedge clk) rst_n && start_valid_o && remove_any |->
      remove_slot != winner_slot);

  // progress: a place that stays eligible is started or removed within a bound
  localparam int unsigned PROGRESS_BOUND = 16;
  logic [QUEUE_DEPTH-1:0][4:0] waiting_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else begin
      for (int index = 0; index < QUEUE_DEPTH; index++) begin
        if (slot_valid_q[index] && slot_keyed_q[index] && slot_eligible_q[index] &&
            !slot_overdue_q[index] && !slot_stale_q[index]) begin
          if (waiting_q[index] != '1) waiting_q[index] <= waiting_q[index] + 1'b1;
        end else begin
          waiting_q[index] <= '0;
        end
      end
    end
  end

  for (genvar index = 0; index < QUEUE_DEPTH; index++) begin : g_progress
    progress_a :
    assert property (@(posedge clk) rst_n |-> waiting_q[index] < 5'(PROGRESS_BOUND));
  end

endmodule

bind hoh_edf_queue hoh_edf_queue_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .now_i          (now_i),
    .enq_valid_i    (enq_valid_i),
    .free_any       (free_any),
    .start_valid_o  (start_valid_o),
    .start_job_o    (start_job_o),
    .remove_any     (remove_any),
    .remove_slot    (remove_slot),
    .winner_slot    (level_d_q.slot),
    .slot_valid_q   (slot_valid_q),
    .slot_keyed_q   (slot_keyed_q),
    .slot_eligible_q(slot_eligible_q),
    .slot_overdue_q (slot_overdue_q),
    .slot_stale_q   (slot_stale_q)
);
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
