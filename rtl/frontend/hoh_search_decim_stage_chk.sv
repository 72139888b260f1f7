module hoh_search_decim_stage_chk
  import hoh_pkg::*;
#(
    parameter int unsigned STEPS  = 6,
    parameter int unsigned STEP_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic clear_i,
    input logic in_valid_i,
    input logic run_q,
    input logic [STEP_W-1:0] step_q,
    input logic out_valid_o
);

  // the delay line must hold still while its taps are read
  a_no_shift_while_reading :
  assert property (@(posedge clk) rst_n && !clear_i && in_valid_i && run_q |->
      step_q == STEP_W'(STEPS - 1));

  a_output_single_cycle :
  assert property (@(posedge clk) rst_n && out_valid_o |=> !rst_n || !out_valid_o);

endmodule

bind hoh_search_decim_stage hoh_search_decim_stage_chk #(
    .STEPS (STEPS),
    .STEP_W(STEP_W)
) u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear_i    (clear_i),
    .in_valid_i (in_valid_i),
    .run_q      (run_q),
    .step_q     (step_q),
    .out_valid_o(out_valid_o)
);
