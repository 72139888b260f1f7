module hoh_sss_sweep
  import hoh_pkg::*;
  import hoh_sss_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       clear_i,
    input  logic                                       start_i,
    input  logic       [             1:0]              position_i,
    input  logic                                       set_i,
    input  logic       [     SSS_LEN-1:0]              root_signs_i,
    input  hoh_sss_z_t [             1:0][SSS_LEN-1:0] z_i,
    output logic                                       cand_rd_en_o,
    output logic       [ CAND_ADDR_W-1:0]              cand_rd_addr_o,
    input  logic       [     SSS_LEN-1:0]              cand_rd_data_i,
    output logic                                       issuing_o,
    output logic                                       drained_o,
    output logic       [SSS_METRIC_W-1:0]              best_metric_o,
    output logic       [SSS_METRIC_W-1:0]              second_metric_o,
    output logic       [ CAND_ADDR_W-1:0]              best_candidate_o,
    output logic       [             1:0]              best_position_o
);

  localparam int unsigned STAGES = 12;
  localparam int unsigned TERM_W = Z_W + 1;
  localparam int unsigned L2_W = TERM_W + 2;
  localparam int unsigned L4_W = TERM_W + 4;
  localparam int unsigned SUM_W = TERM_W + 6;

  typedef struct packed {
    logic                   set;
    logic [1:0]             position;
    logic [CAND_ADDR_W-1:0] candidate;
  } tag_t;

  // issue
  logic issuing_q;
  logic [CAND_ADDR_W-1:0] count_q;
  logic [1:0] position_q;
  logic set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing_q <= 1'b0;
      count_q <= '0;
      position_q <= '0;
      set_q <= 1'b0;
    end else if (clear_i) begin
      issuing_q <= 1'b0;
      count_q   <= '0;
    end else if (start_i && !issuing_q) begin
      issuing_q <= 1'b1;
      count_q <= '0;
      position_q <= position_i;
      set_q <= set_i;
    end else if (issuing_q) begin
      count_q <= count_q + 1'b1;
      if (count_q == CAND_ADDR_W'(CANDIDATES - 1)) issuing_q <= 1'b0;
    end
  end

  assign issuing_o = issuing_q;
  assign cand_rd_en_o = issuing_q;
  assign cand_rd_addr_o = count_q;

  // tag pipeline
  logic [STAGES-1:0] valid_q;
  tag_t [STAGES-1:0] tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      tag_q   <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], issuing_q && !clear_i};
      tag_q   <= {tag_q[STAGES-2:0], tag_t'({set_q, position_q, count_q})};
      if (clear_i) valid_q <= '0;
    end
  end

  assign drained_o = !issuing_q && valid_q == '0;

  // signs of the candidate for the root
  logic [SSS_LEN-1:0] signs_q;

  always_ff @(posedge clk) begin
    if (valid_q[0]) signs_q <= cand_rd_data_i ^ root_signs_i;
  end

  // signed terms
  logic signed [TERM_W-1:0] term_re_q[SSS_LEN];
  logic signed [TERM_W-1:0] term_im_q[SSS_LEN];

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int n = 0; n < SSS_LEN; n++) begin
        term_re_q[n] <= signs_q[n] ? -TERM_W'(z_i[tag_q[1].set][n].re) :
            TERM_W'(z_i[tag_q[1].set][n].re);
        term_im_q[n] <= signs_q[n] ? -TERM_W'(z_i[tag_q[1].set][n].im) :
            TERM_W'(z_i[tag_q[1].set][n].im);
      end
    end
  end

  // adder tree, two levels per stage
  localparam int unsigned GROUPS4 = (SSS_LEN + 3) / 4;
  localparam int unsigned GROUPS16 = (GROUPS4 + 3) / 4;
  logic signed [ L2_W-1:0] sum4_re_q [ GROUPS4];
  logic signed [ L2_W-1:0] sum4_im_q [ GROUPS4];
  logic signed [ L4_W-1:0] sum16_re_q[GROUPS16];
  logic signed [ L4_W-1:0] sum16_im_q[GROUPS16];
  logic signed [SUM_W-1:0] sum_re_q;
  logic signed [SUM_W-1:0] sum_im_q;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int g = 0; g < GROUPS4; g++) begin
        logic signed [L2_W-1:0] accumulate_re;
        logic signed [L2_W-1:0] accumulate_im;
        accumulate_re = '0;
        accumulate_im = '0;
        for (int i = 0; i < 4; i++) begin
          if (4 * g + i < SSS_LEN) begin
            accumulate_re = accumulate_re + L2_W'(term_re_q[4*g+i]);
            accumulate_im = accumulate_im + L2_W'(term_im_q[4*g+i]);
          end
        end
        sum4_re_q[g] <= accumulate_re;
        sum4_im_q[g] <= accumulate_im;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      for (int g = 0; g < GROUPS16; g++) begin
        logic signed [L4_W-1:0] accumulate_re;
        logic signed [L4_W-1:0] accumulate_im;
        accumulate_re = '0;
        accumulate_im = '0;
        for (int i = 0; i < 4; i++) begin
          if (4 * g + i < GROUPS4) begin
            accumulate_re = accumulate_re + L4_W'(sum4_re_q[4*g+i]);
            accumulate_im = accumulate_im + L4_W'(sum4_im_q[4*g+i]);
          end
        end
        sum16_re_q[g] <= accumulate_re;
        sum16_im_q[g] <= accumulate_im;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      logic signed [SUM_W-1:0] accumulate_re;
      logic signed [SUM_W-1:0] accumulate_im;
      accumulate_re = '0;
      accumulate_im = '0;
      for (int i = 0; i < GROUPS16; i++) begin
        accumulate_re = accumulate_re + SUM_W'(sum16_re_q[i]);
        accumulate_im = accumulate_im + SUM_W'(sum16_im_q[i]);
      end
      sum_re_q <= accumulate_re;
      sum_im_q <= accumulate_im;
    end
  end

  // magnitude squared of the sum, each square split into three small products
  localparam int unsigned MAG_W = SUM_W - SUM_SHIFT - 2;
  localparam int unsigned LOW_W = 10;
  localparam int unsigned HIGH_W = MAG_W - LOW_W;
  localparam int unsigned SQUARE_W = 2 * MAG_W;
  localparam int unsigned HALF_W = SQUARE_W / 2;
  logic [1:0][MAG_W-1:0] magnitude_q;
  logic [1:0][2*HIGH_W-1:0] high_square_q;
  logic [1:0][MAG_W-1:0] cross_q;
  logic [1:0][2*LOW_W-1:0] low_square_q;
  logic [1:0][2*HIGH_W-1:0] high_part_q;
  logic [1:0][LOW_W+MAG_W:0] rest_q;
  logic [1:0][SQUARE_W-1:0] square_q;
  logic [HALF_W:0] metric_low_q;
  logic [1:0][SQUARE_W-HALF_W-1:0] metric_high_q;
  logic [SSS_METRIC_W-1:0] metric_q;

  function automatic logic [MAG_W-1:0] magnitude(logic signed [SUM_W-1:0] value);
    logic signed [SUM_W-1:0] shifted;
    shifted = value >>> SUM_SHIFT;
    return MAG_W'(shifted < 0 ? -shifted : shifted);
  endfunction

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      magnitude_q[0] <= magnitude(sum_re_q);
      magnitude_q[1] <= magnitude(sum_im_q);
    end
    if (valid_q[6]) begin
      for (int part = 0; part < 2; part++) begin
        high_square_q[part] <= magnitude_q[part][MAG_W-1:LOW_W] * magnitude_q[part][MAG_W-1:LOW_W];
        cross_q[part] <= magnitude_q[part][MAG_W-1:LOW_W] * magnitude_q[part][LOW_W-1:0];
        low_square_q[part] <= magnitude_q[part][LOW_W-1:0] * magnitude_q[part][LOW_W-1:0];
      end
    end
    if (valid_q[7]) begin
      for (int part = 0; part < 2; part++) begin
        high_part_q[part] <= high_square_q[part];
        rest_q[part] <= {cross_q[part], (LOW_W + 1)'(0)} + (LOW_W + MAG_W + 1)'(low_square_q[part]);
      end
    end
    if (valid_q[8]) begin
      for (int part = 0; part < 2; part++) begin
        square_q[part][2*LOW_W-1:0] <= rest_q[part][2*LOW_W-1:0];
        square_q[part][SQUARE_W-1:2*LOW_W] <= high_part_q[part] +
            (SQUARE_W - 2 * LOW_W)'(rest_q[part][LOW_W+MAG_W:2*LOW_W]);
      end
    end
    if (valid_q[9]) begin
      metric_low_q <= (HALF_W + 1)'(square_q[0][HALF_W-1:0]) +
          (HALF_W + 1)'(square_q[1][HALF_W-1:0]);
      metric_high_q[0] <= square_q[0][SQUARE_W-1:HALF_W];
      metric_high_q[1] <= square_q[1][SQUARE_W-1:HALF_W];
    end
    if (valid_q[10]) begin
      metric_q[HALF_W-1:0] <= metric_low_q[HALF_W-1:0];
      metric_q[SSS_METRIC_W-1:HALF_W] <= (SSS_METRIC_W - HALF_W)'(metric_high_q[0]) +
          (SSS_METRIC_W - HALF_W)'(metric_high_q[1]) +
          (SSS_METRIC_W - HALF_W)'(metric_low_q[HALF_W]);
    end
  end

  // best and second best over candidates and positions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_metric_o <= '0;
      second_metric_o <= '0;
      best_candidate_o <= '0;
      best_position_o <= '0;
    end else if (clear_i) begin
      best_metric_o <= '0;
      second_metric_o <= '0;
      best_candidate_o <= '0;
      best_position_o <= '0;
    end else if (valid_q[11]) begin
      if (metric_q > best_metric_o) begin
        best_metric_o <= metric_q;
        second_metric_o <= best_metric_o;
        best_candidate_o <= tag_q[11].candidate;
        best_position_o <= tag_q[11].position;
      end else if (metric_q > second_metric_o) begin
        second_metric_o <= metric_q;
      end
    end
  end

endmodule
