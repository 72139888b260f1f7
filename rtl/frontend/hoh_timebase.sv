module hoh_timebase
  import hoh_pkg::*;
#(
    localparam int unsigned TICK_PHASE_W = 8,
    localparam int unsigned FRAME_POS_W  = 19,
    localparam int unsigned PPS_COUNT_W  = 32
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         soft_reset_i,
    input  logic                                         enable_i,
    input  hoh_bw_e                                      bw_i,
    input  logic    [     INDEX_W-1:0]                   index_preload_i,
    input  logic                                         ingress_timebase_beat_i,
    input  logic                                         pps_sync_i,
    output logic                                         timebase_start_o,
    output logic                                         timebase_running_o,
    output logic                                         timebase_tick_o,
    output logic    [     INDEX_W-1:0]                   timebase_index_o,
    output logic    [TICK_PHASE_W-1:0]                   timebase_phase_o,
    output logic    [ FRAME_POS_W-1:0]                   timebase_frame_pos_o,
    output logic                                         timebase_frame_wrap_o,
    output hoh_bw_e                                      timebase_bw_o,
    output logic                                         timebase_pps_o,
    output logic    [             1:0]                   timebase_pps_valid_o,
    output logic    [             1:0][     INDEX_W-1:0] timebase_pps_index_o,
    output logic    [             1:0][TICK_PHASE_W-1:0] timebase_pps_phase_o,
    output logic    [ PPS_COUNT_W-1:0]                   timebase_pps_count_o
);

  // cycles from the 1PPS input pin to the edge seen here: two synchronizer flops
  localparam int unsigned PPS_DELAY = 2;
  localparam int unsigned LOW_W = INDEX_W / 2;
  localparam int unsigned HIGH_W = INDEX_W - LOW_W;
  localparam int unsigned PATTERN_W = 2;

  // period length, 15 MHz runs 15, 15, 14
  function automatic logic [TICK_PHASE_W-1:0] period_length(hoh_bw_e bw,
                                                            logic [PATTERN_W-1:0] pattern);
    if (bw == BW_15M && pattern == PATTERN_W'(2)) begin
      return TICK_PHASE_W'(14);
    end
    return TICK_PHASE_W'(bw_cycles_per_sample(bw));
  endfunction

  // phase of the phase-setting beat
  function automatic logic [TICK_PHASE_W-1:0] half_period(hoh_bw_e bw);
    return TICK_PHASE_W'(bw_cycles_per_sample(bw) >> 1);
  endfunction

  // samples per 10 ms, less one
  function automatic logic [FRAME_POS_W-1:0] frame_last(hoh_bw_e bw);
    case (bw)
      BW_1M4:  return FRAME_POS_W'(19_199);
      BW_3M:   return FRAME_POS_W'(38_399);
      BW_5M:   return FRAME_POS_W'(76_799);
      BW_10M:  return FRAME_POS_W'(153_599);
      BW_15M:  return FRAME_POS_W'(230_399);
      default: return FRAME_POS_W'(307_199);
    endcase
  endfunction

  logic                                         enabled_q;
  logic                                         running_q;
  hoh_bw_e                                      bw_q;
  logic    [   PATTERN_W-1:0]                   pattern_q;
  logic    [TICK_PHASE_W-1:0]                   length_last_q;
  logic    [TICK_PHASE_W-1:0]                   prev_length_q;
  logic    [TICK_PHASE_W-1:0]                   phase_q;
  logic                                         tick_q;
  logic    [     INDEX_W-1:0]                   index_q;
  logic    [     INDEX_W-1:0]                   prev_index_q;
  logic    [         LOW_W:0]                   next_low_q;
  logic    [      HIGH_W-1:0]                   next_high_q;
  logic    [ FRAME_POS_W-1:0]                   frame_pos_q;
  logic                                         frame_last_q;
  logic                                         frame_wrap_q;
  logic                                         pps_level_q;
  logic                                         pps_armed_q;
  logic                                         pps_q;
  logic    [             1:0]                   pps_valid_q;
  logic    [             1:0][     INDEX_W-1:0] pps_index_q;
  logic    [             1:0][TICK_PHASE_W-1:0] pps_phase_q;
  logic    [ PPS_COUNT_W-1:0]                   pps_count_q;

  logic                                         load;
  logic                                         start;
  logic                                         active;
  logic                                         period_end;
  logic    [   PATTERN_W-1:0]                   pattern_next;
  logic    [TICK_PHASE_W-1:0]                   length_next;
  logic                                         pps_edge;
  logic                                         pps_early;
  logic    [     INDEX_W-1:0]                   pps_capture_index;
  logic    [TICK_PHASE_W-1:0]                   pps_capture_phase;

  // control
  assign load = enable_i && !enabled_q;
  assign start = enabled_q && !running_q && ingress_timebase_beat_i;
  assign active = running_q || start;
  assign period_end = running_q && (phase_q == length_last_q);
  assign pattern_next = (bw_q == BW_15M && pattern_q != PATTERN_W'(2)) ? pattern_q + PATTERN_W'(1) : '0;
  assign length_next = period_length(bw_q, pattern_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enabled_q <= 1'b0;
      running_q <= 1'b0;
    end else if (soft_reset_i) begin
      enabled_q <= 1'b0;
      running_q <= 1'b0;
    end else begin
      enabled_q <= enable_i;
      running_q <= enable_i && active;
    end
  end

  // tick phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bw_q <= BW_20M;
      pattern_q <= '0;
      length_last_q <= '0;
      prev_length_q <= '0;
      phase_q <= '0;
      tick_q <= 1'b0;
    end else if (soft_reset_i) begin
      bw_q <= BW_20M;
      pattern_q <= '0;
      length_last_q <= '0;
      prev_length_q <= '0;
      phase_q <= '0;
      tick_q <= 1'b0;
    end else begin
      tick_q <= period_end;
      if (load) begin
        bw_q <= bw_i;
        pattern_q <= '0;
        length_last_q <= period_length(bw_i, '0) - TICK_PHASE_W'(1);
        prev_length_q <= period_length(bw_i, '0);
        phase_q <= half_period(bw_i);
      end else if (period_end) begin
        pattern_q <= pattern_next;
        length_last_q <= length_next - TICK_PHASE_W'(1);
        prev_length_q <= length_last_q + TICK_PHASE_W'(1);
        phase_q <= '0;
      end else if (running_q || start) begin
        phase_q <= phase_q + TICK_PHASE_W'(1);
      end
    end
  end

  // sample index
  // the increment is precomputed in two halves and is stable two cycles after every change,
  // which is well inside the shortest period of 11 cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= '0;
      prev_index_q <= '0;
      next_low_q <= '0;
      next_high_q <= '0;
    end else if (soft_reset_i) begin
      index_q <= '0;
      prev_index_q <= '0;
      next_low_q <= '0;
      next_high_q <= '0;
    end else begin
      next_low_q  <= {1'b0, index_q[LOW_W-1:0]} + (LOW_W + 1)'(1);
      next_high_q <= index_q[INDEX_W-1:LOW_W] + HIGH_W'(next_low_q[LOW_W]);
      if (load) begin
        index_q <= index_preload_i;
      end else if (period_end) begin
        index_q <= {next_high_q, next_low_q[LOW_W-1:0]};
        prev_index_q <= index_q;
      end
    end
  end

  // frame counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_pos_q  <= '0;
      frame_last_q <= 1'b0;
      frame_wrap_q <= 1'b0;
    end else if (soft_reset_i) begin
      frame_pos_q  <= '0;
      frame_last_q <= 1'b0;
      frame_wrap_q <= 1'b0;
    end else begin
      frame_last_q <= (frame_pos_q == frame_last(bw_q));
      frame_wrap_q <= period_end && frame_last_q;
      if (load) begin
        frame_pos_q <= '0;
      end else if (period_end) begin
        frame_pos_q <= frame_last_q ? '0 : frame_pos_q + FRAME_POS_W'(1);
      end
    end
  end

  // pps capture
  // edges are taken from the second cycle after the phase-setting beat, since earlier ones rose
  // before it
  // an edge seen in the first cycles of a period rose in the previous one, so the correction
  // takes the previous index and length
  assign pps_edge = pps_sync_i && !pps_level_q && running_q && pps_armed_q;
  assign pps_early = phase_q < TICK_PHASE_W'(PPS_DELAY);
  assign pps_capture_index = pps_early ? prev_index_q : index_q;
  assign pps_capture_phase = pps_early ? phase_q + prev_length_q - TICK_PHASE_W'(PPS_DELAY)
                                       : phase_q - TICK_PHASE_W'(PPS_DELAY);

  // the level is not cleared by a soft reset, so a pulse that spans it gives no edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_level_q <= 1'b0;
    end else begin
      pps_level_q <= pps_sync_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_armed_q <= 1'b0;
    end else if (soft_reset_i) begin
      pps_armed_q <= 1'b0;
    end else begin
      pps_armed_q <= running_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_q <= 1'b0;
      pps_valid_q <= '0;
      pps_index_q <= '0;
      pps_phase_q <= '0;
      pps_count_q <= '0;
    end else if (soft_reset_i) begin
      pps_q <= 1'b0;
      pps_valid_q <= '0;
      pps_index_q <= '0;
      pps_phase_q <= '0;
      pps_count_q <= '0;
    end else begin
      pps_q <= pps_edge;
      if (load) begin
        pps_valid_q <= '0;
        pps_count_q <= '0;
      end else if (pps_edge) begin
        pps_valid_q <= {pps_valid_q[0], 1'b1};
        pps_index_q <= {pps_index_q[0], pps_capture_index};
        pps_phase_q <= {pps_phase_q[0], pps_capture_phase};
        pps_count_q <= pps_count_q + 1'b1;
      end
    end
  end

  assign timebase_start_o = start;
  assign timebase_running_o = running_q;
  assign timebase_tick_o = tick_q;
  assign timebase_index_o = index_q;
  assign timebase_phase_o = phase_q;
  assign timebase_frame_pos_o = frame_pos_q;
  assign timebase_frame_wrap_o = frame_wrap_q;
  assign timebase_bw_o = bw_q;
  assign timebase_pps_o = pps_q;
  assign timebase_pps_valid_o = pps_valid_q;
  assign timebase_pps_index_o = pps_index_q;
  assign timebase_pps_phase_o = pps_phase_q;
  assign timebase_pps_count_o = pps_count_q;

endmodule
