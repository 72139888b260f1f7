module hoh_fft_stage
  import hoh_fft_pkg::*;
  import hoh_fft_twiddle_pkg::*;
#(
    parameter int unsigned STAGE = 1
) (
    input  logic            clk,
    input  logic            rst_n,
    input  fft_ctrl_t       in_ctrl_i,
    input  fft_cplx_t [1:0] in_data_i,
    output fft_ctrl_t       out_ctrl_o,
    output fft_cplx_t [1:0] out_data_o
);

  // Stage STAGE pairs beats SPAN apart, so a job of 2^LOG_POINTS_MIN points or more uses it and
  // a shorter one passes through the same delay line unchanged.
  localparam int unsigned BIT = LANE_STAGES - STAGE;
  localparam int unsigned SPAN = 2 ** BIT;
  localparam int unsigned LOG_POINTS_MIN = LOG_POINTS_MAX + 1 - STAGE;
  localparam bit ROTATES = STAGE % 2 == 0;
  localparam int unsigned WORD_W = CTRL_W + 2 * $bits(fft_cplx_t);

  function automatic logic signed [DATA_W-1:0] half_sum(logic signed [DATA_W-1:0] a,
                                                        logic signed [DATA_W-1:0] b);
    logic signed [DATA_W:0] sum;
    sum = (DATA_W + 1)'(a) + (DATA_W + 1)'(b) + (DATA_W + 1)'(1);
    return DATA_W'(sum >>> 1);
  endfunction

  function automatic logic signed [DATA_W-1:0] half_difference(logic signed [DATA_W-1:0] a,
                                                               logic signed [DATA_W-1:0] b);
    logic signed [DATA_W:0] difference;
    difference = (DATA_W + 1)'(a) - (DATA_W + 1)'(b) + (DATA_W + 1)'(1);
    return DATA_W'(difference >>> 1);
  endfunction

  // input beat count
  logic [BEAT_W-1:0] in_beat_q;
  logic [BEAT_W-1:0] in_beat;
  logic              butterfly;

  assign in_beat = in_ctrl_i.first ? '0 : in_beat_q;
  assign butterfly = in_ctrl_i.valid && in_ctrl_i.log_points >= LOG_POINTS_W'(LOG_POINTS_MIN)
      && in_beat[BIT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_beat_q <= '0;
    end else if (in_ctrl_i.valid) begin
      in_beat_q <= in_beat + 1'b1;
    end
  end

  // feedback delay line, idle beats write zero so no unknown word reaches the memory
  fft_ctrl_t              line_ctrl;
  fft_cplx_t [       1:0] line_data;
  fft_cplx_t [       1:0] line_in_data;
  logic                   line_primed;
  logic      [WORD_W-1:0] line_out;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      if (butterfly) begin
        line_in_data[lane].re = half_difference(line_data[lane].re, in_data_i[lane].re);
        line_in_data[lane].im = half_difference(line_data[lane].im, in_data_i[lane].im);
      end else if (in_ctrl_i.valid) begin
        line_in_data[lane] = in_data_i[lane];
      end else begin
        line_in_data[lane] = '0;
      end
    end
  end

  hoh_fft_delay #(
      .DELAY(SPAN),
      .WIDTH(WORD_W)
  ) u_line (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_data_i   ({in_ctrl_i, line_in_data}),
      .out_data_o  (line_out),
      .out_primed_o(line_primed)
  );

  assign {line_ctrl, line_data} = line_out;

  // butterfly output
  fft_ctrl_t       butterfly_ctrl_q;
  fft_cplx_t [1:0] butterfly_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      butterfly_ctrl_q <= '0;
    end else if (line_primed) begin
      butterfly_ctrl_q <= line_ctrl;
    end else begin
      butterfly_ctrl_q <= '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (butterfly) begin
        butterfly_data_q[lane].re <= half_sum(line_data[lane].re, in_data_i[lane].re);
        butterfly_data_q[lane].im <= half_sum(line_data[lane].im, in_data_i[lane].im);
      end else begin
        butterfly_data_q[lane] <= line_data[lane];
      end
    end
  end

  // output beat count
  logic [BEAT_W-1:0] out_beat_q;
  logic [BEAT_W-1:0] out_beat;
  logic              out_active;

  assign out_beat = butterfly_ctrl_q.first ? '0 : out_beat_q;
  assign out_active = butterfly_ctrl_q.valid
      && butterfly_ctrl_q.log_points >= LOG_POINTS_W'(LOG_POINTS_MIN);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_beat_q <= '0;
    end else if (butterfly_ctrl_q.valid) begin
      out_beat_q <= out_beat + 1'b1;
    end
  end

  if (ROTATES) begin : g_rotate
    localparam int unsigned DELAY = TWIDDLE_LATENCY + CMUL_LATENCY;
    localparam int unsigned EXPONENT_W = BIT + 3;
    localparam logic [BEAT_W-1:0] LOW_MASK = BEAT_W'(SPAN - 1);

    // twiddle exponents, the pair's two output bits against the bits still to come
    logic [EXPONENT_W-1:0] remaining     [2];
    logic [EXPONENT_W-1:0] exponent      [2];
    logic [          10:0] table_exponent[2];

    always_comb begin
      for (int lane = 0; lane < 2; lane++) begin
        remaining[lane] = (EXPONENT_W'(out_beat & LOW_MASK) << 1) | EXPONENT_W'(lane);
        exponent[lane]  = '0;
        if (out_active && out_beat[BIT]) begin
          exponent[lane] = remaining[lane] << 1;
        end
        if (out_active && out_beat[BIT+1]) begin
          exponent[lane] = exponent[lane] + remaining[lane];
        end
        // in units of 1/2048 turn
        table_exponent[lane] = '0;
        table_exponent[lane][10-:EXPONENT_W] = exponent[lane];
      end
    end

    // twiddles and multipliers
    fft_cplx_t    [1:0] data_delay_q[TWIDDLE_LATENCY];
    fft_twiddle_t       twiddle     [              2];
    fft_ctrl_t          ctrl_delay_q[          DELAY];

    always_ff @(posedge clk) begin
      data_delay_q[0] <= butterfly_data_q;
      for (int i = 1; i < TWIDDLE_LATENCY; i++) begin
        data_delay_q[i] <= data_delay_q[i-1];
      end
    end

    for (genvar lane = 0; lane < 2; lane++) begin : g_lane
      hoh_fft_twiddle #(
          .THIRDS(1'b0)
      ) u_twiddle (
          .clk          (clk),
          .in_exponent_i(table_exponent[lane]),
          .in_inverse_i (butterfly_ctrl_q.inverse),
          .out_twiddle_o(twiddle[lane])
      );

      hoh_fft_cmul u_cmul (
          .clk         (clk),
          .in_data_i   (data_delay_q[TWIDDLE_LATENCY-1][lane]),
          .in_twiddle_i(twiddle[lane]),
          .out_data_o  (out_data_o[lane])
      );
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int i = 0; i < DELAY; i++) begin
          ctrl_delay_q[i] <= '0;
        end
      end else begin
        ctrl_delay_q[0] <= butterfly_ctrl_q;
        for (int i = 1; i < DELAY; i++) begin
          ctrl_delay_q[i] <= ctrl_delay_q[i-1];
        end
      end
    end

    assign out_ctrl_o = ctrl_delay_q[DELAY-1];
  end else begin : g_swap
    // the trivial -j (or +j) of the pair's first half
    logic            swap;
    fft_ctrl_t       out_ctrl_q;
    fft_cplx_t [1:0] out_data_q;

    assign swap = out_active && out_beat[BIT] && out_beat[BIT-1];

    always_ff @(posedge clk) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (swap && !butterfly_ctrl_q.inverse) begin
          out_data_q[lane].re <= butterfly_data_q[lane].im;
          out_data_q[lane].im <= -butterfly_data_q[lane].re;
        end else if (swap) begin
          out_data_q[lane].re <= -butterfly_data_q[lane].im;
          out_data_q[lane].im <= butterfly_data_q[lane].re;
        end else begin
          out_data_q[lane] <= butterfly_data_q[lane];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_ctrl_q <= '0;
      end else begin
        out_ctrl_q <= butterfly_ctrl_q;
      end
    end

    assign out_ctrl_o = out_ctrl_q;
    assign out_data_o = out_data_q;
  end

endmodule
