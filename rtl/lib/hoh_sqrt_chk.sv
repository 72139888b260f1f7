module hoh_sqrt_chk #(
    parameter int unsigned IN_W = 32
) (
    input logic              clk,
    input logic              rst_n,
    input logic              start_i,
    input logic [  IN_W-1:0] radicand_i,
    input logic              busy_o,
    input logic              done_o,
    input logic [IN_W/2-1:0] root_o
);

  localparam int unsigned STEPS = IN_W / 2;

  // start only when idle
  a_start_idle :
  assert property (@(posedge clk) rst_n && start_i |-> !busy_o);

  a_start_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(start_i));

  a_operands_known :
  assert property (@(posedge clk) rst_n && start_i |-> !$isunknown(radicand_i));

  // fixed run length and one done pulse
  // cycles since an accepted start, STEPS + 2 when idle
  logic [$clog2(STEPS+3)-1:0] since_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_start_q <= ($clog2(STEPS + 3))'(STEPS + 2);
    end else if (start_i && !busy_o) begin
      since_start_q <= ($clog2(STEPS + 3))'(1);
    end else if (32'(since_start_q) < STEPS + 2) begin
      since_start_q <= since_start_q + 1'b1;
    end
  end

  a_run_length :
  assert property (@(posedge clk) rst_n && 32'(since_start_q) <= STEPS |-> busy_o);

  a_run_done :
  assert property (@(posedge clk) rst_n && 32'(since_start_q) == STEPS + 1 |-> !busy_o && done_o);

  a_done_after_busy :
  assert property (@(posedge clk) rst_n && done_o |-> $past(busy_o) && !busy_o);

  a_done_pulse :
  assert property (@(posedge clk) rst_n && done_o |=> !rst_n || !done_o);

  a_result_known :
  assert property (@(posedge clk) rst_n && done_o |-> !$isunknown(root_o));

endmodule

bind hoh_sqrt hoh_sqrt_chk #(
    .IN_W(IN_W)
) u_hoh_sqrt_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .start_i   (start_i),
    .radicand_i(radicand_i),
    .busy_o    (busy_o),
    .done_o    (done_o),
    .root_o    (root_o)
);
