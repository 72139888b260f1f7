module hoh_search_decim_chk
  import hoh_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  soft_reset_i,
    input hoh_bw_e               bw_i,
    input logic                  ingress_sample_valid_i,
    input logic                  decim_sample_valid_o,
    input logic    [INDEX_W-1:0] decim_sample_index_o
);

  a_bw_known :
  assert property (@(posedge clk) rst_n |->
      bw_i inside {BW_1M4, BW_3M, BW_5M, BW_10M, BW_15M, BW_20M});

  // bandwidth changes only under soft reset
  a_bw_stable :
  assert property (@(posedge clk) rst_n && !soft_reset_i && !$past(soft_reset_i) |-> $stable(bw_i));

  // one search sample per 176 cycles at most
  // cycles since the last output, 151 once none lies within the spacing or after a soft reset
  logic [7:0] since_output_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_output_q <= 8'd151;
    end else if (soft_reset_i) begin
      since_output_q <= 8'd151;
    end else if (decim_sample_valid_o) begin
      since_output_q <= 8'd1;
    end else if (since_output_q < 8'd151) begin
      since_output_q <= since_output_q + 8'd1;
    end
  end

  a_output_spacing :
  assert property (@(posedge clk) rst_n && !soft_reset_i && decim_sample_valid_o |->
      since_output_q == 8'd151);

  // labels advance by the decimation factor
  logic [INDEX_W-1:0] last_index_q;
  logic               seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_index_q <= '0;
      seen_q       <= 1'b0;
    end else if (soft_reset_i) begin
      seen_q <= 1'b0;
    end else if (decim_sample_valid_o) begin
      last_index_q <= decim_sample_index_o;
      seen_q       <= 1'b1;
    end
  end

  a_label_step :
  assert property (@(posedge clk) rst_n && !soft_reset_i && decim_sample_valid_o && seen_q |->
      decim_sample_index_o - last_index_q == INDEX_W'(bw_fft_points(
      bw_i
  ) >> 7));

  logic unused_inputs;
  assign unused_inputs = ingress_sample_valid_i;

endmodule

bind hoh_search_decim hoh_search_decim_chk u_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .soft_reset_i          (soft_reset_i),
    .bw_i                  (bw_i),
    .ingress_sample_valid_i(ingress_sample_valid_i),
    .decim_sample_valid_o  (decim_sample_valid_o),
    .decim_sample_index_o  (decim_sample_index_o)
);
