module hoh_pss_hyp
  import hoh_pkg::*;
#(
    localparam int unsigned ROOTS = 3,
    localparam int unsigned SEGMENTS = 4,
    localparam int unsigned PARTIAL_W = 32,
    localparam int unsigned ENERGY_W = 40,
    localparam int unsigned HALF_METRIC_W = 16
) (
    input logic clk,
    input logic rst_n,
    input logic clear_i,
    input logic search_band_i,
    input logic corr_valid_i,
    input logic [ENERGY_W-1:0] corr_energy_i,
    input  logic signed       [ROOTS-1:0][SEGMENTS-1:0][NUM_ANTENNAS-1:0][1:0][PARTIAL_W-1:0]
                                                    corr_partial_i,
    output logic hyp_busy_o,
    output logic hyp_valid_o,
    output logic [1:0] hyp_root_o,
    output logic [HALF_METRIC_W-1:0] hyp_metric_o,
    output logic signed [SEARCH_HYP_W-1:0] hyp_hypothesis_o
);

  localparam int unsigned RECIP_INDEX_W = 6;
  localparam int unsigned LENGTH_W = $clog2(ENERGY_W + 1);
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned WORK_W = 18;
  localparam int unsigned SUM_W = 21;
  localparam int unsigned SCALED_W = SUM_W + 8;
  localparam int unsigned SQUARE_W = 2 * SAMPLE_W;
  localparam int unsigned POWER_W = 32;
  localparam int unsigned PHASES = 10;
  localparam int unsigned STEP_W = 4;
  // replica energy stays below 2^23 and the squared terms are kept below 2^28
  localparam int unsigned ENERGY_LENGTH_OFFSET = 5;

  typedef logic signed [WORK_W-1:0] work_t;

  localparam logic signed [PARTIAL_W-1:0] WORK_MAX = 2 ** (WORK_W - 1) - 1;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [SAMPLE_W-1:0] sample_t;

  // what travels beside the data through the hypothesis pipeline
  typedef struct packed {
    logic                           first;
    logic                           last;
    logic [1:0]                     root;
    logic signed [SEARCH_HYP_W-1:0] hypothesis;
  } side_t;

  // energy length, shift and reciprocal
  logic [LENGTH_W-1:0] length;
  logic [RECIP_INDEX_W-1:0] recip_index;

  always_comb begin
    length = '0;
    for (int i = 0; i < int'(ENERGY_W); i++) begin
      if (corr_energy_i[i]) begin
        length = LENGTH_W'(i + 1);
      end
    end
  end

  // mantissa bits below the leading one
  assign recip_index = RECIP_INDEX_W'((corr_energy_i << (LENGTH_W'(ENERGY_W) - length))
      >> (ENERGY_W - 1 - RECIP_INDEX_W));

  logic                   norm_valid_q;
  logic [   LENGTH_W-1:0] length_q;
  logic [    SHIFT_W-1:0] shift_q;
  logic [RECIP_INDEX_W:0] recip_index_q;
  logic [           15:0] recip_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid_q  <= 1'b0;
      length_q      <= '0;
      shift_q       <= '0;
      recip_index_q <= '0;
    end else begin
      norm_valid_q <= corr_valid_i && !clear_i;
      if (corr_valid_i) begin
        length_q <= length;
        shift_q       <= (length <= LENGTH_W'(ENERGY_LENGTH_OFFSET)) ? '0
            : SHIFT_W'((length - LENGTH_W'(ENERGY_LENGTH_OFFSET - 1)) >> 1);
        recip_index_q <= {search_band_i, recip_index};
      end
    end
  end

  logic [15:0] recip_code;

  hoh_pss_search_recip u_recip (
      .index_i(recip_index_q),
      .recip_o(recip_code)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_q <= '0;
    end else if (norm_valid_q) begin
      recip_q <= recip_code;
    end
  end

  // sequencer: per root one load phase, then hypotheses -4 to +4
  logic              run_q;
  logic [       1:0] root_q;
  logic [STEP_W-1:0] phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q   <= 1'b0;
      root_q  <= '0;
      phase_q <= '0;
    end else if (clear_i) begin
      run_q   <= 1'b0;
      root_q  <= '0;
      phase_q <= '0;
    end else if (norm_valid_q) begin
      run_q   <= 1'b1;
      root_q  <= '0;
      phase_q <= '0;
    end else if (run_q) begin
      if (phase_q == STEP_W'(PHASES - 1)) begin
        phase_q <= '0;
        root_q  <= root_q + 1'b1;
        run_q   <= (root_q != 2'(ROOTS - 1));
      end else begin
        phase_q <= phase_q + 1'b1;
      end
    end
  end

  // shifted partials of one root
  function automatic work_t shift_partial(logic signed [PARTIAL_W-1:0] value,
                                          logic [SHIFT_W-1:0] shift);
    logic signed [PARTIAL_W-1:0] shifted;
    shifted = value >>> shift;
    if (shifted > WORK_MAX) begin
      return work_t'(WORK_MAX);
    end else if (shifted < -WORK_MAX - 1) begin
      return work_t'(-WORK_MAX - 1);
    end
    return work_t'(shifted);
  endfunction

  work_t work_q[SEGMENTS][NUM_ANTENNAS][2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SEGMENTS; s++) begin
        for (int a = 0; a < NUM_ANTENNAS; a++) begin
          work_q[s][a][0] <= '0;
          work_q[s][a][1] <= '0;
        end
      end
    end else if (run_q && phase_q == '0) begin
      for (int r = 0; r < ROOTS; r++) begin
        if (root_q == 2'(r)) begin
          for (int s = 0; s < SEGMENTS; s++) begin
            for (int a = 0; a < NUM_ANTENNAS; a++) begin
              for (int c = 0; c < 2; c++) begin
                work_q[s][a][c] <= shift_partial(corr_partial_i[r][s][a][c], shift_q);
              end
            end
          end
        end
      end
    end
  end

  // rotation by a multiple of pi/4: quarter turns by swap and negate, odd eighths by (1 + j)
  function automatic logic [2*SUM_W-1:0] rotate(work_t re, work_t im, logic [2:0] eighths);
    sum_t x;
    sum_t y;
    sum_t rotated_re;
    sum_t rotated_im;
    x = SUM_W'(re);
    y = SUM_W'(im);
    case (eighths[2:1])
      2'd0: begin
        rotated_re = x;
        rotated_im = y;
      end
      2'd1: begin
        rotated_re = -y;
        rotated_im = x;
      end
      2'd2: begin
        rotated_re = -x;
        rotated_im = -y;
      end
      default: begin
        rotated_re = y;
        rotated_im = -x;
      end
    endcase
    if (eighths[0]) begin
      return {rotated_re + rotated_im, rotated_re - rotated_im};
    end
    return {rotated_im, rotated_re};
  endfunction

  logic                           rotate_valid_q;
  side_t                          rotate_side_q;
  logic                           rotate_odd_q;
  sum_t                           rotated_q      [SEGMENTS][NUM_ANTENNAS][2];
  logic signed [SEARCH_HYP_W-1:0] hypothesis;

  assign hypothesis = $signed(phase_q) - SEARCH_HYP_W'(5);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotate_valid_q <= 1'b0;
      rotate_side_q  <= '0;
      rotate_odd_q   <= 1'b0;
      for (int s = 0; s < SEGMENTS; s++) begin
        for (int a = 0; a < NUM_ANTENNAS; a++) begin
          rotated_q[s][a][0] <= '0;
          rotated_q[s][a][1] <= '0;
        end
      end
    end else begin
      rotate_valid_q <= run_q && phase_q != '0 && !clear_i;
      if (run_q && phase_q != '0) begin
        rotate_side_q.first      <= (phase_q == STEP_W'(1));
        rotate_side_q.last       <= (phase_q == STEP_W'(PHASES - 1));
        rotate_side_q.root       <= root_q;
        rotate_side_q.hypothesis <= hypothesis;
        rotate_odd_q             <= hypothesis[0];
        for (int s = 0; s < SEGMENTS; s++) begin
          for (int a = 0; a < NUM_ANTENNAS; a++) begin
            // segment s turns back by h * s eighths
            {rotated_q[s][a][1], rotated_q[s][a][0]} <= rotate(
                work_q[s][a][0], work_q[s][a][1], 3'(-(int'(hypothesis) * s))
            );
          end
        end
      end
    end
  end

  // even and odd eighth sums
  logic  split_valid_q;
  side_t split_side_q;
  sum_t  even_q        [NUM_ANTENNAS][2];
  sum_t  odd_q         [NUM_ANTENNAS][2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_valid_q <= 1'b0;
      split_side_q  <= '0;
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        for (int c = 0; c < 2; c++) begin
          even_q[a][c] <= '0;
          odd_q[a][c]  <= '0;
        end
      end
    end else begin
      split_valid_q <= rotate_valid_q && !clear_i;
      if (rotate_valid_q) begin
        split_side_q <= rotate_side_q;
        for (int a = 0; a < NUM_ANTENNAS; a++) begin
          for (int c = 0; c < 2; c++) begin
            if (rotate_odd_q) begin
              even_q[a][c] <= rotated_q[0][a][c] + rotated_q[2][a][c];
              odd_q[a][c]  <= rotated_q[1][a][c] + rotated_q[3][a][c];
            end else begin
              even_q[a][c] <= (rotated_q[0][a][c] + rotated_q[1][a][c])
                  + (rotated_q[2][a][c] + rotated_q[3][a][c]);
              odd_q[a][c] <= '0;
            end
          end
        end
      end
    end
  end

  // odd sum times 181/256, then the hypothesis correlation
  logic                       scale_valid_q;
  side_t                      scale_side_q;
  sum_t                       scale_even_q  [NUM_ANTENNAS][2];
  logic signed [SCALED_W-1:0] scale_odd_q   [NUM_ANTENNAS][2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_valid_q <= 1'b0;
      scale_side_q  <= '0;
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        for (int c = 0; c < 2; c++) begin
          scale_even_q[a][c] <= '0;
          scale_odd_q[a][c]  <= '0;
        end
      end
    end else begin
      scale_valid_q <= split_valid_q && !clear_i;
      if (split_valid_q) begin
        scale_side_q <= split_side_q;
        for (int a = 0; a < NUM_ANTENNAS; a++) begin
          for (int c = 0; c < 2; c++) begin
            scale_even_q[a][c] <= even_q[a][c];
            scale_odd_q[a][c]  <= ((SCALED_W'(odd_q[a][c]) <<< 7) + (SCALED_W'(odd_q[a][c]) <<< 5))
                + ((SCALED_W'(odd_q[a][c]) <<< 4) + (SCALED_W'(odd_q[a][c]) <<< 2))
                + SCALED_W'(odd_q[a][c]) + SCALED_W'(128);
          end
        end
      end
    end
  end

  function automatic sample_t saturate_sample(logic signed [SCALED_W-1:0] value);
    if (value > SCALED_W'(2 ** (SAMPLE_W - 1) - 1)) begin
      return sample_t'(2 ** (SAMPLE_W - 1) - 1);
    end else if (value < -SCALED_W'(2 ** (SAMPLE_W - 1) - 1)) begin
      return sample_t'(-(2 ** (SAMPLE_W - 1) - 1));
    end
    return sample_t'(value);
  endfunction

  logic    corr_valid_q;
  side_t   corr_side_q;
  sample_t corr_q       [NUM_ANTENNAS][2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_valid_q <= 1'b0;
      corr_side_q  <= '0;
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        corr_q[a][0] <= '0;
        corr_q[a][1] <= '0;
      end
    end else begin
      corr_valid_q <= scale_valid_q && !clear_i;
      if (scale_valid_q) begin
        corr_side_q <= scale_side_q;
        for (int a = 0; a < NUM_ANTENNAS; a++) begin
          for (int c = 0; c < 2; c++) begin
            corr_q[a][c] <=
                saturate_sample(SCALED_W'(scale_even_q[a][c]) + (scale_odd_q[a][c] >>> 8));
          end
        end
      end
    end
  end

  // squares
  logic                 square_valid_q;
  side_t                square_side_q;
  logic  [SQUARE_W-1:0] square_q       [NUM_ANTENNAS][2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_valid_q <= 1'b0;
      square_side_q  <= '0;
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        square_q[a][0] <= '0;
        square_q[a][1] <= '0;
      end
    end else begin
      square_valid_q <= corr_valid_q && !clear_i;
      if (corr_valid_q) begin
        square_side_q <= corr_side_q;
        for (int a = 0; a < NUM_ANTENNAS; a++) begin
          for (int c = 0; c < 2; c++) begin
            square_q[a][c] <= SQUARE_W'(corr_q[a][c] * corr_q[a][c]);
          end
        end
      end
    end
  end

  // half power per antenna, then the antenna sum
  logic                power_valid_q;
  side_t               power_side_q;
  logic  [POWER_W-2:0] antenna_power_q[NUM_ANTENNAS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_valid_q <= 1'b0;
      power_side_q  <= '0;
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        antenna_power_q[a] <= '0;
      end
    end else begin
      power_valid_q <= square_valid_q && !clear_i;
      if (square_valid_q) begin
        power_side_q <= square_side_q;
        for (int a = 0; a < NUM_ANTENNAS; a++) begin
          antenna_power_q[a] <= (POWER_W - 1)'(({1'b0, square_q[a][0]} + {1'b0, square_q[a][1]}) >> 1);
        end
      end
    end
  end

  logic                sum_valid_q;
  side_t               sum_side_q;
  logic  [POWER_W-1:0] sum_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_q <= 1'b0;
      sum_side_q  <= '0;
      sum_q       <= '0;
    end else begin
      sum_valid_q <= power_valid_q && !clear_i;
      if (power_valid_q) begin
        sum_side_q <= power_side_q;
        sum_q      <= {1'b0, antenna_power_q[0]} + {1'b0, antenna_power_q[1]};
      end
    end
  end

  // best hypothesis per root; ties keep the lower hypothesis
  logic                           best_valid_q;
  logic        [             1:0] best_root_q;
  logic        [     POWER_W-1:0] best_power_q;
  logic signed [SEARCH_HYP_W-1:0] best_hypothesis_q;
  logic        [     POWER_W-1:0] running_power_q;
  logic signed [SEARCH_HYP_W-1:0] running_hypothesis_q;
  logic                           take;

  assign take = sum_side_q.first || (sum_q > running_power_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_power_q      <= '0;
      running_hypothesis_q <= '0;
      best_valid_q         <= 1'b0;
      best_root_q          <= '0;
      best_power_q         <= '0;
      best_hypothesis_q    <= '0;
    end else begin
      best_valid_q <= sum_valid_q && sum_side_q.last && !clear_i;
      if (sum_valid_q) begin
        if (take) begin
          running_power_q      <= sum_q;
          running_hypothesis_q <= sum_side_q.hypothesis;
        end
        if (sum_side_q.last) begin
          best_root_q       <= sum_side_q.root;
          best_power_q      <= take ? sum_q : running_power_q;
          best_hypothesis_q <= take ? sum_side_q.hypothesis : running_hypothesis_q;
        end
      end
    end
  end

  // normalization: leading-one mantissa times the energy reciprocal
  localparam int unsigned POWER_LENGTH_W = $clog2(POWER_W + 1);
  localparam int unsigned RIGHT_W = 7;

  logic [POWER_LENGTH_W-1:0] power_length;
  logic [              15:0] power_top;

  always_comb begin
    power_length = '0;
    for (int i = 0; i < int'(POWER_W); i++) begin
      if (best_power_q[i]) begin
        power_length = POWER_LENGTH_W'(i + 1);
      end
    end
  end

  assign power_top = 16'((best_power_q << (POWER_LENGTH_W'(POWER_W) - power_length)) >> 16);

  logic                           mant_valid_q;
  logic        [             1:0] mant_root_q;
  logic signed [SEARCH_HYP_W-1:0] mant_hypothesis_q;
  logic        [            15:0] mant_q;
  logic        [     RIGHT_W-1:0] right_q;
  logic                           mant_zero_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mant_valid_q      <= 1'b0;
      mant_root_q       <= '0;
      mant_hypothesis_q <= '0;
      mant_q            <= '0;
      right_q           <= '0;
      mant_zero_q       <= 1'b1;
    end else begin
      mant_valid_q <= best_valid_q && !clear_i;
      if (best_valid_q) begin
        mant_root_q       <= best_root_q;
        mant_hypothesis_q <= best_hypothesis_q;
        mant_zero_q       <= (length_q == '0) || (power_length == '0);
        if (power_length > POWER_LENGTH_W'(16)) begin
          mant_q <= power_top;
          right_q <= RIGHT_W'(length_q) + RIGHT_W'(20) - RIGHT_W'({shift_q, 1'b0})
              - RIGHT_W'(power_length - POWER_LENGTH_W'(16));
        end else begin
          mant_q  <= best_power_q[15:0];
          right_q <= RIGHT_W'(length_q) + RIGHT_W'(20) - RIGHT_W'({shift_q, 1'b0});
        end
      end
    end
  end

  logic                           product_valid_q;
  logic        [             1:0] product_root_q;
  logic signed [SEARCH_HYP_W-1:0] product_hypothesis_q;
  logic        [            31:0] product_q;
  logic        [     RIGHT_W-1:0] product_right_q;
  logic                           product_zero_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_valid_q      <= 1'b0;
      product_root_q       <= '0;
      product_hypothesis_q <= '0;
      product_q            <= '0;
      product_right_q      <= '0;
      product_zero_q       <= 1'b1;
    end else begin
      product_valid_q <= mant_valid_q && !clear_i;
      if (mant_valid_q) begin
        product_root_q       <= mant_root_q;
        product_hypothesis_q <= mant_hypothesis_q;
        product_q            <= mant_q * recip_q;
        product_right_q      <= right_q;
        product_zero_q       <= mant_zero_q;
      end
    end
  end

  // rounding add, then the shift and the limit in the next stage
  logic                           round_valid_q;
  logic        [             1:0] round_root_q;
  logic signed [SEARCH_HYP_W-1:0] round_hypothesis_q;
  logic        [            32:0] round_sum_q;
  logic        [     RIGHT_W-1:0] round_right_q;
  logic                           round_zero_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_valid_q      <= 1'b0;
      round_root_q       <= '0;
      round_hypothesis_q <= '0;
      round_sum_q        <= '0;
      round_right_q      <= '0;
      round_zero_q       <= 1'b1;
    end else begin
      round_valid_q <= product_valid_q && !clear_i;
      if (product_valid_q) begin
        round_root_q       <= product_root_q;
        round_hypothesis_q <= product_hypothesis_q;
        round_right_q      <= product_right_q;
        round_zero_q       <= product_zero_q || product_right_q >= RIGHT_W'(33);
        if (product_right_q == '0) begin
          round_sum_q <= {1'b0, product_q};
        end else begin
          round_sum_q <= {1'b0, product_q} + (33'd1 << (product_right_q - 1'b1));
        end
      end
    end
  end

  logic [32:0] rounded;

  assign rounded = round_sum_q >> round_right_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hyp_valid_o      <= 1'b0;
      hyp_root_o       <= '0;
      hyp_metric_o     <= '0;
      hyp_hypothesis_o <= '0;
    end else begin
      hyp_valid_o <= round_valid_q && !clear_i;
      if (round_valid_q) begin
        hyp_root_o       <= round_root_q;
        hyp_hypothesis_o <= round_hypothesis_q;
        if (round_zero_q) begin
          hyp_metric_o <= '0;
        end else if (rounded > 33'(2 ** HALF_METRIC_W - 1)) begin
          hyp_metric_o <= '1;
        end else begin
          hyp_metric_o <= HALF_METRIC_W'(rounded);
        end
      end
    end
  end

  assign hyp_busy_o = run_q || rotate_valid_q || split_valid_q || scale_valid_q || corr_valid_q
      || square_valid_q || power_valid_q || sum_valid_q || best_valid_q || mant_valid_q
      || product_valid_q || round_valid_q;

endmodule
