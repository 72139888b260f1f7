// verilator lint_off UNUSEDSIGNAL
module hoh_sss_detect_chk
  import hoh_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  req_valid_i,
    input logic                  req_ready_o,
    input logic                  busy_o,
    input logic                  tbl_valid_i,
    input logic                  tbl_ready_o,
    input logic                  sss_result_valid_o,
    input hoh_sss_result_t       sss_result_o,
    input logic                  result_step,
    input logic                  capture_end,
    input logic                  sweep_read,
    input logic                  table_read,
    input logic                  z_write,
    input logic                  z_write_set,
    input logic                  sweep_term,
    input logic                  sweep_term_set,
    input logic                  pss_beat,
    input logic                  check_busy,
    input logic                  shift_start,
    input logic                  shift_busy,
    input logic                  check_term,
    input logic                  angle_start,
    input logic                  slope_pending,
    input logic                  channel_start,
    input logic                  channel_write,
    input logic            [5:0] channel_write_n,
    input logic                  product_issue,
    input logic            [5:0] product_n
);

  localparam int unsigned RESULT_WITHIN = 1750;

  // one detection at a time, tables only while idle
  a_request_idle :
  assert property (@(posedge clk) rst_n && req_valid_i && req_ready_o |-> !busy_o);

  a_table_idle :
  assert property (@(posedge clk) rst_n && tbl_valid_i && tbl_ready_o |-> !busy_o);

  a_one_reader :
  assert property (@(posedge clk) rst_n |-> !(sweep_read && table_read));

  // a z set is never written while the sweep reads it
  a_z_set_free :
  assert property (@(posedge clk) rst_n |->
      !(z_write && sweep_term && z_write_set == sweep_term_set));

  // The shift pass reads a bound of the check sums that is registered two cycles ahead, so the
  // sums and exponents must be still from the cycle before the pass starts.
  a_shift_settled :
  assert property (@(posedge clk) rst_n && shift_start |-> $past(!check_busy));

  // The check sums take their last term a stage after check_busy falls. The pass reads first the
  // bound registered in its start cycle, so no term may be added in that cycle.
  a_sums_settled :
  assert property (@(posedge clk) rst_n && shift_start |-> !check_term);

  a_shift_no_beat :
  assert property (@(posedge clk) rst_n && shift_busy |-> !pss_beat);

  // The angle unit takes the slope sum registered in the cycle before its start, so no slope
  // term may still be on its way into that sum then.
  a_slope_settled :
  assert property (@(posedge clk) rst_n && angle_start |-> $past(!slope_pending));

  // The products read element n of the channel in their issue cycle, so it must have been written
  // by the last channel pass in an earlier cycle.
  logic [63:0] channel_written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) channel_written_q <= '0;
    else if (channel_start) channel_written_q <= '0;
    else if (channel_write) channel_written_q[channel_write_n] <= 1'b1;
  end

  a_channel_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      product_issue |-> channel_written_q[product_n]);

  // results
  a_result_from_step :
  assert property (@(posedge clk) rst_n && sss_result_valid_o |-> $past(result_step));

  a_group_range :
  assert property (@(posedge clk) rst_n && sss_result_valid_o && sss_result_o.valid |->
      sss_result_o.group < 8'd168);

  // bounded latency from the last element to the result
  int unsigned age_q;
  logic timing_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= 0;
      timing_q <= 1'b0;
    end else if (capture_end) begin
      age_q <= 0;
      timing_q <= 1'b1;
    end else if (!busy_o || sss_result_valid_o) begin
      timing_q <= 1'b0;
    end else if (timing_q) begin
      age_q <= age_q + 1;
    end
  end

  a_result_within :
  assert property (@(posedge clk) rst_n |-> age_q < RESULT_WITHIN);

endmodule
// verilator lint_on UNUSEDSIGNAL

bind hoh_sss_detect hoh_sss_detect_chk u_hoh_sss_detect_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .req_valid_i       (req_valid_i),
    .req_ready_o       (req_ready_o),
    .busy_o            (busy_o),
    .tbl_valid_i       (tbl_valid_i),
    .tbl_ready_o       (tbl_ready_o),
    .sss_result_valid_o(sss_result_valid_o),
    .sss_result_o      (sss_result_o),
    .result_step       (state_q == ST_RESULT),
    .capture_end       (state_q == ST_CAPTURE && capture_complete),
    .sweep_read        (sweep_rd_en),
    .table_read        (tbl_take),
    .z_write           (u_products.z_valid_q[4]),
    .z_write_set       (u_products.z_pipe_set_q[4]),
    .sweep_term        (u_sweep.valid_q[1]),
    .sweep_term_set    (u_sweep.tag_q[1].set),
    .pss_beat          (beat_pss),
    .check_busy        (check_busy),
    .shift_start       (shift_start),
    .shift_busy        (u_pss.shift_busy_q),
    .check_term        (u_pss.check_term_valid_q),
    .angle_start       (u_pss.angle_start_q),
    .slope_pending     (u_pss.pipe_valid_q != '0 || u_pss.slope_term_valid_q),
    .channel_start     (channel_start),
    .channel_write     (u_pss.channel_write),
    .channel_write_n   (u_pss.pipe_n_q[2]),
    .product_issue     (z_issue_q),
    .product_n         (z_n_q)
);
