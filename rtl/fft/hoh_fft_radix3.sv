module hoh_fft_radix3
  import hoh_fft_pkg::*;
  import hoh_fft_twiddle_pkg::*;
(
    input  logic             clk,
    input  logic             in_split_i,
    input  logic             in_inverse_i,
    input  logic      [10:0] in_bin_i,
    input  fft_cplx_t [ 1:0] in_part0_i,
    input  fft_cplx_t [ 1:0] in_part1_i,
    input  fft_cplx_t [ 1:0] in_part2_i,
    output fft_cplx_t [ 1:0] out_sum_o
);

  localparam int unsigned POINTS = 1536;
  localparam int unsigned DELAY = TWIDDLE_LATENCY + CMUL_LATENCY;
  localparam int unsigned SUM_W = DATA_W + 2;

  // X[k] = (A0[k mod 512] + W^k A1[k mod 512] + W^2k A2[k mod 512]) / 4 with W = W_1536
  logic [10:0] bin[2];
  logic [11:0] double_bin[2];
  logic [10:0] double_exponent[2];

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      bin[lane] = in_bin_i | 11'(lane);
      double_bin[lane] = {bin[lane], 1'b0};
      if (double_bin[lane] >= 12'(POINTS)) begin
        double_exponent[lane] = 11'(double_bin[lane] - 12'(POINTS));
      end else begin
        double_exponent[lane] = 11'(double_bin[lane]);
      end
    end
  end

  // delays beside the twiddle tables and multipliers
  fft_cplx_t [1:0] part0_delay_q[          DELAY];
  fft_cplx_t [1:0] part1_delay_q[TWIDDLE_LATENCY];
  fft_cplx_t [1:0] part2_delay_q[TWIDDLE_LATENCY];
  logic            split_delay_q[          DELAY];

  always_ff @(posedge clk) begin
    part0_delay_q[0] <= in_part0_i;
    split_delay_q[0] <= in_split_i;
    for (int i = 1; i < DELAY; i++) begin
      part0_delay_q[i] <= part0_delay_q[i-1];
      split_delay_q[i] <= split_delay_q[i-1];
    end
    part1_delay_q[0] <= in_part1_i;
    part2_delay_q[0] <= in_part2_i;
    for (int i = 1; i < TWIDDLE_LATENCY; i++) begin
      part1_delay_q[i] <= part1_delay_q[i-1];
      part2_delay_q[i] <= part2_delay_q[i-1];
    end
  end

  fft_cplx_t [1:0] rotated1;
  fft_cplx_t [1:0] rotated2;

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    fft_twiddle_t twiddle1;
    fft_twiddle_t twiddle2;

    hoh_fft_twiddle #(
        .THIRDS(1'b1)
    ) u_twiddle1 (
        .clk          (clk),
        .in_exponent_i(bin[lane]),
        .in_inverse_i (in_inverse_i),
        .out_twiddle_o(twiddle1)
    );

    hoh_fft_twiddle #(
        .THIRDS(1'b1)
    ) u_twiddle2 (
        .clk          (clk),
        .in_exponent_i(double_exponent[lane]),
        .in_inverse_i (in_inverse_i),
        .out_twiddle_o(twiddle2)
    );

    hoh_fft_cmul u_cmul1 (
        .clk         (clk),
        .in_data_i   (part1_delay_q[TWIDDLE_LATENCY-1][lane]),
        .in_twiddle_i(twiddle1),
        .out_data_o  (rotated1[lane])
    );

    hoh_fft_cmul u_cmul2 (
        .clk         (clk),
        .in_data_i   (part2_delay_q[TWIDDLE_LATENCY-1][lane]),
        .in_twiddle_i(twiddle2),
        .out_data_o  (rotated2[lane])
    );
  end

  // three-term sum, scaled by 1/4
  function automatic logic signed [DATA_W-1:0] quarter_sum(
      logic signed [DATA_W-1:0] a, logic signed [DATA_W-1:0] b, logic signed [DATA_W-1:0] c);
    logic signed [SUM_W-1:0] sum;
    sum = SUM_W'(a) + SUM_W'(b) + SUM_W'(c) + SUM_W'(2);
    return DATA_W'(sum >>> 2);
  endfunction

  fft_cplx_t [1:0] out_sum_q;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (split_delay_q[DELAY-1]) begin
        out_sum_q[lane].re <= quarter_sum(
            part0_delay_q[DELAY-1][lane].re, rotated1[lane].re, rotated2[lane].re
        );
        out_sum_q[lane].im <= quarter_sum(
            part0_delay_q[DELAY-1][lane].im, rotated1[lane].im, rotated2[lane].im
        );
      end else begin
        out_sum_q[lane] <= part0_delay_q[DELAY-1][lane];
      end
    end
  end

  assign out_sum_o = out_sum_q;

endmodule
