interface hoh_axil_if (
  input logic clk,
  input logic rst_n
);
  logic        awvalid;
  logic        awready;
  logic [19:0] awaddr;
  logic [2:0]  awprot;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [3:0]  wstrb;
  logic        bvalid;
  logic        bready;
  logic [1:0]  bresp;
  logic        arvalid;
  logic        arready;
  logic [19:0] araddr;
  logic [2:0]  arprot;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [1:0]  rresp;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  clocking cb @(posedge clk);
    default input #1step output #1;
    output awvalid, awaddr, awprot, wvalid, wdata, wstrb, bready, arvalid, araddr, arprot, rready;
    input awready, wready, bvalid, bresp, arready, rvalid, rdata, rresp, rst_n, cycle;
  endclocking

  // slave side, for responders written in a testbench
  clocking slave_cb @(posedge clk);
    default input #1step output #1;
    input awvalid, awaddr, awprot, wvalid, wdata, wstrb, bready, arvalid, araddr, arprot, rready;
    output awready, wready, bvalid, bresp, arready, rvalid, rdata, rresp;
    input rst_n, cycle;
  endclocking

  // handshake rules on both sides
  assert_aw_held :
  assert property (@(posedge clk) rst_n && awvalid && !awready |=>
      !rst_n || (awvalid && $stable(awaddr)));
  assert_w_held :
  assert property (@(posedge clk) rst_n && wvalid && !wready |=>
      !rst_n || (wvalid && $stable(wdata) && $stable(wstrb)));
  assert_ar_held :
  assert property (@(posedge clk) rst_n && arvalid && !arready |=>
      !rst_n || (arvalid && $stable(araddr)));
  assert_b_held :
  assert property (@(posedge clk) rst_n && bvalid && !bready |=>
      !rst_n || (bvalid && $stable(bresp)));
  assert_r_held :
  assert property (@(posedge clk) rst_n && rvalid && !rready |=>
      !rst_n || (rvalid && $stable(rdata) && $stable(rresp)));
endinterface
