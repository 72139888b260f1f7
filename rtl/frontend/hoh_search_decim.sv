module hoh_search_decim
  import hoh_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            soft_reset_i,
    input  hoh_bw_e                         bw_i,
    input  logic                            ingress_sample_valid_i,
    input  logic              [INDEX_W-1:0] ingress_sample_index_i,
    input  hoh_capture_word_t               ingress_sample_word_i,
    output logic                            decim_sample_valid_o,
    output logic              [INDEX_W-1:0] decim_sample_index_o,
    output hoh_capture_word_t               decim_sample_word_o
);

  localparam int unsigned INDEX_LOW_W = INDEX_W / 2;
  localparam int unsigned HALFBAND_SPAN = 19;
  localparam int unsigned HALFBAND_COEFS = 6;
  localparam int unsigned THIRDBAND_SPAN = 17;
  localparam int unsigned THIRDBAND_COEFS = 7;
  localparam int unsigned BAND_SPAN = 31;
  localparam int unsigned BAND_COEFS = 15;
  localparam int unsigned HALFBAND_DELAY = (HALFBAND_SPAN - 1) / 2;
  localparam int unsigned THIRDBAND_DELAY = (THIRDBAND_SPAN - 1) / 2;
  localparam int unsigned BAND_DELAY = (BAND_SPAN - 1) / 2;
  localparam logic [1:0] SET_HALFBAND = 2'd0;
  localparam logic [1:0] SET_THIRDBAND = 2'd1;
  localparam logic [1:0] SET_BAND = 2'd2;

  // group delay in native samples, each stage's half span times its input spacing
  function automatic int unsigned group_delay(hoh_bw_e bw);
    case (bw)
      BW_1M4:  return 0;
      BW_3M:   return HALFBAND_DELAY + BAND_DELAY * 2;
      BW_5M:   return HALFBAND_DELAY * (1 + 2) + BAND_DELAY * 4;
      BW_10M:  return HALFBAND_DELAY * (1 + 2 + 4) + BAND_DELAY * 8;
      BW_15M:  return THIRDBAND_DELAY + HALFBAND_DELAY * (3 + 6) + BAND_DELAY * 12;
      default: return HALFBAND_DELAY * (1 + 2 + 4 + 8) + BAND_DELAY * 16;
    endcase
  endfunction

  typedef struct packed {
    logic               valid;
    logic [INDEX_W-1:0] index;
    hoh_capture_word_t  word;
  } stage_bus_t;

  stage_bus_t                           ingress_bus;
  stage_bus_t                           first_in;
  stage_bus_t                           third_in;
  stage_bus_t                           half2_in;
  stage_bus_t                           half3_in;
  stage_bus_t                           half4_in;
  stage_bus_t                           half1_out;
  stage_bus_t                           third_out;
  stage_bus_t                           half2_out;
  stage_bus_t                           half3_out;
  stage_bus_t                           half4_out;
  stage_bus_t                           band_in;
  stage_bus_t                           band_out;
  stage_bus_t                           chain_out;

  logic                                 use_half1;
  logic                                 use_third;
  logic                                 use_half2;
  logic                                 use_half3;
  logic                                 use_half4;

  stage_bus_t                           tail_q;
  logic       [          INDEX_LOW_W:0] low_q;
  logic       [INDEX_W-INDEX_LOW_W-1:0] delay_high_q;
  logic       [            INDEX_W-1:0] delay;

  assign ingress_bus.valid = ingress_sample_valid_i;
  assign ingress_bus.index = ingress_sample_index_i;
  assign ingress_bus.word = ingress_sample_word_i;

  // stage routing per bandwidth
  assign use_half1 = (bw_i == BW_20M);
  assign use_third = (bw_i == BW_15M);
  assign use_half2 = (bw_i == BW_20M) || (bw_i == BW_10M);
  assign use_half3 = use_half2 || use_third || (bw_i == BW_5M);
  assign use_half4 = use_half3 || (bw_i == BW_3M);

  always_comb begin
    first_in = ingress_bus;
    first_in.valid = ingress_bus.valid && use_half1;
    third_in = ingress_bus;
    third_in.valid = ingress_bus.valid && use_third;
    half2_in = use_half1 ? half1_out : ingress_bus;
    half2_in.valid = half2_in.valid && use_half2;
    half3_in = use_half2 ? half2_out : (use_third ? third_out : ingress_bus);
    half3_in.valid = half3_in.valid && use_half3;
    half4_in = use_half3 ? half3_out : ingress_bus;
    half4_in.valid = half4_in.valid && use_half4;
    band_in = half4_out;
    band_in.valid = half4_out.valid && use_half4;
    chain_out = use_half4 ? band_out : ingress_bus;
  end

  // stages
  hoh_search_decim_stage #(
      .SPAN  (HALFBAND_SPAN),
      .FACTOR(2),
      .COEFS (HALFBAND_COEFS),
      .LANES (2),
      .SET   (SET_HALFBAND)
  ) u_half1 (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_i    (soft_reset_i),
      .in_valid_i (first_in.valid),
      .in_index_i (first_in.index),
      .in_word_i  (first_in.word),
      .out_valid_o(half1_out.valid),
      .out_index_o(half1_out.index),
      .out_word_o (half1_out.word)
  );

  hoh_search_decim_stage #(
      .SPAN  (THIRDBAND_SPAN),
      .FACTOR(3),
      .COEFS (THIRDBAND_COEFS),
      .LANES (2),
      .SET   (SET_THIRDBAND)
  ) u_third (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_i    (soft_reset_i),
      .in_valid_i (third_in.valid),
      .in_index_i (third_in.index),
      .in_word_i  (third_in.word),
      .out_valid_o(third_out.valid),
      .out_index_o(third_out.index),
      .out_word_o (third_out.word)
  );

  hoh_search_decim_stage #(
      .SPAN  (HALFBAND_SPAN),
      .FACTOR(2),
      .COEFS (HALFBAND_COEFS),
      .LANES (1),
      .SET   (SET_HALFBAND)
  ) u_half2 (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_i    (soft_reset_i),
      .in_valid_i (half2_in.valid),
      .in_index_i (half2_in.index),
      .in_word_i  (half2_in.word),
      .out_valid_o(half2_out.valid),
      .out_index_o(half2_out.index),
      .out_word_o (half2_out.word)
  );

  hoh_search_decim_stage #(
      .SPAN  (HALFBAND_SPAN),
      .FACTOR(2),
      .COEFS (HALFBAND_COEFS),
      .LANES (1),
      .SET   (SET_HALFBAND)
  ) u_half3 (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_i    (soft_reset_i),
      .in_valid_i (half3_in.valid),
      .in_index_i (half3_in.index),
      .in_word_i  (half3_in.word),
      .out_valid_o(half3_out.valid),
      .out_index_o(half3_out.index),
      .out_word_o (half3_out.word)
  );

  hoh_search_decim_stage #(
      .SPAN  (HALFBAND_SPAN),
      .FACTOR(2),
      .COEFS (HALFBAND_COEFS),
      .LANES (1),
      .SET   (SET_HALFBAND)
  ) u_half4 (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_i    (soft_reset_i),
      .in_valid_i (half4_in.valid),
      .in_index_i (half4_in.index),
      .in_word_i  (half4_in.word),
      .out_valid_o(half4_out.valid),
      .out_index_o(half4_out.index),
      .out_word_o (half4_out.word)
  );

  // the band stage stops the data subcarriers outside the centre 72 before the window energy
  hoh_search_decim_stage #(
      .SPAN  (BAND_SPAN),
      .FACTOR(1),
      .COEFS (BAND_COEFS),
      .LANES (1),
      .SET   (SET_BAND)
  ) u_band (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_i    (soft_reset_i),
      .in_valid_i (band_in.valid),
      .in_index_i (band_in.index),
      .in_word_i  (band_in.word),
      .out_valid_o(band_out.valid),
      .out_index_o(band_out.index),
      .out_word_o (band_out.word)
  );

  // aligned index, subtracted in two halves
  assign delay = INDEX_W'(group_delay(bw_i));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= '0;
      low_q <= '0;
      delay_high_q <= '0;
    end else begin
      tail_q.valid <= chain_out.valid && !soft_reset_i;
      if (chain_out.valid) begin
        tail_q.index <= chain_out.index;
        tail_q.word <= chain_out.word;
        low_q <= {1'b0, chain_out.index[INDEX_LOW_W-1:0]} - {1'b0, delay[INDEX_LOW_W-1:0]};
        delay_high_q <= delay[INDEX_W-1:INDEX_LOW_W];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decim_sample_valid_o <= 1'b0;
      decim_sample_index_o <= '0;
      decim_sample_word_o  <= '0;
    end else begin
      decim_sample_valid_o <= tail_q.valid && !soft_reset_i;
      if (tail_q.valid) begin
        decim_sample_index_o <= {
          tail_q.index[INDEX_W-1:INDEX_LOW_W] - delay_high_q
              - (INDEX_W - INDEX_LOW_W)'(low_q[INDEX_LOW_W]),
          low_q[INDEX_LOW_W-1:0]
        };
        decim_sample_word_o <= tail_q.word;
      end
    end
  end

endmodule
