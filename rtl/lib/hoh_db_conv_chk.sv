module hoh_db_conv_chk #(
    parameter int unsigned IN_W    = 40,
    parameter int unsigned LATENCY = 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid_i,
    input logic        [IN_W-1:0] in_value_i,
    input logic signed [     7:0] in_exponent_i,
    input logic                   out_valid_o,
    input logic signed [    15:0] out_db_o
);

  // valid pipeline
  a_valid_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(in_valid_i));

  a_input_known :
  assert property (@(posedge clk) rst_n && in_valid_i |-> !$isunknown({in_value_i, in_exponent_i}));

  // inputs delayed by the latency, cleared by the reset
  logic [LATENCY-1:0] in_delay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_delay_q <= '0;
    end else begin
      in_delay_q <= LATENCY'({in_delay_q, in_valid_i});
    end
  end

  a_valid_arrives :
  assert property (@(posedge clk) rst_n && in_delay_q[LATENCY-1] |-> out_valid_o);

  a_valid_expected :
  assert property (@(posedge clk) rst_n && out_valid_o |-> $past(in_valid_i, LATENCY));

  // zero gives the most negative code and nothing else does
  a_zero_code :
  assert property (@(posedge clk) rst_n && in_delay_q[LATENCY-1] |->
      (out_db_o == 16'sh8000) == ($past(
      in_value_i, LATENCY
  ) == '0));

endmodule

bind hoh_db_conv hoh_db_conv_chk #(
    .IN_W   (IN_W),
    .LATENCY(LATENCY)
) u_hoh_db_conv_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid_i   (in_valid_i),
    .in_value_i   (in_value_i),
    .in_exponent_i(in_exponent_i),
    .out_valid_o  (out_valid_o),
    .out_db_o     (out_db_o)
);
