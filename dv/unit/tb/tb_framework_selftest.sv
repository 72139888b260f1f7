module tb_framework_selftest;
  import hoh_pkg::*;
  import hoh_tb_regs_pkg::*;
  import hoh_tb_pkg::*;

  localparam int REGISTERS = 64;
  localparam int unsigned SLVERR_OFFSET = 'h040;
  localparam int unsigned COUNTER_OFFSET = 'h0f0;
  localparam int unsigned RING_SLOTS = 8;
  localparam longint unsigned RING_BASE = 40'h12_3456_7840;
  localparam longint unsigned SNAP_BASE = 40'h00_8000_0000;

  logic clk = 1'b0;

  always #(CLOCK_PERIOD / 2) clk = ~clk;

  hoh_pins_if pins (.clk(clk));
  hoh_sample_if rx0 (.clk(clk), .rst_n(pins.rst_n));
  hoh_sample_if rx1 (.clk(clk), .rst_n(pins.rst_n));
  hoh_axil_if axil (.clk(clk), .rst_n(pins.rst_n));
  hoh_axi_wr_if axi (.clk(clk), .rst_n(pins.rst_n));
  hoh_eq_if eq (.clk(clk), .rst_n(pins.rst_n));

  // reset as the design sees it, two edges after rst_n rises
  logic [1:0] reset_sync;
  logic running;

  always @(posedge clk or negedge pins.rst_n)
    if (!pins.rst_n) reset_sync <= '0;
    else reset_sync <= {reset_sync[0], 1'b1};

  assign running = reset_sync[1];

  longint first_running_cycle = -1;

  always @(posedge clk) begin
    if (!running) first_running_cycle <= -1;
    else if (first_running_cycle < 0) first_running_cycle <= pins.cycle;
  end

  // register file responder with SLVERR at chosen addresses
  logic [31:0] registers[REGISTERS];
  int unsigned responder_ready_percent = 70;
  logic aw_held;
  logic w_held;
  logic ar_held;
  logic [19:0] aw_address;
  logic [19:0] ar_address;
  logic [31:0] w_data;
  logic [3:0] w_strobe;
  logic aw_lottery;
  logic w_lottery;
  logic ar_lottery;
  int b_countdown;
  int r_countdown;
  logic [31:0] counter_register;

  function automatic bit responder_slverr(logic [19:0] address, bit write, logic [3:0] strobe);
    return address[19:2] >= REGISTERS || {address[19:2], 2'b00} == SLVERR_OFFSET
        || (write && {address[19:2], 2'b00} == COUNTER_OFFSET) || (write && strobe != 4'hf);
  endfunction

  assign axil.awready = running && !aw_held && aw_lottery;
  assign axil.wready = running && !w_held && w_lottery;
  assign axil.arready = running && !ar_held && ar_lottery;

  always @(posedge clk or negedge pins.rst_n) begin
    if (!pins.rst_n) begin
      aw_held <= 1'b0;
      w_held <= 1'b0;
      ar_held <= 1'b0;
      axil.bvalid <= 1'b0;
      axil.bresp <= 2'b00;
      axil.rvalid <= 1'b0;
      axil.rresp <= 2'b00;
      axil.rdata <= '0;
      aw_lottery <= 1'b0;
      w_lottery <= 1'b0;
      ar_lottery <= 1'b0;
      b_countdown <= -1;
      r_countdown <= -1;
      counter_register <= '0;
    end else begin
      aw_lottery <= $urandom_range(99, 0) < responder_ready_percent;
      w_lottery <= $urandom_range(99, 0) < responder_ready_percent;
      ar_lottery <= $urandom_range(99, 0) < responder_ready_percent;
      if (pins.cycle % 64 == 0) counter_register <= counter_register + 1;
      if (axil.awvalid && axil.awready) begin
        aw_held <= 1'b1;
        aw_address <= axil.awaddr;
      end
      if (axil.wvalid && axil.wready) begin
        w_held <= 1'b1;
        w_data <= axil.wdata;
        w_strobe <= axil.wstrb;
      end

      // write performed once address and data are in, answered a few cycles later
      if (aw_held && w_held && b_countdown < 0 && !axil.bvalid) begin
        if (responder_slverr(aw_address, 1'b1, w_strobe)) axil.bresp <= 2'b10;
        else begin
          axil.bresp <= 2'b00;
          registers[aw_address[19:2]] <= w_data;
        end
        b_countdown <= $urandom_range(6, 0);
      end
      if (b_countdown == 0) begin
        axil.bvalid <= 1'b1;
        b_countdown <= -1;
      end else if (b_countdown > 0) b_countdown <= b_countdown - 1;
      if (axil.bvalid && axil.bready) begin
        axil.bvalid <= 1'b0;
        aw_held <= 1'b0;
        w_held <= 1'b0;
      end

      if (axil.arvalid && axil.arready) begin
        ar_held <= 1'b1;
        ar_address <= axil.araddr;
        r_countdown <= $urandom_range(6, 0);
      end
      if (ar_held && r_countdown == 0) begin
        axil.rvalid <= 1'b1;
        if (responder_slverr(ar_address, 1'b0, 4'hf)) begin
          axil.rresp <= 2'b10;
          axil.rdata <= '0;
        end else begin
          axil.rresp <= 2'b00;
          axil.rdata <= ({ar_address[19:2], 2'b00} == COUNTER_OFFSET) ? counter_register : registers[ar_address[19:2]];
        end
        r_countdown <= -1;
      end else if (r_countdown > 0) r_countdown <= r_countdown - 1;
      if (axil.rvalid && axil.rready) begin
        axil.rvalid <= 1'b0;
        ar_held <= 1'b0;
      end
    end
  end

  // sample port: tready and an independent monitor of every accepted beat
  logic sample_ready = 1'b0;

  assign rx0.tready = sample_ready;
  assign rx1.tready = sample_ready;

  typedef struct {
    longint cycle;
    logic [31:0] data;
    bit user;
  } seen_beat_t;

  seen_beat_t seen[2][$];

  always @(posedge clk) begin
    if (rx0.tvalid && rx0.tready) seen[0].push_back('{pins.cycle, rx0.tdata, rx0.tuser[0]});
    if (rx1.tvalid && rx1.tready) seen[1].push_back('{pins.cycle, rx1.tdata, rx1.tuser[0]});
  end

  // pps edge monitor
  realtime edge_time;
  realtime pps_rise_time;
  longint pps_rise_cycle = -1;
  longint pps_high_cycle = -1;

  always @(posedge clk) edge_time = $realtime;

  always @(posedge pins.pps) begin
    pps_rise_time = $realtime - edge_time;
    pps_rise_cycle = pins.cycle;
  end

  always @(posedge clk) if (pins.pps && pps_high_cycle < 0) pps_high_cycle <= pins.cycle;

  // element source for the sink
  task automatic send_elements(int symbols, int per_symbol, int drop_symbol);
    for (int s = 0; s < symbols; s++) begin
      for (int e = 0; e < per_symbol; e++) begin
        bit drop;
        drop = (s == drop_symbol && e == per_symbol - 1);
        eq.source_cb.tvalid <= 1'b1;
        eq.source_cb.tdata <= drop ? {16'h0, 4'(s), 12'(e), 96'h0} : {10'h0, 1'b0, 5'd1, 4'(s), 12'(e), 32'h0100_0200, 64'(e)};
        eq.source_cb.tuser <= {1'b0, drop};
        eq.source_cb.tlast <= (e == per_symbol - 1);
        do @(eq.source_cb); while (!eq.source_cb.tready);
        eq.source_cb.tvalid <= 1'b0;
        repeat ($urandom_range(2, 0)) @(eq.source_cb);
      end
    end
  endtask

  // quiet from time zero, before the first clocking drive
  initial begin
    eq.tvalid = 1'b0;
    eq.tdata = '0;
    eq.tuser = '0;
    eq.tlast = 1'b0;
  end

  hoh_reset_driver reset;
  hoh_pps_driver pps;
  hoh_axil_master bus;
  hoh_axi_memory memory;
  hoh_eq_sink sink;
  hoh_carrier_sync sync;
  hoh_scoreboard scoreboard;
  string work;
  string model_folder;
  longint max_cycles;
  longint traffic_cycles;

  `include "selftest_checks.svh"


  initial begin
    if (!$value$plusargs("work=%s", work)) work = "build/tb/selftest/run";
    if (!$value$plusargs("model=%s", model_folder)) model_folder = "build/tb/selftest/model";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 4_000_000;
    if (!$value$plusargs("traffic_cycles=%d", traffic_cycles)) traffic_cycles = 0;
    reset = new(pins);
    pps = new(pins);
    bus = new(axil);
    memory = new(axi);
    sink = new(eq);
    sync = new();
    scoreboard = new(memory, sync);
    scoreboard.check_model = 1'b0;
    scoreboard.check_truth = 1'b0;
    scoreboard.check_slot_rules = 1'b0;
    scoreboard.check_burst_gap = 1'b0;
    bus.init();
    axi.awvalid = 1'b0;
    axi.wvalid = 1'b0;
    axi.bready = 1'b1;
    fork
      hoh_watchdog::run(pins, max_cycles);
      memory.run();
      sink.run();
    join_none

    require_checks();
    check_reset();
    check_registers();
    check_sample_driver();
    check_bursts();
    check_pps();
    check_sink();
    check_scenario();
    check_model_files();
    run_traffic(traffic_cycles);

    scoreboard.summary();
    hoh_tb_log::note($sformatf("simulated cycles: %0d", pins.cycle));
    void'(hoh_tb_log::report());
    $finish;
  end
endmodule
