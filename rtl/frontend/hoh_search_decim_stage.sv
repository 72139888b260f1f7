module hoh_search_decim_stage
  import hoh_pkg::*;
#(
    parameter int unsigned SPAN = 19,
    parameter int unsigned FACTOR = 2,
    parameter int unsigned COEFS = 6,
    parameter int unsigned LANES = 1,
    parameter logic [1:0] SET = 2'd0,
    localparam int unsigned STEPS = (LANES == 2) ? COEFS : 2 * COEFS,
    localparam int unsigned COEF_INDEX_W = 4,
    localparam int unsigned STEP_BITS = $clog2(STEPS + 1),
    localparam int unsigned STEP_W = (STEP_BITS > COEF_INDEX_W) ? STEP_BITS : COEF_INDEX_W + 1,
    localparam int unsigned COUNT_W = (FACTOR > 1) ? $clog2(FACTOR) : 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            clear_i,
    input  logic                            in_valid_i,
    input  logic              [INDEX_W-1:0] in_index_i,
    input  hoh_capture_word_t               in_word_i,
    output logic                            out_valid_o,
    output logic              [INDEX_W-1:0] out_index_o,
    output hoh_capture_word_t               out_word_o
);

  localparam int unsigned CENTER = (SPAN - 1) / 2;
  localparam int unsigned COEF_W = 16;
  localparam int unsigned PRODUCT_SHIFT = 8;
  localparam int unsigned ACC_W = 26;
  localparam int unsigned COEF_FRAC = 14;
  localparam int unsigned ROUND_SHIFT = COEF_FRAC - PRODUCT_SHIFT;
  localparam int unsigned OFFSET_W = 4;
  localparam int unsigned LOW_W = PRODUCT_SHIFT;
  localparam int unsigned PAIR_HIGH_W = SAMPLE_W - LOW_W;
  localparam int unsigned COEF_HIGH_W = COEF_W - LOW_W;

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [PAIR_HIGH_W-1:0] pair_high_t;
  typedef logic signed [LOW_W:0] low_t;
  typedef logic signed [COEF_HIGH_W-1:0] coef_high_t;
  typedef logic signed [PAIR_HIGH_W+COEF_HIGH_W-1:0] high_high_t;
  typedef logic [2*LOW_W-1:0] low_low_t;

  hoh_cplx_t                     line_q             [ SPAN];
  logic       [        SPAN-1:0] line_invalid_q;
  logic       [     COUNT_W-1:0] phase_q;
  logic                          run_q;
  logic       [      STEP_W-1:0] step_q;
  logic                          span_invalid_q;
  logic       [     INDEX_W-1:0] trigger_index_q;

  logic                          operand_valid_q;
  logic                          operand_first_q;
  logic                          operand_last_q;
  logic                          operand_imag_q;
  sample_t                       operand_pair_q     [LANES];
  coef_t                         operand_coef_q;
  logic                          product_valid_q;
  logic                          product_first_q;
  logic                          product_last_q;
  logic                          product_imag_q;
  high_high_t                    product_high_high_q[LANES];
  sample_t                       product_high_low_q [LANES];
  coef_t                         product_low_high_q [LANES];
  low_low_t                      product_low_low_q  [LANES];
  logic                          acc_done_q;
  acc_t                          acc_re_q;
  acc_t                          acc_im_q;

  logic                          trigger;
  logic       [COEF_INDEX_W-1:0] coef_index;
  logic       [    OFFSET_W-1:0] coef_offset;
  coef_t                         coef_code;
  logic                          step_imag;
  pair_high_t                    pair_high          [LANES];
  low_t                          pair_low           [LANES];
  coef_high_t                    coef_high;
  low_t                          coef_low;
  sample_t                       pair_sum           [LANES];
  acc_t                          product_scaled     [LANES];

  // delay line and decimation phase
  assign trigger = in_valid_i && (phase_q == COUNT_W'(FACTOR - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < SPAN; i++) begin
        line_q[i] <= '0;
      end
      line_invalid_q <= '1;
      phase_q        <= '0;
    end else if (clear_i) begin
      line_invalid_q <= '1;
      phase_q        <= '0;
    end else if (in_valid_i) begin
      line_q[0] <= in_word_i.value;
      for (int i = 1; i < SPAN; i++) begin
        line_q[i] <= line_q[i-1];
      end
      line_invalid_q <= {line_invalid_q[SPAN-2:0], in_word_i.invalid};
      phase_q        <= (phase_q == COUNT_W'(FACTOR - 1)) ? '0 : phase_q + 1'b1;
    end
  end

  // step sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q           <= 1'b0;
      step_q          <= '0;
      trigger_index_q <= '0;
    end else if (clear_i) begin
      run_q  <= 1'b0;
      step_q <= '0;
    end else if (trigger) begin
      run_q           <= 1'b1;
      step_q          <= '0;
      trigger_index_q <= in_index_i;
    end else if (run_q) begin
      run_q  <= (step_q != STEP_W'(STEPS - 1));
      step_q <= step_q + 1'b1;
    end
  end

  // span flag, taken once the triggering sample is in the line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_invalid_q <= 1'b1;
    end else if (run_q && step_q == '0) begin
      span_invalid_q <= |line_invalid_q;
    end
  end

  // operand select and pre-add
  if (LANES == 2) begin : g_parallel
    assign coef_index = step_q[COEF_INDEX_W-1:0];
    assign step_imag  = 1'b0;
  end else begin : g_serial
    assign coef_index = step_q[COEF_INDEX_W:1];
    assign step_imag  = step_q[0];
  end

  hoh_search_decim_rom u_rom (
      .index_i ({SET, coef_index}),
      .offset_o(coef_offset),
      .code_o  (coef_code)
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : g_pair
    logic imag;
    logic signed [SAMPLE_W:0] near_value;
    logic signed [SAMPLE_W:0] far_value;
    logic signed [SAMPLE_W:0] sum;

    assign imag = (LANES == 2) ? (lane == 1) : step_imag;

    always_comb begin
      near_value = '0;
      far_value  = '0;
      for (int i = 0; i < SPAN; i++) begin
        if (i + int'(coef_offset) == CENTER) begin
          near_value = imag ? (SAMPLE_W + 1)'(line_q[i].im) : (SAMPLE_W + 1)'(line_q[i].re);
        end
        if (i == CENTER + int'(coef_offset)) begin
          far_value = imag ? (SAMPLE_W + 1)'(line_q[i].im) : (SAMPLE_W + 1)'(line_q[i].re);
        end
      end
      sum = near_value + far_value;
    end

    // the halved pair sum always fits one sample word
    assign pair_sum[lane] = sample_t'(sum >>> 1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operand_valid_q <= 1'b0;
      operand_first_q <= 1'b0;
      operand_last_q  <= 1'b0;
      operand_imag_q  <= 1'b0;
      operand_coef_q  <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        operand_pair_q[lane] <= '0;
      end
    end else begin
      operand_valid_q <= run_q && !clear_i;
      if (run_q) begin
        operand_first_q <= (step_q == '0) || (LANES == 1 && step_q == STEP_W'(1));
        operand_last_q  <= (step_q == STEP_W'(STEPS - 1));
        operand_imag_q  <= step_imag;
        operand_coef_q  <= coef_code;
        for (int lane = 0; lane < LANES; lane++) begin
          operand_pair_q[lane] <= pair_sum[lane];
        end
      end
    end
  end

  // multiply, as partials of the pair halves by the coefficient halves
  for (genvar lane = 0; lane < LANES; lane++) begin : g_halves
    assign pair_high[lane] = operand_pair_q[lane][SAMPLE_W-1:LOW_W];
    assign pair_low[lane]  = {1'b0, operand_pair_q[lane][LOW_W-1:0]};
  end

  assign coef_high = operand_coef_q[COEF_W-1:LOW_W];
  assign coef_low  = {1'b0, operand_coef_q[LOW_W-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_valid_q <= 1'b0;
      product_first_q <= 1'b0;
      product_last_q  <= 1'b0;
      product_imag_q  <= 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        product_high_high_q[lane] <= '0;
        product_high_low_q[lane]  <= '0;
        product_low_high_q[lane]  <= '0;
        product_low_low_q[lane]   <= '0;
      end
    end else begin
      product_valid_q <= operand_valid_q && !clear_i;
      if (operand_valid_q) begin
        product_first_q <= operand_first_q;
        product_last_q  <= operand_last_q;
        product_imag_q  <= operand_imag_q;
        for (int lane = 0; lane < LANES; lane++) begin
          product_high_high_q[lane] <= pair_high[lane] * coef_high;
          product_high_low_q[lane]  <= pair_high[lane] * coef_low;
          product_low_high_q[lane]  <= pair_low[lane] * coef_high;
          product_low_low_q[lane]   <= pair_low[lane] * coef_low;
        end
      end
    end
  end

  // accumulate
  // Both operands split at the product shift, so the shifted product equals the sum of the
  // partials exactly, with only the product of the two low halves shifted.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_scale
    assign product_scaled[lane] = (ACC_W'(product_high_high_q[lane]) <<< LOW_W)
        + ACC_W'(product_high_low_q[lane]) + ACC_W'(product_low_high_q[lane])
        + ACC_W'(product_low_low_q[lane] >> LOW_W);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_re_q   <= '0;
      acc_im_q   <= '0;
      acc_done_q <= 1'b0;
    end else begin
      acc_done_q <= product_valid_q && product_last_q && !clear_i;
      if (product_valid_q) begin
        if (LANES == 2) begin
          acc_re_q <= (product_first_q ? '0 : acc_re_q) + product_scaled[0];
          acc_im_q <= (product_first_q ? '0 : acc_im_q) + product_scaled[LANES-1];
        end else if (product_imag_q) begin
          acc_im_q <= (product_first_q ? '0 : acc_im_q) + product_scaled[0];
        end else begin
          acc_re_q <= (product_first_q ? '0 : acc_re_q) + product_scaled[0];
        end
      end
    end
  end

  // round and saturate
  function automatic sample_t round_saturate(acc_t value);
    acc_t rounded;
    rounded = (value + acc_t'(1 << (ROUND_SHIFT - 1))) >>> ROUND_SHIFT;
    if (rounded > acc_t'(2 ** (SAMPLE_W - 1) - 1)) begin
      return sample_t'(2 ** (SAMPLE_W - 1) - 1);
    end else if (rounded < -acc_t'(2 ** (SAMPLE_W - 1))) begin
      return sample_t'(-(2 ** (SAMPLE_W - 1)));
    end
    return sample_t'(rounded);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_o <= 1'b0;
      out_index_o <= '0;
      out_word_o  <= '0;
    end else begin
      out_valid_o <= acc_done_q && !clear_i;
      if (acc_done_q) begin
        out_index_o         <= trigger_index_q;
        out_word_o.invalid  <= span_invalid_q;
        out_word_o.value.re <= round_saturate(acc_re_q);
        out_word_o.value.im <= round_saturate(acc_im_q);
      end
    end
  end

endmodule
