module tb_top_smoke;

  localparam int STREAMS = 4;
  localparam int RESPONSE_LIMIT = 16;
  localparam longint WATCHDOG_CYCLES = 3_000_000;

  // register map
  localparam logic [19:0] VERSION = 20'h0_0000;
  localparam logic [19:0] BUILD = 20'h0_0004;
  localparam logic [19:0] STATUS = 20'h0_0008;
  localparam logic [19:0] CTRL = 20'h0_0010;
  localparam logic [19:0] IRQ_STATUS = 20'h0_0020;
  localparam logic [19:0] IRQ_ENABLE = 20'h0_0024;
  localparam logic [19:0] IRQ_RAW = 20'h0_0028;
  localparam logic [19:0] FFT_WINDOW = 20'h0_0040;
  localparam logic [19:0] FFT_BUSY = 20'h0_0044;
  localparam logic [19:0] FFT_BUSY_PEAK = 20'h0_0048;
  localparam logic [19:0] FFT_WINDOWS = 20'h0_004C;
  localparam logic [19:0] CP_CFG = 20'h0_0060;
  localparam logic [19:0] RING_SIZE = 20'h0_0108;
  localparam logic [19:0] UNMAPPED = 20'h0_3000;
  localparam logic [19:0] CAR0 = 20'h0_1000;
  localparam logic [19:0] CAR1 = 20'h0_2000;
  localparam logic [19:0] CAR_PRELOAD_LO = 20'h004;
  localparam logic [19:0] CAR_PRELOAD_HI = 20'h008;
  localparam logic [19:0] CAR_STATUS = 20'h00C;
  localparam logic [19:0] CAR_INDEX_LO = 20'h010;
  localparam logic [19:0] CAR_INDEX_HI = 20'h014;
  localparam logic [19:0] SEARCH_CFG = 20'h020;
  localparam logic [19:0] CONFIRM_CFG = 20'h028;
  localparam logic [19:0] BACKOFF = 20'h030;
  localparam logic [19:0] SSS_CFG = 20'h038;
  localparam logic [19:0] PPS0_COUNT = 20'h080;
  localparam logic [19:0] PPS0_INDEX_LO = 20'h084;
  localparam logic [19:0] PPS0_INDEX_HI = 20'h088;
  localparam logic [19:0] PPS0_PHASE = 20'h08C;
  localparam logic [19:0] EQ_CTRL = 20'h0C0;
  localparam logic [19:0] STREAM_GAPS = 20'h100;
  localparam logic [19:0] STREAM_OVERRUNS = 20'h104;
  localparam logic [19:0] STREAM_DISCARDS = 20'h10C;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam int IRQ_PPS0 = 8;
  localparam int IRQ_REPLICA_READY = 11;

  // 1.4 MHz carrier
  localparam int PERIOD = 176;
  localparam int HALF_PERIOD = 88;
  localparam longint unsigned PRELOAD = 64'h0000_0000_FFFF_FF00;
  localparam int REPLICA_DEADLINE = 20_000;

  // The pps edge comes at three fifths of the run. A netlist run is shortened by +beats=N, which
  // must leave the edge past beat 256, where the index carries into its upper word.
  localparam longint RUN_BEATS = 5000;
  localparam longint INDEX_CARRY_BEAT = 256;
  longint run_beats = RUN_BEATS;
  longint pps_beat;

  logic clk = 1'b0;
  logic rst_n;
  logic pps;
  logic irq;

  logic [STREAMS-1:0] tvalid;
  logic [STREAMS-1:0] tready;
  logic [STREAMS-1:0][31:0] tdata;
  logic [STREAMS-1:0] tuser;

  hoh_axil_if axil (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hoh_axi_wr_if axi (
      .clk  (clk),
      .rst_n(rst_n)
  );

  always #1 clk = ~clk;

  hoh_scanner_top dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .pps_i            (pps),
      .irq_o            (irq),
      .s_axis_rx0_tvalid(tvalid[0]),
      .s_axis_rx0_tready(tready[0]),
      .s_axis_rx0_tdata (tdata[0]),
      .s_axis_rx0_tuser (tuser[0]),
      .s_axis_rx1_tvalid(tvalid[1]),
      .s_axis_rx1_tready(tready[1]),
      .s_axis_rx1_tdata (tdata[1]),
      .s_axis_rx1_tuser (tuser[1]),
      .s_axis_rx2_tvalid(tvalid[2]),
      .s_axis_rx2_tready(tready[2]),
      .s_axis_rx2_tdata (tdata[2]),
      .s_axis_rx2_tuser (tuser[2]),
      .s_axis_rx3_tvalid(tvalid[3]),
      .s_axis_rx3_tready(tready[3]),
      .s_axis_rx3_tdata (tdata[3]),
      .s_axis_rx3_tuser (tuser[3]),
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
      .m_axi_bresp      (axi.bresp)
  );

  longint cycle = 0;
  int errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no verdict after %0d cycles", cycle);
  end

  task automatic fail(string message);
    $error("%s", message);
    errors++;
  endtask

  task automatic expect_equal(string name, logic [31:0] actual, logic [31:0] expected);
    if (actual !== expected)
      fail($sformatf("%s: read 0x%08x, expected 0x%08x", name, actual, expected));
  endtask

  // Stimulus changes just after a falling edge and outputs are sampled half a phase later, so a
  // handshake seen there completes at the next rising edge, in cycle `cycle`.
  task automatic settle();
    #0.5;
  endtask

  // wait for bvalid or rvalid, counting cycles from the last request handshake
  task automatic await_response(bit read, logic [19:0] address);
    int waited = 0;
    forever begin
      settle();
      waited++;
      if ((read ? axil.rvalid : axil.bvalid) || waited > RESPONSE_LIMIT + 8) break;
      @(negedge clk);
    end
    if (!(read ? axil.rvalid : axil.bvalid)) fail($sformatf("access 0x%05x: no response", address));
    else if (waited > RESPONSE_LIMIT)
      fail($sformatf("access 0x%05x: response after %0d cycles", address, waited));
  endtask

  // axi4-lite master, one access at a time
  task automatic axil_write(logic [19:0] address, logic [31:0] data, logic [3:0] strobe,
                            output logic [1:0] response);
    bit address_done;
    bit data_done;
    @(negedge clk);
    axil.awvalid = 1'b1;
    axil.awaddr  = address;
    axil.wvalid  = 1'b1;
    axil.wdata   = data;
    axil.wstrb   = strobe;
    forever begin
      settle();
      address_done = axil.awvalid && axil.awready;
      data_done = axil.wvalid && axil.wready;
      @(negedge clk);
      if (address_done) axil.awvalid = 1'b0;
      if (data_done) axil.wvalid = 1'b0;
      if (!axil.awvalid && !axil.wvalid) break;
    end
    axil.bready = 1'b1;
    await_response(1'b0, address);
    response = axil.bresp;
    @(negedge clk);
    axil.bready = 1'b0;
  endtask

  task automatic axil_read(logic [19:0] address, output logic [31:0] data,
                           output logic [1:0] response);
    @(negedge clk);
    axil.arvalid = 1'b1;
    axil.araddr  = address;
    forever begin
      settle();
      if (axil.arready) break;
      @(negedge clk);
    end
    @(negedge clk);
    axil.arvalid = 1'b0;
    axil.rready  = 1'b1;
    await_response(1'b1, address);
    data = axil.rdata;
    response = axil.rresp;
    @(negedge clk);
    axil.rready = 1'b0;
  endtask

  task automatic write_ok(logic [19:0] address, logic [31:0] data);
    logic [1:0] response;
    axil_write(address, data, 4'hF, response);
    if (response !== OKAY) fail($sformatf("write 0x%05x: response %0b", address, response));
  endtask

  task automatic read_ok(logic [19:0] address, output logic [31:0] data);
    logic [1:0] response;
    axil_read(address, data, response);
    if (response !== OKAY) fail($sformatf("read 0x%05x: response %0b", address, response));
  endtask

  task automatic read_expect(string name, logic [19:0] address, logic [31:0] expected);
    logic [31:0] data;
    read_ok(address, data);
    expect_equal(name, data, expected);
  endtask

  // stimulus: the time-domain pss of root 25 once per half-frame, no noise
  localparam int HALF_FRAME = 9600;
  localparam int PSS_START = 3000;
  localparam real AMPLITUDE = 3000.0;
  real pss_re[128];
  real pss_im[128];

  function automatic void build_pss();
    real pi = 3.14159265358979;
    for (int t = 0; t < 128; t++) begin
      pss_re[t] = 0.0;
      pss_im[t] = 0.0;
    end
    for (int n = 0; n < 62; n++) begin
      int  m = (n < 31) ? n : n + 1;
      int  k = (n < 31) ? n - 31 : n - 30;
      real phase = -pi * 25.0 * m * (m + 1) / 63.0;
      for (int t = 0; t < 128; t++) begin
        real turn = 2.0 * pi * k * t / 128.0;
        pss_re[t] += $cos(phase + turn);
        pss_im[t] += $sin(phase + turn);
      end
    end
  endfunction

  function automatic logic [31:0] sample_word(longint beat);
    int position = int'(beat % HALF_FRAME) - PSS_START;
    logic signed [15:0] i_part;
    logic signed [15:0] q_part;
    if (position < 0 || position >= 128) return 32'd0;
    i_part = 16'(int'(AMPLITUDE / 8.0 * pss_re[position]));
    q_part = 16'(int'(AMPLITUDE / 8.0 * pss_im[position]));
    return {q_part, i_part};
  endfunction

  // beats on both antennas of carrier 0, one per period, the first in cycle t0
  bit feeding = 1'b0;
  longint beats = 0;
  longint first_beat_cycle = -1;
  longint next_beat_cycle = 0;

  initial begin
    forever begin
      @(negedge clk);
      tvalid[1:0] = (feeding && cycle >= next_beat_cycle) ? 2'b11 : 2'b00;
      tdata[0] = sample_word(beats);
      tdata[1] = sample_word(beats);
      settle();
      if (tvalid[0] && tready[0]) begin
        if (!tready[1]) fail("antenna 1 refused a beat that antenna 0 took");
        if (first_beat_cycle < 0) first_beat_cycle = cycle;
        if (cycle != first_beat_cycle + beats * PERIOD)
          fail($sformatf(
               "beat %0d accepted in cycle %0d, expected %0d",
               beats,
               cycle,
               first_beat_cycle + beats * PERIOD
               ));
        beats++;
        next_beat_cycle = first_beat_cycle + beats * PERIOD;
      end
    end
  end

  // streams of carrier 1 stay quiet, and tready of a running carrier never drops
  always @(negedge clk) begin
    if (rst_n && tready[3:2] != 2'b00) fail("tready of carrier 1 is high");
    if (feeding && beats > 0 && tready[1:0] != 2'b11) fail("tready of carrier 0 dropped");
  end

  // reset checks
  task automatic check_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (10) begin
      @(negedge clk);
      if (tready !== '0 || axil.awready !== 1'b0 || axil.wready !== 1'b0 || axil.arready !== 1'b0 ||
          axil.bvalid !== 1'b0 || axil.rvalid !== 1'b0 || axi.awvalid !== 1'b0 || axi.wvalid !== 1'b0 ||
          irq !== 1'b0)
        fail("a ready, valid or interrupt output is not low in reset");
    end
    rst_n = 1'b1;

    // the internal reset lets go at the second rising edge after rst_n rises
    @(negedge clk);
    axil.arvalid = 1'b1;
    axil.araddr  = VERSION;
    settle();
    if (axil.awready !== 1'b0 || axil.arready !== 1'b0 || axil.wready !== 1'b0 || tready !== '0)
      fail("a ready output rose before the reset synchronizer released");
    @(negedge clk);
    settle();
    if (axil.arready !== 1'b1) fail("read address not accepted in the first cycle after reset");
  endtask

  initial begin
    rst_n = 1'b0;
    pps = 1'b0;
    tvalid = '0;
    tdata = '0;
    tuser = '0;
    axil.awvalid = 1'b0;
    axil.awprot = 3'b000;
    axil.arprot = 3'b000;
    axi.awready = 1'b1;
    axi.wready = 1'b1;
    axi.bvalid = 1'b0;
    axi.bid = 4'd0;
    axi.bresp = 2'b00;
    axil.awaddr = '0;
    axil.wvalid = 1'b0;
    axil.wdata = '0;
    axil.wstrb = '0;
    axil.bready = 1'b0;
    axil.arvalid = 1'b0;
    axil.araddr = '0;
    axil.rready = 1'b0;
    build_pss();

    void'($value$plusargs("beats=%d", run_beats));
    pps_beat = run_beats * 3 / 5;
    if (pps_beat <= INDEX_CARRY_BEAT)
      $fatal(1, "+beats=%0d puts the pps edge before the index carry", run_beats);

`ifdef HOH_GATE_NETLIST
    if ($test$plusargs("replica_reset")) $fatal(1, "+replica_reset needs the RTL");
    smoke();
`else
    if ($test$plusargs("replica_reset")) replica_reset();
    else smoke();
`endif

    repeat (100) @(posedge clk);
    $display("top: %0d beats, %0d cycles, %0d errors", beats, cycle, errors);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d checks failed", errors);
    $finish;
  end

  task automatic smoke();
    logic [31:0] data;
    logic [1:0] response;
    longint reset_cycle;
    longint pps_cycle;
    longint pps_period;
    longint unsigned pps_index;
    longint unsigned index;

    check_reset();
    reset_cycle = cycle;

    // the read started in the first cycle after reset
    @(negedge clk);
    axil.arvalid = 1'b0;
    axil.rready  = 1'b1;
    repeat (RESPONSE_LIMIT) begin
      settle();
      if (axil.rvalid) break;
      @(negedge clk);
    end
    if (!axil.rvalid) fail("no response to the first read");
    expect_equal("VERSION", axil.rdata, 32'h0000_0100);
    if (axil.rresp !== OKAY) fail("first read not answered with OKAY");
    @(negedge clk);
    axil.rready = 1'b0;

    // identity and reset values
    read_expect("BUILD", BUILD, 32'h0000_0824);
    read_expect("CTRL", CTRL, 32'h0);
    read_expect("RING_SIZE", RING_SIZE, 32'd16);
    read_expect("SEARCH_CFG", CAR0 + SEARCH_CFG, 32'h0000_0021);
    read_expect("CONFIRM_CFG", CAR0 + CONFIRM_CFG, 32'h1400_0082);
    read_expect("CP_CFG", CP_CFG, 32'h27B3_4000);
    read_expect("SSS_CFG", CAR0 + SSS_CFG, 32'h0000_0001);
    read_expect("SSS_CFG carrier 1", CAR1 + SSS_CFG, 32'h0000_0001);

    // configuration write and read back
    write_ok(CAR0 + BACKOFF, 32'h0000_0005);
    read_expect("BACKOFF", CAR0 + BACKOFF, 32'h0000_0005);
    write_ok(CAR1 + SEARCH_CFG, 32'h0000_0081);
    read_expect("SEARCH_CFG carrier 1", CAR1 + SEARCH_CFG, 32'h0000_0081);

    // slave errors
    axil_write(CAR0 + BACKOFF, 32'h0000_0009, 4'b0011, response);
    if (response !== SLVERR) fail("partial write strobe not answered with SLVERR");
    read_expect("BACKOFF after refused write", CAR0 + BACKOFF, 32'h0000_0005);
    axil_write(VERSION, 32'h0000_0001, 4'hF, response);
    if (response !== SLVERR) fail("write to a read-only register not answered with SLVERR");
    axil_read(UNMAPPED, data, response);
    if (response !== SLVERR || data !== 32'h0)
      fail("unmapped read not answered with SLVERR and zero");
    axil_read(CAR0 + EQ_CTRL, data, response);
    if (response !== SLVERR) fail("EQ_CTRL on the scanner not answered with SLVERR");
    axil_write(CAR0 + SEARCH_CFG, 32'h0000_0011, 4'hF, response);
    if (response !== SLVERR) fail("HALF_FRAMES of 1 not answered with SLVERR");
    read_expect("SEARCH_CFG after out-of-range write", CAR0 + SEARCH_CFG, 32'h0000_0021);

    // replicas within 20,000 cycles of reset
    while (cycle < reset_cycle + REPLICA_DEADLINE - 40) @(posedge clk);
    read_ok(STATUS, data);
    if (!data[0]) fail("STATUS.REPLICA_READY not set 20,000 cycles after reset");
    read_ok(IRQ_RAW, data);
    if (!data[IRQ_REPLICA_READY]) fail("IRQ_RAW.REPLICA_READY not set");
    if (irq !== 1'b0) fail("irq_o high with no interrupt enabled");
    write_ok(IRQ_ENABLE, 32'h1 << IRQ_REPLICA_READY);
    repeat (2) @(negedge clk);
    if (irq !== 1'b1) fail("irq_o low with REPLICA_READY raised and enabled");
    write_ok(IRQ_STATUS, 32'h1 << IRQ_REPLICA_READY);
    repeat (2) @(negedge clk);
    if (irq !== 1'b0) fail("irq_o still high after the W1C clear");
    write_ok(IRQ_ENABLE, 32'h0);

    // carrier 0 at 1.4 MHz
    write_ok(CAR0 + CAR_PRELOAD_LO, 32'(PRELOAD));
    write_ok(CAR0 + CAR_PRELOAD_HI, 32'(PRELOAD >> 32));
    if (tready !== '0) fail("tready high before any carrier is enabled");
    write_ok(CTRL, 32'h0000_0001);
    repeat (2) @(posedge clk);
    @(negedge clk);
    if (tready[1:0] !== 2'b11) fail("tready of carrier 0 not high 2 cycles after the CTRL write");
    read_ok(CAR0 + CAR_STATUS, data);
    if (data[1:0] !== 2'b01) fail($sformatf("CAR_STATUS 0x%08x before the first beat", data));
    feeding = 1'b1;

    // one pps edge in the middle of the run
    while (beats < pps_beat) @(posedge clk);
    @(negedge clk);
    pps = 1'b1;
    settle();
    pps_cycle = cycle;
    repeat (4) @(negedge clk);
    pps = 1'b0;
    repeat (8) @(posedge clk);
    read_expect("PPS0_COUNT", CAR0 + PPS0_COUNT, 32'd1);
    pps_period = (pps_cycle - (first_beat_cycle - HALF_PERIOD)) / PERIOD;
    pps_index  = PRELOAD + longint'(pps_period);
    read_expect("PPS0_INDEX_LO", CAR0 + PPS0_INDEX_LO, 32'(pps_index));
    read_expect("PPS0_INDEX_HI", CAR0 + PPS0_INDEX_HI, 32'(pps_index >> 32));
    read_expect("PPS0_PHASE", CAR0 + PPS0_PHASE,
                32'((pps_cycle - (first_beat_cycle - HALF_PERIOD)) % PERIOD));
    read_ok(IRQ_RAW, data);
    if (!data[IRQ_PPS0]) fail("IRQ_RAW.PPS0 not set after a pps edge");

    // a few milliseconds of samples
    while (beats < run_beats) @(posedge clk);
    read_ok(STATUS, data);
    if (data[5:4] !== 2'b01) fail($sformatf("STATUS.RUNNING is %02b, expected 01", data[5:4]));
    read_ok(CAR0 + CAR_STATUS, data);
    if (data[1:0] !== 2'b11) fail($sformatf("CAR_STATUS 0x%08x, ACTIVE and TICK expected", data));
    read_ok(CAR0 + CAR_INDEX_LO, data);
    index = 64'(data);
    read_ok(CAR0 + CAR_INDEX_HI, data);
    index |= 64'(data[15:0]) << 32;
    if (index != PRELOAD + 64'(beats - 1) && index != PRELOAD + 64'(beats))
      fail($sformatf("CAR_INDEX 0x%012x after %0d beats from 0x%012x", index, beats, PRELOAD));
    read_expect("STREAM_GAPS antenna 0", CAR0 + STREAM_GAPS, 32'd0);
    read_expect("STREAM_OVERRUNS antenna 1", CAR0 + STREAM_OVERRUNS + 20'h10, 32'd0);
    read_expect("STREAM_DISCARDS antenna 1", CAR0 + STREAM_DISCARDS + 20'h10, 32'd0);

    // stopping the carrier drops tready
    feeding = 1'b0;
    write_ok(CTRL, 32'h0);
    repeat (2) @(posedge clk);
    @(negedge clk);
    if (tready !== '0) fail("tready still high 2 cycles after ENABLE was cleared");
    read_ok(CAR0 + CAR_STATUS, data);
    if (data[2:0] !== 3'b000) fail($sformatf("CAR_STATUS 0x%08x after the stop", data));
  endtask

`ifndef HOH_GATE_NETLIST
  // fft occupancy seen at the fft ports: input beats, each counted in the cycle after it
  int fft_jobs_held = 0;
  longint fft_beat_cycles = 0;
  longint first_fft_beat_cycle = -1;
  bit fft_beat_seen = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      fft_jobs_held = 0;
      fft_beat_cycles = 0;
      first_fft_beat_cycle = -1;
      fft_beat_seen = 0;
    end else begin
      if (fft_beat_seen) fft_beat_cycles++;
      fft_beat_seen = dut.u_core.u_windows.fft_in_valid;
      if (dut.u_core.u_windows.fft_in_valid && dut.u_core.u_windows.fft_in.first) begin
        fft_jobs_held++;
        if (first_fft_beat_cycle < 0) first_fft_beat_cycle = cycle;
      end
      if (dut.u_core.u_windows.fft_out_valid && dut.u_core.u_windows.fft_out.last) fft_jobs_held--;
    end
  end

  // replica jobs started, and the cycle of the first
  int replica_starts = 0;
  longint first_replica_cycle = -1;

  always @(posedge clk) begin
    if (rst_n && dut.u_core.u_windows.sched_pssgen_start) begin
      replica_starts++;
      if (first_replica_cycle < 0) first_replica_cycle = cycle;
    end
  end

  // A soft reset of carrier 0 right after reset advances the generations of entries 0 to 2,
  // which the replica jobs carry, while those jobs are still waiting to start.
  task automatic replica_reset();
    logic [31:0] data;
    longint reset_cycle;
    longint soft_reset_cycle;
    longint window_cycle;

    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    reset_cycle = cycle;
    write_ok(CTRL, 32'h0000_0100);
    soft_reset_cycle = cycle;
    write_ok(FFT_WINDOW, 32'd30_000);
    window_cycle = cycle;
    write_ok(CTRL, 32'h0);
    if (first_replica_cycle >= 0 && first_replica_cycle <= soft_reset_cycle)
      fail($sformatf(
           "a replica job started in cycle %0d, before the soft reset in cycle %0d",
           first_replica_cycle,
           soft_reset_cycle
           ));
    if (first_fft_beat_cycle >= 0 && first_fft_beat_cycle <= window_cycle)
      fail($sformatf(
           "the first fft beat in cycle %0d came before the FFT_WINDOW write in %0d",
           first_fft_beat_cycle,
           window_cycle
           ));

    while (cycle < reset_cycle + REPLICA_DEADLINE - 40) @(posedge clk);
    read_ok(STATUS, data);
    if (!data[0]) fail("STATUS.REPLICA_READY not set after a soft reset of carrier 0");
    read_ok(IRQ_RAW, data);
    if (!data[IRQ_REPLICA_READY]) fail("IRQ_RAW.REPLICA_READY not set");
    if (replica_starts != 3) fail($sformatf("%0d replica jobs started", replica_starts));

    // the window holds every replica job
    while (cycle < window_cycle + 30_000 + 40) @(posedge clk);
    if (fft_jobs_held != 0) fail("an fft job is still held at the end of the window");
    read_expect("FFT_WINDOWS", FFT_WINDOWS, 32'd1);
    read_expect("FFT_BUSY", FFT_BUSY, 32'(fft_beat_cycles));
    read_expect("FFT_BUSY_PEAK", FFT_BUSY_PEAK, 32'(fft_beat_cycles));
    $display("replica reset: fft input %0d cycles, first replica start in cycle %0d",
             fft_beat_cycles, first_replica_cycle - reset_cycle);
  endtask
`endif

endmodule
