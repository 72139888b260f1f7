module hoh_sync_2ff_chk #(
    parameter int unsigned             WIDTH       = 1,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] d_i,
    input logic [WIDTH-1:0] q_o
);

  a_reset_value :
  assert property (@(posedge clk) !rst_n |-> q_o == RESET_VALUE);

  // two-cycle delay once out of reset
  a_two_cycles :
  assert property (@(posedge clk) rst_n && $past(
      rst_n, 1
  ) && $past(
      rst_n, 2
  ) |-> q_o == $past(
      d_i, 2
  ));

endmodule

bind hoh_sync_2ff hoh_sync_2ff_chk #(
    .WIDTH      (WIDTH),
    .RESET_VALUE(RESET_VALUE)
) u_hoh_sync_2ff_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .d_i  (d_i),
    .q_o  (q_o)
);
