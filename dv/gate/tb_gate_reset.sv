`timescale 1ns / 1ps

`ifdef HOH_GATE_RECEIVER
`define HOH_GATE_TOP hoh_receiver_top
`define HOH_GATE_STREAMS 2
`else
`define HOH_GATE_TOP hoh_scanner_top
`define HOH_GATE_STREAMS 4
`endif

module tb_gate_reset;

  localparam int unsigned RESET_CYCLES = 32;
  localparam int unsigned RUN_CYCLES = 512;
  localparam int unsigned REPORT_LIMIT = 20;

  localparam int unsigned STREAMS = `HOH_GATE_STREAMS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic irq;
  logic [STREAMS-1:0] stream_tready;
  logic eq_tvalid;
  logic [127:0] eq_tdata;
  logic [1:0] eq_tuser;
  logic eq_tlast;

  hoh_axil_if axil (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hoh_axi_wr_if axi (
      .clk  (clk),
      .rst_n(rst_n)
  );

  always #1.5 clk = ~clk;

  // idle inputs, every one driven to a known value
  initial begin
    axil.awvalid = 1'b0;
    axil.awaddr = '0;
    axil.awprot = '0;
    axil.wvalid = 1'b0;
    axil.wdata = '0;
    axil.wstrb = '0;
    axil.bready = 1'b1;
    axil.arvalid = 1'b0;
    axil.araddr = '0;
    axil.arprot = '0;
    axil.rready = 1'b1;
    axi.awready = 1'b1;
    axi.wready = 1'b1;
    axi.bvalid = 1'b0;
    axi.bid = '0;
    axi.bresp = '0;
  end

  `HOH_GATE_TOP dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .pps_i            (1'b0),
      .irq_o            (irq),
      .s_axis_rx0_tvalid(1'b0),
      .s_axis_rx0_tready(stream_tready[0]),
      .s_axis_rx0_tdata (32'd0),
      .s_axis_rx0_tuser (1'b0),
      .s_axis_rx1_tvalid(1'b0),
      .s_axis_rx1_tready(stream_tready[1]),
      .s_axis_rx1_tdata (32'd0),
      .s_axis_rx1_tuser (1'b0),
`ifndef HOH_GATE_RECEIVER
      .s_axis_rx2_tvalid(1'b0),
      .s_axis_rx2_tready(stream_tready[2]),
      .s_axis_rx2_tdata (32'd0),
      .s_axis_rx2_tuser (1'b0),
      .s_axis_rx3_tvalid(1'b0),
      .s_axis_rx3_tready(stream_tready[3]),
      .s_axis_rx3_tdata (32'd0),
      .s_axis_rx3_tuser (1'b0),
`endif
      .s_axil_awvalid   (axil.awvalid),
      .s_axil_awready   (axil.awready),
      .s_axil_awaddr    (axil.awaddr),
      .s_axil_awprot    (axil.awprot),
      .s_axil_wvalid    (axil.wvalid),
      .s_axil_wready    (axil.wready),
      .s_axil_wdata     (axil.wdata),
      .s_axil_wstrb     (axil.wstrb),
      .s_axil_bvalid    (axil.bvalid),
      .s_axil_bready    (axil.bready),
      .s_axil_bresp     (axil.bresp),
      .s_axil_arvalid   (axil.arvalid),
      .s_axil_arready   (axil.arready),
      .s_axil_araddr    (axil.araddr),
      .s_axil_arprot    (axil.arprot),
      .s_axil_rvalid    (axil.rvalid),
      .s_axil_rready    (axil.rready),
      .s_axil_rdata     (axil.rdata),
      .s_axil_rresp     (axil.rresp),
      .m_axi_awvalid    (axi.awvalid),
      .m_axi_awready    (axi.awready),
      .m_axi_awid       (axi.awid),
      .m_axi_awaddr     (axi.awaddr),
      .m_axi_awlen      (axi.awlen),
      .m_axi_awsize     (axi.awsize),
      .m_axi_awburst    (axi.awburst),
      .m_axi_awlock     (axi.awlock),
      .m_axi_awcache    (axi.awcache),
      .m_axi_awprot     (axi.awprot),
      .m_axi_awqos      (axi.awqos),
      .m_axi_wvalid     (axi.wvalid),
      .m_axi_wready     (axi.wready),
      .m_axi_wdata      (axi.wdata),
      .m_axi_wstrb      (axi.wstrb),
      .m_axi_wlast      (axi.wlast),
      .m_axi_bvalid     (axi.bvalid),
      .m_axi_bready     (axi.bready),
      .m_axi_bid        (axi.bid),
`ifdef HOH_GATE_RECEIVER
      .m_axi_bresp      (axi.bresp),
      .m_axis_eq_tvalid (eq_tvalid),
      .m_axis_eq_tready (1'b1),
      .m_axis_eq_tdata  (eq_tdata),
      .m_axis_eq_tuser  (eq_tuser),
      .m_axis_eq_tlast  (eq_tlast)
`else
      .m_axi_bresp      (axi.bresp)
`endif
  );

`ifndef HOH_GATE_RECEIVER
  assign eq_tvalid = 1'b0;
`endif

  typedef struct packed {
    logic irq;
    logic [STREAMS-1:0] stream_tready;
    logic axil_awready;
    logic axil_wready;
    logic axil_bvalid;
    logic axil_arready;
    logic axil_rvalid;
    logic axi_awvalid;
    logic axi_wvalid;
    logic axi_bready;
    logic eq_tvalid;
  } control_t;

  control_t control;
  assign control = '{
          irq: irq,
          stream_tready: stream_tready,
          axil_awready: axil.awready,
          axil_wready: axil.wready,
          axil_bvalid: axil.bvalid,
          axil_arready: axil.arready,
          axil_rvalid: axil.rvalid,
          axi_awvalid: axi.awvalid,
          axi_wvalid: axi.wvalid,
          axi_bready: axi.bready,
          eq_tvalid: eq_tvalid
      };

  int unsigned unknown_count = 0;
  int unsigned run_cycles;

  task automatic check_control(string phase, int unsigned cycle);
    if ($isunknown(control)) begin
      unknown_count++;
      if (unknown_count <= REPORT_LIMIT)
        $error("%s cycle %0d: control outputs unknown: %b", phase, cycle, control);
    end
  endtask

  // The last cycle of reset and every cycle after it are checked, half a clock after the edge.
  // A longer run (+run_cycles=N) measures the simulation rate of the netlist.
  initial begin
    if (!$value$plusargs("run_cycles=%d", run_cycles)) run_cycles = RUN_CYCLES;
    for (int unsigned cycle = 0; cycle < RESET_CYCLES; cycle++) @(negedge clk);
    check_control("reset", RESET_CYCLES);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < run_cycles; cycle++) begin
      @(negedge clk);
      check_control("run", cycle);
    end
    if (unknown_count == 0) begin
      $display("gate reset: every control output known from the end of reset for %0d cycles",
               run_cycles);
      $display("TEST PASSED");
    end else $error("gate reset: control outputs unknown in %0d cycles", unknown_count);
    $finish;
  end

endmodule
