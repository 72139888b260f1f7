module ingress_counts_formal
  import hoh_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               soft_reset,
    input logic               enable,
    input logic               tvalid,
    input logic [       31:0] tdata,
    input logic [        0:0] tuser,
    input logic               timebase_start,
    input logic               timebase_running,
    input logic               timebase_tick,
    input logic [INDEX_W-1:0] timebase_index
);

  localparam int unsigned COUNTERS = 4;
  localparam int unsigned COUNT_W = 32;

  logic [COUNTERS-1:0][COUNT_W-1:0] counts;

  hoh_ingress dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .soft_reset_i            (soft_reset),
      .enable_i                (enable),
      .s_axis_tvalid_i         (tvalid),
      .s_axis_tready_o         (),
      .s_axis_tdata_i          (tdata),
      .s_axis_tuser_i          (tuser),
      .timebase_start_i        (timebase_start),
      .timebase_running_i      (timebase_running),
      .timebase_tick_i         (timebase_tick),
      .timebase_index_i        (timebase_index),
      .ingress_beat_o          (),
      .ingress_sample_valid_o  (),
      .ingress_sample_index_o  (),
      .ingress_sample_word_o   (),
      .ingress_gap_count_o     (counts[0]),
      .ingress_overrun_count_o (counts[1]),
      .ingress_overflow_count_o(counts[2]),
      .ingress_discard_count_o (counts[3])
  );

  // one cycle of history, kept by hand for the solver
  logic                             past_valid_q;
  logic                             past_checked_q;
  logic                             past_soft_reset_q;
  logic [COUNTERS-1:0][COUNT_W-1:0] past_counts_q;

  // the proof starts in reset
  initial past_valid_q = 1'b0;

  always_ff @(posedge clk) begin
    past_valid_q <= 1'b1;
    past_checked_q <= past_valid_q && rst_n;
    past_soft_reset_q <= soft_reset;
    past_counts_q <= counts;
  end

  always_comb begin
    if (!past_valid_q) assume (!rst_n);
  end

  always_comb begin
    if (past_valid_q && rst_n) begin
      for (int i = 0; i < COUNTERS; i++) begin
        assert (dut.count_next_q[i] == counts[i] + COUNT_W'(1'b1));
        assert (dut.count_full_q[i] == &counts[i]);
      end
    end
    if (past_checked_q && rst_n) begin
      for (int i = 0; i < COUNTERS; i++) begin
        if (past_soft_reset_q) begin
          assert (counts[i] == '0);
        end else begin
          assert (counts[i] == past_counts_q[i] || counts[i] == past_counts_q[i] + COUNT_W'(1'b1));
          if (&past_counts_q[i]) assert (&counts[i]);
        end
      end
    end
  end

endmodule
