module tb_scanner;
  import hoh_pkg::*;
  import hoh_tb_pkg::*;

  logic clk = 1'b0;

  always #(CLOCK_PERIOD / 2) clk = ~clk;

  hoh_pins_if pins (.clk(clk));
  hoh_sample_if rx0 (.clk(clk), .rst_n(pins.rst_n));
  hoh_sample_if rx1 (.clk(clk), .rst_n(pins.rst_n));
  hoh_sample_if rx2 (.clk(clk), .rst_n(pins.rst_n));
  hoh_sample_if rx3 (.clk(clk), .rst_n(pins.rst_n));
  hoh_axil_if axil (.clk(clk), .rst_n(pins.rst_n));
  hoh_axi_wr_if axi (.clk(clk), .rst_n(pins.rst_n));

  // The scenario pass draws the scenario alone and leaves the design out, so that it compiles
  // in a fraction of the time. The process that draws it keeps its place, and with it its seed.
`ifndef HOH_SCENARIO_ONLY
  hoh_scanner_top dut (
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
    .s_axis_rx2_tvalid   (rx2.tvalid),
    .s_axis_rx2_tready   (rx2.tready),
    .s_axis_rx2_tdata    (rx2.tdata),
    .s_axis_rx2_tuser    (rx2.tuser),
    .s_axis_rx3_tvalid   (rx3.tvalid),
    .s_axis_rx3_tready   (rx3.tready),
    .s_axis_rx3_tdata    (rx3.tdata),
    .s_axis_rx3_tuser    (rx3.tuser),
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
    .m_axi_bresp         (axi.bresp)
  );

  hoh_quiet_checker #(
    .WIDTH(12)
  ) quiet (
    .clk    (clk),
    .rst_n  (pins.rst_n),
    .outputs({rx0.tready, rx1.tready, rx2.tready, rx3.tready, axil.awready, axil.wready, axil.arready,
              axil.bvalid, axil.rvalid, axi.awvalid, axi.wvalid, pins.irq})
  );

  hoh_deadline_checker deadline (
    .clk   (clk),
    .rst_n (pins.rst_n),
    .wvalid(axi.wvalid),
    .wready(axi.wready),
    .wlast (axi.wlast),
    .wdata (axi.wdata)
  );
`endif

  initial begin
    hoh_env env;
    env = new(1'b0, pins, axil, axi);
    env.sample_vif[0] = rx0;
    env.sample_vif[1] = rx1;
    env.sample_vif[2] = rx2;
    env.sample_vif[3] = rx3;
    hoh_run_top(env);
  end

`ifndef HOH_SCENARIO_ONLY
  // A command that a test plans to hold is kept from the scheduler from the negative edge it is
  // first seen at, before any rising edge could take it, and let go once the generator has made
  // the first window of the slot it names and moved that cell's open slot on.
  always @(negedge clk) begin
    hoh_loop_cmd_t command;
    hoh_job_t job;
    if (hoh_late_plan::armed) begin
      command = dut.u_core.loop_cmd;
      job = dut.u_core.u_windows.u_sched.gen_job;
      if (hoh_late_plan::held_cycle < 0 && dut.u_core.loop_cmd_valid
          && command.carrier == CARRIER_W'(hoh_late_plan::carrier) && command.entry == ENTRY_W'(hoh_late_plan::entry)
          && command.effective_index > hoh_late_plan::after_index
          && command.effective_index <= hoh_late_plan::until_index) begin
        force dut.u_core.u_windows.u_sched.loop_cmd_valid_i = 1'b0;
        hoh_late_plan::held_cycle = pins.cycle;
      end
      if (hoh_late_plan::held_cycle >= 0 && hoh_late_plan::released_cycle < 0
          && dut.u_core.u_windows.u_sched.gen_job_valid && dut.u_core.u_windows.u_sched.gen_job_ready
          && job.carrier == CARRIER_W'(hoh_late_plan::carrier) && job.entry == ENTRY_W'(hoh_late_plan::entry)
          && job.slot == SLOT_W'(hoh_late_plan::slot) && job.symbol == '0 && !job.antenna) begin
        repeat (32) @(negedge clk);
        release dut.u_core.u_windows.u_sched.loop_cmd_valid_i;
        hoh_late_plan::released_cycle = pins.cycle;
      end
    end
  end
`endif
endmodule
