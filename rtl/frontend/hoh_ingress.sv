module hoh_ingress
  import hoh_pkg::*;
#(
    localparam int unsigned COUNT_W = 32
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            soft_reset_i,
    input  logic                            enable_i,
    input  logic                            s_axis_tvalid_i,
    output logic                            s_axis_tready_o,
    input  logic              [       31:0] s_axis_tdata_i,
    input  logic              [        0:0] s_axis_tuser_i,
    input  logic                            timebase_start_i,
    input  logic                            timebase_running_i,
    input  logic                            timebase_tick_i,
    input  logic              [INDEX_W-1:0] timebase_index_i,
    output logic                            ingress_beat_o,
    output logic                            ingress_sample_valid_o,
    output logic              [INDEX_W-1:0] ingress_sample_index_o,
    output hoh_capture_word_t               ingress_sample_word_o,
    output logic              [COUNT_W-1:0] ingress_gap_count_o,
    output logic              [COUNT_W-1:0] ingress_overrun_count_o,
    output logic              [COUNT_W-1:0] ingress_overflow_count_o,
    output logic              [COUNT_W-1:0] ingress_discard_count_o
);

  localparam int unsigned COUNT_GAP = 0;
  localparam int unsigned COUNT_OVERRUN = 1;
  localparam int unsigned COUNT_OVERFLOW = 2;
  localparam int unsigned COUNT_DISCARD = 3;
  localparam int unsigned COUNTERS = 4;

  logic                                          ready_q;
  logic                                          period_seen_q;
  logic                                          period_overrun_q;
  hoh_capture_word_t                             period_word_q;
  logic              [ INDEX_W-1:0]              period_index_q;
  logic                                          sample_valid_q;
  logic              [ INDEX_W-1:0]              sample_index_q;
  hoh_capture_word_t                             sample_word_q;

  logic                                          beat;
  logic                                          period_open;
  logic                                          keep;
  logic                                          discard;
  logic                                          first_beat;
  logic                                          overrun;
  hoh_capture_word_t                             beat_word;
  hoh_capture_word_t                             closed_word;
  logic                                          gap;

  logic              [COUNTERS-1:0][COUNT_W-1:0] count_q;
  logic              [COUNTERS-1:0][COUNT_W-1:0] count_next_q;
  logic              [COUNTERS-1:0]              count_full_q;
  logic              [COUNTERS-1:0]              count_event;

  // handshake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= enable_i && !soft_reset_i;
    end
  end

  assign s_axis_tready_o = ready_q && !soft_reset_i;
  assign beat = s_axis_tvalid_i && s_axis_tready_o;
  assign ingress_beat_o = beat;

  // period assignment
  assign period_open = timebase_tick_i || timebase_start_i;
  assign keep = beat && (timebase_running_i || timebase_start_i);
  assign discard = beat && !keep;
  assign first_beat = keep && (period_open || !period_seen_q);
  assign overrun = keep && !period_open && period_seen_q;
  assign beat_word.invalid = s_axis_tuser_i[0];
  assign beat_word.value = s_axis_tdata_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_seen_q <= 1'b0;
      period_overrun_q <= 1'b0;
      period_word_q <= '0;
      period_index_q <= '0;
    end else if (soft_reset_i) begin
      period_seen_q <= 1'b0;
      period_overrun_q <= 1'b0;
      period_word_q <= '0;
      period_index_q <= '0;
    end else begin
      if (period_open) begin
        period_seen_q <= keep;
        period_overrun_q <= 1'b0;
        period_index_q <= timebase_index_i;
      end else if (keep) begin
        period_seen_q <= 1'b1;
        period_overrun_q <= period_overrun_q || period_seen_q;
      end
      if (first_beat) begin
        period_word_q <= beat_word;
      end
    end
  end

  // publish at period close
  assign gap = !period_seen_q;
  assign closed_word.invalid = gap || period_overrun_q || period_word_q.invalid;
  assign closed_word.value = gap ? '0 : period_word_q.value;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_valid_q <= 1'b0;
      sample_index_q <= '0;
      sample_word_q  <= '0;
    end else if (soft_reset_i) begin
      sample_valid_q <= 1'b0;
      sample_index_q <= '0;
      sample_word_q  <= '0;
    end else begin
      sample_valid_q <= timebase_tick_i;
      if (timebase_tick_i) begin
        sample_index_q <= period_index_q;
        sample_word_q  <= closed_word;
      end
    end
  end

  assign ingress_sample_valid_o = sample_valid_q;
  assign ingress_sample_index_o = sample_index_q;
  assign ingress_sample_word_o = sample_word_q;

  // saturating counters
  // Each counter holds its incremented value and full flag a cycle ahead, so only the event and a
  // select follow the stream input. The held value is refilled from count_q + 2, not from itself,
  // because synthesis folds an enabled increment into a carry chain behind the enable.
  assign count_event[COUNT_GAP] = timebase_tick_i && gap;
  assign count_event[COUNT_OVERRUN] = overrun;
  assign count_event[COUNT_OVERFLOW] = first_beat && s_axis_tuser_i[0];
  assign count_event[COUNT_DISCARD] = discard;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      count_next_q <= {COUNTERS{COUNT_W'(1'b1)}};
      count_full_q <= '0;
    end else if (soft_reset_i) begin
      count_q <= '0;
      count_next_q <= {COUNTERS{COUNT_W'(1'b1)}};
      count_full_q <= '0;
    end else begin
      for (int i = 0; i < COUNTERS; i++) begin
        if (count_event[i] && !count_full_q[i]) begin
          count_q[i] <= count_next_q[i];
          count_next_q[i] <= count_q[i] + COUNT_W'(2'd2);
          count_full_q[i] <= &count_next_q[i];
        end
      end
    end
  end

  assign ingress_gap_count_o = count_q[COUNT_GAP];
  assign ingress_overrun_count_o = count_q[COUNT_OVERRUN];
  assign ingress_overflow_count_o = count_q[COUNT_OVERFLOW];
  assign ingress_discard_count_o = count_q[COUNT_DISCARD];

endmodule
