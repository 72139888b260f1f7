interface hoh_sample_if (
  input logic clk,
  input logic rst_n
);
  logic        tvalid;
  logic        tready;
  logic [31:0] tdata;
  logic [0:0]  tuser;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  clocking cb @(posedge clk);
    default input #1step output #1;
    output tvalid, tdata, tuser;
    input tready, rst_n, cycle;
  endclocking

  clocking mon @(posedge clk);
    default input #1step;
    input tvalid, tready, tdata, tuser, rst_n, cycle;
  endclocking

  // a presented beat holds until taken
  assert_beat_held :
  assert property (@(posedge clk) rst_n && tvalid && !tready |=>
      !rst_n || (tvalid && $stable(tdata) && $stable(tuser)));
endinterface
