module hoh_chan_acc #(
    parameter int unsigned WIDTH = 48,
    parameter int unsigned IN_W  = 32,
    parameter int unsigned LOW_W = 24
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    clear_i,
    input  logic                    add_i,
    input  logic signed [ IN_W-1:0] value_i,
    output logic signed [WIDTH-1:0] sum_o
);

  // The carry out of the low part is added to the high part one cycle later, so sum_o is
  // complete two cycles after the last add.
  localparam int unsigned HIGH_W = WIDTH - LOW_W;

  logic [ LOW_W-1:0] low_q;
  logic [HIGH_W-1:0] high_q;
  logic              carry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q   <= '0;
      high_q  <= '0;
      carry_q <= 1'b0;
    end else if (clear_i) begin
      low_q   <= '0;
      high_q  <= '0;
      carry_q <= 1'b0;
    end else begin
      logic [LOW_W:0] low_sum;
      logic [HIGH_W-1:0] high_add;
      low_sum  = {1'b0, low_q} + (add_i ? {1'b0, value_i[LOW_W-1:0]} : '0);
      high_add = add_i ? HIGH_W'(value_i >>> LOW_W) : '0;
      low_q   <= low_sum[LOW_W-1:0];
      carry_q <= low_sum[LOW_W];
      high_q  <= high_q + high_add + HIGH_W'(carry_q);
    end
  end

  assign sum_o = {high_q, low_q};

endmodule
