// The three periods of the 15 MHz tick pattern (15, 15 and 14 cycles), each at an accepted beat
// and at a captured PPS edge. An edge seen early in a period belongs to the one before it.
module hoh_cover_timebase
  import hoh_pkg::*;
#(
    parameter int unsigned PATTERN_W = 2
) (
    input logic                    clk,
    input logic                    rst_n,
    input hoh_bw_e                 bw,
    input logic                    running,
    input logic                    beat,
    input logic                    pps_edge,
    input logic                    pps_early,
    input logic    [PATTERN_W-1:0] pattern
);

  initial begin
    for (int period = 0; period < 3; period++) begin
      hoh_cover_pkg::declare($sformatf("pattern_15m_period%0d_beat", period));
      hoh_cover_pkg::declare($sformatf("pattern_15m_period%0d_pps", period));
    end
  end

  always @(posedge clk) begin
    if (rst_n && running && bw == BW_15M) begin
      if (beat) hoh_cover_pkg::hit($sformatf("pattern_15m_period%0d_beat", pattern));
      if (pps_edge) begin
        hoh_cover_pkg::hit(
            $sformatf(
            "pattern_15m_period%0d_pps", pps_early ? (int'(pattern) + 2) % 3 : int'(pattern)));
      end
    end
  end

  final hoh_cover_pkg::print_once();

endmodule

bind hoh_timebase hoh_cover_timebase #(
    .PATTERN_W(PATTERN_W)
) cover_pattern (
    .clk      (clk),
    .rst_n    (rst_n),
    .bw       (bw_q),
    .running  (running_q),
    .beat     (ingress_timebase_beat_i),
    .pps_edge (pps_edge),
    .pps_early(pps_early),
    .pattern  (pattern_q)
);
