module hoh_timebase_chk
  import hoh_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  soft_reset_i,
    input logic                  running_q,
    input logic                  start,
    input logic                  tick_q,
    input hoh_bw_e               bw_q,
    input logic    [INDEX_W-1:0] index_q,
    input logic    [        7:0] phase_q,
    input logic    [       18:0] frame_pos_q,
    input logic                  frame_wrap_q,
    input logic                  pps_q,
    input logic    [       31:0] pps_count_q
);

  // cycles since the period opened, counted here from the start beat and every tick
  logic [7:0] since_q;
  logic [1:0] pattern_q;
  logic       seen_q;
  logic [7:0] expected_length;

  always_comb begin
    case (bw_q)
      BW_1M4:  expected_length = 8'd176;
      BW_3M:   expected_length = 8'd88;
      BW_5M:   expected_length = 8'd44;
      BW_10M:  expected_length = 8'd22;
      BW_15M:  expected_length = (pattern_q == 2'd2) ? 8'd14 : 8'd15;
      default: expected_length = 8'd11;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q <= '0;
      pattern_q <= '0;
      seen_q <= 1'b0;
    end else if (soft_reset_i) begin
      since_q <= '0;
      pattern_q <= '0;
      seen_q <= 1'b0;
    end else if (start) begin
      since_q <= (bw_q == BW_15M) ? 8'd8 : (expected_length >> 1) + 8'd1;
      pattern_q <= '0;
      seen_q <= 1'b1;
    end else if (tick_q) begin
      since_q   <= 8'd1;
      pattern_q <= (bw_q == BW_15M && pattern_q != 2'd2) ? pattern_q + 2'd1 : 2'd0;
    end else if (since_q != 8'hff) begin
      since_q <= since_q + 8'd1;
    end
  end

  // tick spacing
  a_tick_spacing :
  assert property (@(posedge clk) rst_n && !soft_reset_i && tick_q && seen_q |->
      since_q == expected_length)
  else $error("tick after %0d cycles, expected %0d", since_q, expected_length);

  a_tick_in_time :
  assert property (@(posedge clk) rst_n && !soft_reset_i && running_q && !tick_q && seen_q |->
      since_q < expected_length);

  a_tick_running :
  assert property (@(posedge clk) rst_n && tick_q |-> $past(running_q));

  // index steps by one at every tick
  a_index_step :
  assert property (@(posedge clk) rst_n && !soft_reset_i && tick_q |-> index_q == $past(
      index_q
  ) + INDEX_W'(1));

  a_index_still :
  assert property (@(posedge clk) rst_n && !soft_reset_i && running_q && !tick_q && $past(
      running_q
  ) |-> index_q == $past(
      index_q
  ));

  a_phase_zero :
  assert property (@(posedge clk) rst_n && tick_q |-> phase_q == '0);

  // frame wrap with its tick only
  a_frame_wrap :
  assert property (@(posedge clk) rst_n && frame_wrap_q |-> tick_q && frame_pos_q == '0);

  a_pps_count :
  assert property (@(posedge clk) rst_n && !soft_reset_i && pps_q |-> pps_count_q == $past(
      pps_count_q
  ) + 32'd1);

endmodule

bind hoh_timebase hoh_timebase_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .soft_reset_i(soft_reset_i),
    .running_q   (running_q),
    .start       (start),
    .tick_q      (tick_q),
    .bw_q        (bw_q),
    .index_q     (index_q),
    .phase_q     (phase_q),
    .frame_pos_q (frame_pos_q),
    .frame_wrap_q(frame_wrap_q),
    .pps_q       (pps_q),
    .pps_count_q (pps_count_q)
);
