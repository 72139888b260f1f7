module hoh_chan_moments
  import hoh_chan_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear_i,

    input logic        [1:0]              m1_valid_i,
    input logic        [1:0][       19:0] m1_weight_i,
    input logic signed [1:0][    TAP_W:0] m1_tap_i,
    input logic        [1:0][2*TAP_W+1:0] m1_square_i,

    output logic [29:0] weight_sum_o,
    output logic [39:0] first_magnitude_o,
    output logic [47:0] second_sum_o
);

  localparam int unsigned MOMENT_W = 48;

  logic        [         1:0]             m2_valid_q;
  logic        [         1:0][      19:0] m2_weight_q;
  logic signed [         1:0][TAP_W+11:0] m2_first_low_q;
  logic signed [         1:0][TAP_W+11:0] m2_first_high_q;
  logic        [         1:0][      31:0] m2_second_low_q;
  logic        [         1:0][      19:0] m2_second_high_q;
  logic                                   m3_valid_q;
  logic signed [        33:0]             m3_weight_q;
  logic signed [        33:0]             m3_first_q;
  logic signed [        33:0]             m3_second_low_q;
  logic signed [        33:0]             m3_second_high_q;
  logic signed [MOMENT_W-1:0]             weight_sum;
  logic signed [MOMENT_W-1:0]             first_sum;
  logic signed [MOMENT_W-1:0]             second_low_sum;
  logic signed [MOMENT_W-1:0]             second_high_sum;
  logic        [MOMENT_W+7:0]             second_sum;
  logic        [MOMENT_W-1:0]             first_magnitude;

  function automatic logic signed [33:0] first_term(logic valid, logic signed [TAP_W+11:0] low,
                                                    logic signed [TAP_W+11:0] high);
    return valid ? 34'(low) + (34'(high) <<< 10) : '0;
  endfunction

  // weighted moments
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m2_valid_q <= '0;
      m2_weight_q <= '0;
      m2_first_low_q <= '0;
      m2_first_high_q <= '0;
      m2_second_low_q <= '0;
      m2_second_high_q <= '0;
      m3_valid_q <= 1'b0;
      m3_weight_q <= '0;
      m3_first_q <= '0;
      m3_second_low_q <= '0;
      m3_second_high_q <= '0;
    end else begin
      m2_valid_q <= m1_valid_i;
      for (int lane = 0; lane < 2; lane++) begin
        logic signed [TAP_W:0] tap;
        tap = m1_tap_i[lane];
        m2_weight_q[lane] <= m1_weight_i[lane];
        // the weight's two 10-bit halves as partials, joined in the lane sum
        m2_first_low_q[lane] <= $signed({1'b0, m1_weight_i[lane][9:0]}) * tap;
        m2_first_high_q[lane] <= $signed({1'b0, m1_weight_i[lane][19:10]}) * tap;
        m2_second_low_q[lane] <= 32'(m1_weight_i[lane][15:0]) * 32'(m1_square_i[lane][15:0]);
        m2_second_high_q[lane] <= 20'(m1_weight_i[lane][19:16]) * 20'(m1_square_i[lane][15:0]);
      end
      m3_valid_q <= |m2_valid_q;
      m3_weight_q <= (m2_valid_q[0] ? 34'(m2_weight_q[0]) : '0) +
          (m2_valid_q[1] ? 34'(m2_weight_q[1]) : '0);
      m3_first_q <= first_term(
          m2_valid_q[0], m2_first_low_q[0], m2_first_high_q[0]
      ) + first_term(
          m2_valid_q[1], m2_first_low_q[1], m2_first_high_q[1]
      );
      m3_second_low_q <= (m2_valid_q[0] ? 34'(m2_second_low_q[0]) : '0) +
          (m2_valid_q[1] ? 34'(m2_second_low_q[1]) : '0);
      m3_second_high_q <= (m2_valid_q[0] ? 34'(m2_second_high_q[0]) : '0) +
          (m2_valid_q[1] ? 34'(m2_second_high_q[1]) : '0);
    end
  end

  hoh_chan_acc #(
      .WIDTH(MOMENT_W),
      .IN_W (34)
  ) u_weight (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear_i(clear_i),
      .add_i  (m3_valid_q),
      .value_i(m3_weight_q),
      .sum_o  (weight_sum)
  );

  hoh_chan_acc #(
      .WIDTH(MOMENT_W),
      .IN_W (34)
  ) u_first (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear_i(clear_i),
      .add_i  (m3_valid_q),
      .value_i(m3_first_q),
      .sum_o  (first_sum)
  );

  hoh_chan_acc #(
      .WIDTH(MOMENT_W),
      .IN_W (34)
  ) u_second_low (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear_i(clear_i),
      .add_i  (m3_valid_q),
      .value_i(m3_second_low_q),
      .sum_o  (second_low_sum)
  );

  hoh_chan_acc #(
      .WIDTH(MOMENT_W),
      .IN_W (34)
  ) u_second_high (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear_i(clear_i),
      .add_i  (m3_valid_q),
      .value_i(m3_second_high_q),
      .sum_o  (second_high_sum)
  );

  // The two parts of the second moment are joined while the search drains, low half first.
  logic [24:0] second_join_low_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_join_low_q <= '0;
      second_sum <= '0;
    end else begin
      second_join_low_q <= {1'b0, second_low_sum[23:0]} + {1'b0, second_high_sum[7:0], 16'h0000};
      second_sum <= {
        (MOMENT_W + 8 - 24)'(second_low_sum[MOMENT_W-1:24]) +
                     (MOMENT_W + 8 - 24)'(second_high_sum[MOMENT_W-1:8]) +
                     (MOMENT_W + 8 - 24)'(second_join_low_q[24]),
        second_join_low_q[23:0]
      };
    end
  end

  assign first_magnitude = first_sum[MOMENT_W-1] ? -first_sum : first_sum;
  assign weight_sum_o = weight_sum[29:0];
  assign first_magnitude_o = first_magnitude[39:0];
  assign second_sum_o = second_sum[47:0];

  // the moments fit their outputs for every window of 320 taps with 20-bit weights
  // verilator lint_off UNUSEDSIGNAL
  logic [33:0] unused_wide;
  assign unused_wide = {second_sum[55:48], first_magnitude[47:40], weight_sum[47:30]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
