module hoh_cycle_count
  import hoh_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    output logic [CYCLE_W-1:0] now_o
);

  logic [CYCLE_W-1:0] count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_q <= '0;
    else count_q <= count_q + 1'b1;
  end

  assign now_o = count_q;

endmodule
