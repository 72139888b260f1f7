// Rows of the interface manual's table of meeting requests that a carrier's registers resolve.
// The bins are shared by the carriers.
module hoh_cover_regs_carrier
  import hoh_pkg::*;
#(
    parameter int unsigned COUNTERS = 5
) (
    input logic                clk,
    input logic                rst_n,
    input logic                shadow_write,
    input logic [COUNTERS-1:0] counter_read,
    input logic                pps_read,
    input logic                running,
    input logic                frame_wrap,
    input logic [        31:0] pps_count,
    input logic [COUNTERS-1:0] count_event
);

  initial begin
    hoh_cover_pkg::declare("meet_rws_write_frame_wrap");
    hoh_cover_pkg::declare("meet_counter_read_increment");
    hoh_cover_pkg::declare("meet_pps_capture_group_read");
  end

  logic [31:0] pps_count_q;

  always @(posedge clk) begin
    pps_count_q <= pps_count;
    if (rst_n) begin
      if (shadow_write && running && frame_wrap) hoh_cover_pkg::hit("meet_rws_write_frame_wrap");

      // a counter read in the cycle it counts
      if (|(counter_read & count_event)) begin
        hoh_cover_pkg::hit("meet_counter_read_increment");
      end

      // the first word of a PPS group read in the cycle a new capture shows
      if (pps_read && pps_count != pps_count_q) begin
        hoh_cover_pkg::hit("meet_pps_capture_group_read");
      end
    end
  end

  final hoh_cover_pkg::print_once();

endmodule

bind hoh_regs_carrier hoh_cover_regs_carrier #(
    .COUNTERS(5)
) cover_meetings (
    .clk         (clk),
    .rst_n       (rst_n),
    .shadow_write(accept && shadow_valid),
    .counter_read(read ? select_q.counter : '0),
    .pps_read    (read && select_q.pps_count),
    .running     (timebase_running_i),
    .frame_wrap  (timebase_frame_wrap_i),
    .pps_count   (timebase_pps_count_i),
    .count_event (count_event[4:0])
);
