module hoh_divider_chk #(
    parameter int unsigned NUM_W = 32,
    parameter int unsigned DEN_W = 32,
    parameter int unsigned QUO_W = 32,
    parameter int unsigned FRAC  = 0
) (
    input logic             clk,
    input logic             rst_n,
    input logic             start_i,
    input logic [NUM_W-1:0] numerator_i,
    input logic [DEN_W-1:0] denominator_i,
    input logic             busy_o,
    input logic             done_o,
    input logic [QUO_W-1:0] quotient_o,
    input logic             by_zero_o
);

  localparam int unsigned STEPS = NUM_W + FRAC;

  // start only when idle
  a_start_idle :
  assert property (@(posedge clk) rst_n && start_i |-> !busy_o);

  a_start_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(start_i));

  a_operands_known :
  assert property (@(posedge clk) rst_n && start_i |-> !$isunknown({numerator_i, denominator_i}));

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
  assert property (@(posedge clk) rst_n && done_o |-> !$isunknown({quotient_o, by_zero_o}));

  // quotient and flag hold until the next start
  a_result_held :
  assert property (@(posedge clk) rst_n && !busy_o && !done_o && !$past(
      start_i
  ) |-> $stable(
      quotient_o
  ) && $stable(
      by_zero_o
  ));

  c_by_zero :
  cover property (@(posedge clk) rst_n && done_o && by_zero_o);

endmodule

bind hoh_divider hoh_divider_chk #(
    .NUM_W(NUM_W),
    .DEN_W(DEN_W),
    .QUO_W(QUO_W),
    .FRAC (FRAC)
) u_hoh_divider_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .start_i      (start_i),
    .numerator_i  (numerator_i),
    .denominator_i(denominator_i),
    .busy_o       (busy_o),
    .done_o       (done_o),
    .quotient_o   (quotient_o),
    .by_zero_o    (by_zero_o)
);
