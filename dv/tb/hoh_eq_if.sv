interface hoh_eq_if (
  input logic clk,
  input logic rst_n
);
  logic         tvalid;
  logic         tready;
  logic [127:0] tdata;
  logic [1:0]   tuser;
  logic         tlast;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  clocking cb @(posedge clk);
    default input #1step output #1;
    output tready;
    input tvalid, tdata, tuser, tlast, rst_n, cycle;
  endclocking

  // source side, for element generators written in a testbench
  clocking source_cb @(posedge clk);
    default input #1step output #1;
    output tvalid, tdata, tuser, tlast;
    input tready, rst_n, cycle;
  endclocking

  assert_element_held :
  assert property (@(posedge clk) rst_n && tvalid && !tready |=>
      !rst_n || (tvalid && $stable(tdata) && $stable(tuser) && $stable(tlast)));
endinterface
