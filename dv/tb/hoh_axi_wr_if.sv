interface hoh_axi_wr_if (
  input logic clk,
  input logic rst_n
);
  logic        awvalid;
  logic        awready;
  logic [3:0]  awid;
  logic [39:0] awaddr;
  logic [7:0]  awlen;
  logic [2:0]  awsize;
  logic [1:0]  awburst;
  logic        awlock;
  logic [3:0]  awcache;
  logic [2:0]  awprot;
  logic [3:0]  awqos;
  logic        wvalid;
  logic        wready;
  logic [63:0] wdata;
  logic [7:0]  wstrb;
  logic        wlast;
  logic        bvalid;
  logic        bready;
  logic [3:0]  bid;
  logic [1:0]  bresp;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  clocking cb @(posedge clk);
    default input #1step output #1;
    output awready, wready, bvalid, bid, bresp;
    input awvalid, awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos;
    input wvalid, wdata, wstrb, wlast, bready, rst_n, cycle;
  endclocking

  // master side, for burst generators written in a testbench
  clocking master_cb @(posedge clk);
    default input #1step output #1;
    output awvalid, awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos;
    output wvalid, wdata, wstrb, wlast, bready;
    input awready, wready, bvalid, bid, bresp, rst_n, cycle;
  endclocking

  assert_aw_held :
  assert property (@(posedge clk) rst_n && awvalid && !awready |=>
      !rst_n || (awvalid && $stable(awaddr) && $stable(awlen) && $stable(awburst)));
  assert_w_held :
  assert property (@(posedge clk) rst_n && wvalid && !wready |=>
      !rst_n || (wvalid && $stable(wdata) && $stable(wlast) && $stable(wstrb)));
  assert_b_held :
  assert property (@(posedge clk) rst_n && bvalid && !bready |=>
      !rst_n || (bvalid && $stable(bresp)));
endinterface
