module hoh_sync_2ff #(
    parameter int unsigned             WIDTH       = 1,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  // each bit is synchronized on its own, so a multi-bit input must be gray coded or quasi-static
  (* async_reg = "true" *)logic [WIDTH-1:0] sync_meta_q;
  (* async_reg = "true" *)logic [WIDTH-1:0] sync_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_meta_q <= RESET_VALUE;
      sync_q <= RESET_VALUE;
    end else begin
      sync_meta_q <= d_i;
      sync_q <= sync_meta_q;
    end
  end

  assign q_o = sync_q;

endmodule
