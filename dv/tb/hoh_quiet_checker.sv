// ready, valid and interrupt outputs stay low until the design's synchronizer releases its reset
module hoh_quiet_checker #(
  parameter int WIDTH = 1
) (
  input logic             clk,
  input logic             rst_n,
  input logic [WIDTH-1:0] outputs
);
  logic [1:0] reset_sync;

  always @(posedge clk or negedge rst_n)
    if (!rst_n) reset_sync <= '0;
    else reset_sync <= {reset_sync[0], 1'b1};

  always @(posedge clk)
    if (!reset_sync[1])
      void'(hoh_tb_pkg::hoh_tb_log::check(outputs == '0, "quiet_in_reset",
                                          $sformatf("outputs 0b%b high in reset", outputs)));
endmodule
