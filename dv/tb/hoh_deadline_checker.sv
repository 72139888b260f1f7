// The first beat of a burst carries word 0 of a record, whose flags hold DEADLINE at bit 49. The
// check is armed by +no_deadline_drop, and only in runs that request no snapshot, because a snapshot
// burst on the same master carries taps in that beat.
module hoh_deadline_checker (
  input logic        clk,
  input logic        rst_n,
  input logic        wvalid,
  input logic        wready,
  input logic        wlast,
  input logic [63:0] wdata
);
  localparam int DEADLINE_BIT = 48 + 1;

  logic armed;
  logic first_beat;

  initial armed = $test$plusargs("no_deadline_drop");

  // burst start
  always @(posedge clk or negedge rst_n)
    if (!rst_n) first_beat <= 1'b1;
    else if (wvalid && wready) first_beat <= wlast;

  assert_no_deadline_flag :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) wvalid && wready && first_beat |-> !wdata[DEADLINE_BIT])
  else hoh_tb_pkg::hoh_tb_log::fail("load_deadline_drops", "record written with the DEADLINE flag");
endmodule
