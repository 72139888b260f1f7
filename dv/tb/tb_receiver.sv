module tb_receiver;
  import hoh_pkg::*;
  import hoh_tb_pkg::*;

  logic clk = 1'b0;

  always #(CLOCK_PERIOD / 2) clk = ~clk;

  hoh_pins_if pins (.clk(clk));
  hoh_sample_if rx0 (.clk(clk), .rst_n(pins.rst_n));
  hoh_sample_if rx1 (.clk(clk), .rst_n(pins.rst_n));
  hoh_axil_if axil (.clk(clk), .rst_n(pins.rst_n));
  hoh_axi_wr_if axi (.clk(clk), .rst_n(pins.rst_n));
  hoh_eq_if eq (.clk(clk), .rst_n(pins.rst_n));

  // The scenario pass draws the scenario alone and leaves the design out, so that it compiles
  // in a fraction of the time. The process that draws it keeps its place, and with it its seed.
`ifndef HOH_SCENARIO_ONLY
  hoh_receiver_top dut (
    .clk                 (clk),
    .rst_n               (pins.rst_n),
    .pps_i               (pins.pps),
    .irq_o               (pins.irq),
    .s_axis_rx0_tvalid   (rx0.tvalid),
    .s_axis_rx0_tready   (rx0.tready),
    .s_axis_rx0_tdata    (rx0.tdata),
    .s_axis_rx0_tuser    (rx0.tuser),
    .s_axis_rx1_tvalid   (rx1.tvalid),
    .s_axis_rx1_tready   (rx1.tready),
    .s_axis_rx1_tdata    (rx1.tdata),
    .s_axis_rx1_tuser    (rx1.tuser),
    .s_axil_awvalid      (axil.awvalid),
    .s_axil_awready      (axil.awready),
    .s_axil_awaddr       (axil.awaddr),
    .s_axil_awprot       (axil.awprot),
    .s_axil_wvalid       (axil.wvalid),
    .s_axil_wready       (axil.wready),
    .s_axil_wdata        (axil.wdata),
    .s_axil_wstrb        (axil.wstrb),
    .s_axil_bvalid       (axil.bvalid),
    .s_axil_bready       (axil.bready),
    .s_axil_bresp        (axil.bresp),
    .s_axil_arvalid      (axil.arvalid),
    .s_axil_arready      (axil.arready),
    .s_axil_araddr       (axil.araddr),
    .s_axil_arprot       (axil.arprot),
    .s_axil_rvalid       (axil.rvalid),
    .s_axil_rready       (axil.rready),
    .s_axil_rdata        (axil.rdata),
    .s_axil_rresp        (axil.rresp),
    .m_axi_awvalid       (axi.awvalid),
    .m_axi_awready       (axi.awready),
    .m_axi_awid          (axi.awid),
    .m_axi_awaddr        (axi.awaddr),
    .m_axi_awlen         (axi.awlen),
    .m_axi_awsize        (axi.awsize),
    .m_axi_awburst       (axi.awburst),
    .m_axi_awlock        (axi.awlock),
    .m_axi_awcache       (axi.awcache),
    .m_axi_awprot        (axi.awprot),
    .m_axi_awqos         (axi.awqos),
    .m_axi_wvalid        (axi.wvalid),
    .m_axi_wready        (axi.wready),
    .m_axi_wdata         (axi.wdata),
    .m_axi_wstrb         (axi.wstrb),
    .m_axi_wlast         (axi.wlast),
    .m_axi_bvalid        (axi.bvalid),
    .m_axi_bready        (axi.bready),
    .m_axi_bid           (axi.bid),
    .m_axi_bresp         (axi.bresp),
    .m_axis_eq_tvalid    (eq.tvalid),
    .m_axis_eq_tready    (eq.tready),
    .m_axis_eq_tdata     (eq.tdata),
    .m_axis_eq_tuser     (eq.tuser),
    .m_axis_eq_tlast     (eq.tlast)
  );

  hoh_quiet_checker #(
    .WIDTH(11)
  ) quiet (
    .clk    (clk),
    .rst_n  (pins.rst_n),
    .outputs({rx0.tready, rx1.tready, axil.awready, axil.wready, axil.arready, axil.bvalid,
              axil.rvalid, axi.awvalid, axi.wvalid, eq.tvalid, pins.irq})
  );
`endif

  initial begin
    hoh_env env;
    env = new(1'b1, pins, axil, axi);
    env.sample_vif[0] = rx0;
    env.sample_vif[1] = rx1;
    env.eq_vif = eq;
    hoh_run_top(env);
  end
endmodule
