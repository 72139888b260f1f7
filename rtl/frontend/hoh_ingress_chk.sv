module hoh_ingress_chk
  import hoh_pkg::*;
#(
    parameter int unsigned COUNTERS = 4,
    parameter int unsigned COUNT_W  = 32
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          soft_reset_i,
    input logic                                          s_axis_tvalid_i,
    input logic                                          s_axis_tready_o,
    input logic              [        31:0]              s_axis_tdata_i,
    input logic              [         0:0]              s_axis_tuser_i,
    input logic                                          timebase_start_i,
    input logic                                          timebase_tick_i,
    input logic                                          ingress_sample_valid_o,
    input logic              [ INDEX_W-1:0]              ingress_sample_index_o,
    input hoh_capture_word_t                             ingress_sample_word_o,
    input logic              [COUNTERS-1:0][COUNT_W-1:0] count_q,
    input logic              [COUNTERS-1:0][COUNT_W-1:0] count_next_q,
    input logic              [COUNTERS-1:0]              count_full_q
);

  logic               last_valid_q;
  logic [INDEX_W-1:0] last_index_q;

  // last published index, forgotten when the carrier restarts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      last_index_q <= '0;
    end else if (soft_reset_i || timebase_start_i) begin
      last_valid_q <= 1'b0;
    end else if (ingress_sample_valid_o) begin
      last_valid_q <= 1'b1;
      last_index_q <= ingress_sample_index_o;
    end
  end

  // axi4-stream source rules
  a_tvalid_hold :
  assert property (@(posedge clk) rst_n && s_axis_tvalid_i && !s_axis_tready_o |=>
      !rst_n || s_axis_tvalid_i);

  a_tdata_hold :
  assert property (@(posedge clk) rst_n && s_axis_tvalid_i && !s_axis_tready_o |=>
      !rst_n || ($stable(
      s_axis_tdata_i
  ) && $stable(
      s_axis_tuser_i
  )));

  a_tdata_known :
  assert property (@(posedge clk) rst_n && s_axis_tvalid_i |-> !$isunknown(
      {s_axis_tdata_i, s_axis_tuser_i}
  ));

  // no transfer while in reset
  a_ready_reset :
  assert property (@(posedge clk) !rst_n || soft_reset_i |-> !s_axis_tready_o);

  // one sample per tick period, index steps by one
  a_one_per_period :
  assert property (@(posedge clk) rst_n |-> ingress_sample_valid_o == $past(
      timebase_tick_i && !soft_reset_i
  ));

  a_index_step :
  assert property (@(posedge clk) rst_n && !soft_reset_i && ingress_sample_valid_o &&
      last_valid_q |->
      ingress_sample_index_o == last_index_q + INDEX_W'(1));

  a_value_known :
  assert property (@(posedge clk) rst_n && ingress_sample_valid_o &&
      !ingress_sample_word_o.invalid |->
      !$isunknown(
      ingress_sample_word_o.value
  ));

  // counters step by one, stop at all ones and clear on soft reset
  for (genvar i = 0; i < COUNTERS; i++) begin : g_count
    a_count_ahead :
    assert property (@(posedge clk) rst_n |->
        count_next_q[i] == count_q[i] + COUNT_W'(1'b1) && count_full_q[i] == &count_q[i]);

    a_count_step :
    assert property (@(posedge clk) rst_n && !soft_reset_i |=> !rst_n || count_q[i] == $past(
        count_q[i]
    ) || count_q[i] == $past(
        count_q[i]
    ) + COUNT_W'(1'b1));

    a_count_full_hold :
    assert property (@(posedge clk) rst_n && !soft_reset_i && &count_q[i] |=> !rst_n || &count_q[i]);

    a_count_clear :
    assert property (@(posedge clk) rst_n && soft_reset_i |=> !rst_n || count_q[i] == '0);
  end

endmodule

bind hoh_ingress hoh_ingress_chk #(
    .COUNTERS(COUNTERS),
    .COUNT_W (COUNT_W)
) u_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .soft_reset_i          (soft_reset_i),
    .s_axis_tvalid_i       (s_axis_tvalid_i),
    .s_axis_tready_o       (s_axis_tready_o),
    .s_axis_tdata_i        (s_axis_tdata_i),
    .s_axis_tuser_i        (s_axis_tuser_i),
    .timebase_start_i      (timebase_start_i),
    .timebase_tick_i       (timebase_tick_i),
    .ingress_sample_valid_o(ingress_sample_valid_o),
    .ingress_sample_index_o(ingress_sample_index_o),
    .ingress_sample_word_o (ingress_sample_word_o),
    .count_q               (count_q),
    .count_next_q          (count_next_q),
    .count_full_q          (count_full_q)
);
