// checks
task automatic check(input bit condition, input string message);
  checks++;
  if (!condition) begin
    errors++;
    $error("%s: %s (cycle %0d)", test_name, message, now);
  end
endtask

task automatic check_equal(input longint actual, input longint expected, input string message);
  check(actual == expected, $sformatf("%s: got 0x%0h, expected 0x%0h", message, actual, expected));
endtask

task automatic cycles(input int count);
  repeat (count) @(negedge clk);
endtask

// watchdog
always @(posedge clk) begin
  if (watchdog_cycles > 0 && now > watchdog_cycles) begin
    $fatal(1, "watchdog: %s ran past %0d cycles", test_name, watchdog_cycles);
  end
end

// every load's rotator word removes the fractional offset, round(-FFO 2^32 / N) as in the model
always @(posedge clk) begin
  if (load_valid && tb_load_ready) begin
    longint fraction;
    longint expected;
    longint difference;
    longint limit;
    real exact;
    fraction = longint'(load_freq) - (longint'(load_ifo) <<< 16);
    exact = -real'(fraction) / 65536.0 / real'(bw_fft_points(tb_bw[load_carrier])) * 4294967296.0;
    expected = longint'(exact) & 32'hFFFF_FFFF;
    difference = (longint'(load_word) - expected) & 32'hFFFF_FFFF;
    if (difference >= 64'h8000_0000) difference = 64'h1_0000_0000 - difference;

    // the 1536-point word is a constant product within 8 ppm of 2^16 / N
    limit = 0;
    if (tb_bw[load_carrier] == BW_15M) limit = longint'(exact < 0 ? -exact : exact) / 125000 + 1;
    check(difference <= limit, $sformatf(
          "load word 0x%0h for frequency %0d and ifo %0d, expected 0x%0h",
          load_word,
          load_freq,
          load_ifo,
          expected
          ));
  end
end

// time base model: ticks every P cycles, 15, 15, 14 at 15 MHz
bit tb_run[NUM_CARRIERS];
bit tb_auto_wrap[NUM_CARRIERS];
int tick_count[NUM_CARRIERS];
int frame_pos[NUM_CARRIERS];
longint tick_cycle[NUM_CARRIERS][longint];

function automatic int period_of(hoh_bw_e bw, longint index);
  if (bw == BW_15M) return (index % 3 == 2) ? 14 : 15;
  return bw_cycles_per_sample(bw);
endfunction

longint index_load[NUM_CARRIERS];
bit wrap_request[NUM_CARRIERS];
bit wrap_on_write[NUM_CARRIERS];
bit wrap_on_command[NUM_CARRIERS];
logic [NUM_CARRIERS-1:0] carrier_write;
assign carrier_write[0] = regs.g_carrier[0].regs_carrier.acc_valid_i &&
      regs.g_carrier[0].regs_carrier.acc_write_i;
assign carrier_write[1] = regs.g_carrier[1].regs_carrier.acc_valid_i &&
      regs.g_carrier[1].regs_carrier.acc_write_i;

always @(negedge clk) begin
  for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
    tb_tick[carrier] <= 1'b0;
    tb_wrap[carrier] <= wrap_request[carrier] ||
          (wrap_on_write[carrier] && carrier_write[carrier]) ||
          (wrap_on_command[carrier] && regs.regs_cells.acc_command_o);
    if (wrap_on_command[carrier] && regs.regs_cells.acc_command_o) begin
      wrap_on_command[carrier] = 1'b0;
    end
    if (wrap_on_write[carrier] && carrier_write[carrier]) wrap_on_write[carrier] = 1'b0;
    wrap_request[carrier] = 1'b0;
    if (index_load[carrier] >= 0) begin
      tb_index[carrier] <= index_load[carrier];
      index_load[carrier] = -1;
      tick_count[carrier] = 0;
      frame_pos[carrier]  = 0;
    end else if (tb_run[carrier] && rst_n) begin
      tick_count[carrier] = tick_count[carrier] + 1;
      if (tick_count[carrier] >= period_of(tb_bw[carrier], tb_index[carrier])) begin
        tick_count[carrier] = 0;
        tb_tick[carrier]  <= 1'b1;
        tb_index[carrier] <= tb_index[carrier] + 1;
        tick_cycle[carrier][tb_index[carrier]+1] = now;
        frame_pos[carrier] = frame_pos[carrier] + 1;
        if (frame_pos[carrier] == 20 * bw_slot_samples(tb_bw[carrier])) begin
          frame_pos[carrier] = 0;
          if (tb_auto_wrap[carrier]) tb_wrap[carrier] <= 1'b1;
        end
      end
    end
  end
end

// axi4-lite master
int axil_stall;

task automatic axil_write(input logic [19:0] address, input logic [31:0] data,
                          input logic [3:0] strobe, output logic [1:0] response);
  int aw_delay;
  int w_delay;
  aw_delay = axil_stall > 0 ? $urandom_range(0, axil_stall) : 0;
  w_delay  = axil_stall > 0 ? $urandom_range(0, axil_stall) : 0;
  fork
    begin
      repeat (aw_delay) @(negedge clk);
      s_axil_awvalid = 1'b1;
      s_axil_awaddr  = address;
      while (!s_axil_awready) @(negedge clk);
      @(negedge clk);
      s_axil_awvalid = 1'b0;
      s_axil_awaddr  = $urandom;
    end
    begin
      repeat (w_delay) @(negedge clk);
      s_axil_wvalid = 1'b1;
      s_axil_wdata  = data;
      s_axil_wstrb  = strobe;
      while (!s_axil_wready) @(negedge clk);
      @(negedge clk);
      s_axil_wvalid = 1'b0;
      s_axil_wdata  = $urandom;
    end
  join
  s_axil_bready = 1'b1;
  while (!s_axil_bvalid) @(negedge clk);
  response = s_axil_bresp;
  @(negedge clk);
  s_axil_bready = 1'b0;
endtask

task automatic axil_read(input logic [19:0] address, output logic [31:0] data,
                         output logic [1:0] response);
  s_axil_arvalid = 1'b1;
  s_axil_araddr  = address;
  while (!s_axil_arready) @(negedge clk);
  @(negedge clk);
  s_axil_arvalid = 1'b0;
  s_axil_rready  = 1'b1;
  while (!s_axil_rvalid) @(negedge clk);
  data = s_axil_rdata;
  response = s_axil_rresp;
  @(negedge clk);
  s_axil_rready = 1'b0;
endtask

task automatic write_ok(input logic [19:0] address, input logic [31:0] data);
  logic [1:0] response;
  axil_write(address, data, 4'hF, response);
  check(response == 2'b00, $sformatf("write 0x%05h = 0x%08h refused", address, data));
endtask

task automatic read_ok(input logic [19:0] address, output logic [31:0] data);
  logic [1:0] response;
  axil_read(address, data, response);
  check(response == 2'b00, $sformatf("read 0x%05h refused", address));
endtask

// axi4 slave memory with random backpressure and injected errors
int aw_stall;
int w_stall;
int b_stall;
longint memory[longint];
typedef struct {
  longint address;
  logic [63:0] data[8];
  logic [1:0] response;
  longint aw_cycle;
} burst_t;
burst_t bursts[$];
int error_bursts[$];
int burst_count;
bit aw_seen;
longint aw_address;
longint aw_cycle;
int w_beat;
logic [63:0] w_data[8];
bit b_pending;
int b_wait;
logic [1:0] b_response;

always @(posedge clk) begin
  if (!rst_n) begin
    m_axi_awready <= 1'b0;
    m_axi_wready  <= 1'b0;
    m_axi_bvalid  <= 1'b0;
    aw_seen = 1'b0;
    w_beat = 0;
    b_pending = 1'b0;
  end else begin
    if (m_axi_awvalid && m_axi_awready) begin
      check(!aw_seen && !b_pending, "second burst before the previous response");
      check(
          m_axi_awaddr[5:0] == 0 && m_axi_awlen == 7 && m_axi_awsize == 3 && m_axi_awburst == 2'b01,
          "burst attributes");
      aw_seen = 1'b1;
      aw_address = m_axi_awaddr;
      aw_cycle = now;
      w_beat = 0;
    end
    if (m_axi_wvalid && m_axi_wready) begin
      check(aw_seen, "write data before its address");
      check(m_axi_wstrb == 8'hFF, "strobe");
      check(m_axi_wlast == (w_beat == 7), "wlast");
      w_data[w_beat] = m_axi_wdata;
      w_beat++;
      if (w_beat == 8) begin
        burst_t burst;
        burst.address = aw_address;
        burst.data = w_data;
        burst.aw_cycle = aw_cycle;
        burst.response = 2'b00;
        foreach (error_bursts[index]) begin
          if (error_bursts[index] == burst_count) burst.response = 2'b10;
        end
        if (burst.response == 2'b00) begin
          for (int beat = 0; beat < 8; beat++) memory[(aw_address>>3)+beat] = w_data[beat];
        end
        bursts.push_back(burst);
        burst_count++;
        aw_seen = 1'b0;
        b_pending = 1'b1;
        b_wait = b_stall > 0 ? $urandom_range(0, b_stall) : 0;
        b_response = burst.response;
      end
    end
    if (m_axi_bvalid && m_axi_bready) begin
      b_pending = 1'b0;
    end

    m_axi_awready <= (aw_stall == 0) || ($urandom_range(0, 99) >= aw_stall);
    m_axi_wready  <= (w_stall == 0) || ($urandom_range(0, 99) >= w_stall);
    if (m_axi_bvalid && m_axi_bready) begin
      m_axi_bvalid <= 1'b0;
    end else if (b_pending && !m_axi_bvalid) begin
      if (b_wait > 0) begin
        b_wait--;
      end else begin
        m_axi_bvalid <= 1'b1;
        m_axi_bresp  <= b_response;
      end
    end
  end
end

// snapshot image source: beat n of a snapshot carries 0x5A00_0000_0000_0000 + n
int snap_beat;
always @(posedge clk) begin
  if (!rst_n) begin
    snap_beat = 0;
  end else if (tb_snap_valid && snap_ready) begin
    snap_beat = (snap_beat + 1) % 136;
  end
  tb_snap_valid <= rst_n;
  tb_snap_data  <= 64'h5A00_0000_0000_0000 + snap_beat;
end

// table ports of the sss detector and the channel estimator: the detector takes a request
// after a random wait and answers in the next cycle, the estimator answers reads at once
int tbl_stall;
int tbl_waited;
logic [31:0] sss_table[2048];
logic [31:0] pilot_table[int];
always @(posedge clk) begin
  tb_sss_tbl_done   <= 1'b0;
  tb_pilot_rd_valid <= 1'b0;
  if (rst_n && regs_sss_tbl_en && tb_sss_tbl_ready) begin
    logic [10:0] address;
    address = {regs_sss_tbl_sign, regs_sss_tbl_addr};
    tb_sss_tbl_done <= 1'b1;
    if (regs_sss_tbl_we) sss_table[address] = regs_sss_tbl_wdata;
    tb_sss_tbl_rdata <= regs_sss_tbl_we ? 32'd0 : sss_table[address];
  end
  if (rst_n && regs_pilot_en) begin
    if (regs_pilot_we) begin
      pilot_table[{regs_pilot_cell, regs_pilot_addr}] = regs_pilot_wdata;
    end else begin
      tb_pilot_rd_valid <= 1'b1;
      tb_pilot_rdata <= pilot_table.exists(
          {regs_pilot_cell, regs_pilot_addr}
      ) ? pilot_table[{regs_pilot_cell, regs_pilot_addr}] : 32'hDEAD_0000;
    end
  end
  // the random wait stays within the register block's 12-cycle table limit
  if (regs_sss_tbl_en && !tb_sss_tbl_ready) tbl_waited++;
  else tbl_waited = 0;
  tb_sss_tbl_ready <= (tbl_stall == 0) ||
      (tbl_stall == 1 && ($urandom_range(0, 3) == 0 || tbl_waited >= 6));
end

// reset and idle values
task automatic idle_inputs();
  s_axil_awvalid = 1'b0;
  s_axil_awaddr = '0;
  s_axil_wvalid = 1'b0;
  s_axil_wdata = '0;
  s_axil_wstrb = '0;
  s_axil_bready = 1'b0;
  s_axil_arvalid = 1'b0;
  s_axil_araddr = '0;
  s_axil_rready = 1'b0;
  m_axi_bid = '0;
  for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
    tb_run[carrier] = 1'b0;
    tb_auto_wrap[carrier] = 1'b0;
    tick_count[carrier] = 0;
    frame_pos[carrier] = 0;
    index_load[carrier] = 0;
    wrap_request[carrier] = 1'b0;
    wrap_on_write[carrier] = 1'b0;
    wrap_on_command[carrier] = 1'b0;
  end
  tb_bw = '{default: BW_20M};
  tb_running = '0;
  tb_start = '0;
  tb_pps = '0;
  tb_pps_valid = '0;
  tb_pps_index = '0;
  tb_pps_phase = '0;
  tb_pps_count = '0;
  tb_replica_ready = 1'b0;
  tb_search_running = '0;
  tb_half_frames = '0;
  tb_ingress_counts = '0;
  tb_deadline_drop = '0;
  tb_irq_drop = 1'b0;
  tb_fft_busy = 1'b0;
  tb_eq_drop = 1'b0;
  tb_peaks_valid = '0;
  tb_peaks = '0;
  tb_peak_count = '0;
  tb_job_ready = 1'b1;
  tb_confirm_room = 6'd32;
  tb_loop_ready = 1'b1;
  tb_drop_valid = 1'b0;
  tb_drop = '0;
  tb_cp_valid = 1'b0;
  tb_cp = '0;
  tb_sss_valid = 1'b0;
  tb_sss = '0;
  tb_meas_valid = 1'b0;
  tb_meas = '0;
  tb_track_valid = 1'b0;
  tb_track_carrier = '0;
  tb_track_entry = '0;
  tb_track_gen = '0;
  tb_track_slot = '0;
  tb_track_frame_start = '0;
  tb_track_frame_frac = '0;
  tb_track_freq = '0;
  tb_track_word = '0;
  tb_track_lock = LOCK_ACQUIRING;
  tb_track_timing_valid = 1'b0;
  tb_track_freq_valid = 1'b0;
  tb_track_timing_error = '0;
  tb_track_freq_error = '0;
  tb_track_earlier_set = 1'b0;
  tb_load_ready = 1'b1;
  tb_snap_capture_valid = 1'b0;
  tb_snap_capture_carrier = '0;
  tb_snap_capture_entry = '0;
  tb_snap_capture_gen = '0;
  tb_snap_capture_slot = '0;
  tb_sss_req_ready = 1'b1;
  tbl_stall = 1;
endtask

task automatic apply_reset(input int length);
  @(negedge clk);
  rst_n = 1'b0;
  idle_inputs();
  repeat (length) @(negedge clk);
  rst_n = 1'b1;
endtask

// one-cycle pulse on a testbench input
task automatic pulse_track(input int carrier, input int entry, input int gen, input int slot,
                           input longint frame_start, input hoh_lock_e lock);
  @(negedge clk);
  tb_track_valid = 1'b1;
  tb_track_carrier = carrier;
  tb_track_entry = entry;
  tb_track_gen = gen;
  tb_track_slot = slot;
  tb_track_frame_start = frame_start;
  tb_track_lock = lock;
  @(negedge clk);
  tb_track_valid = 1'b0;
endtask

// cell registers
function automatic logic [19:0] cell_reg(input int carrier, input int entry, input int offset);
  return 20'h04000 + 20'h40 * (8 * carrier + entry) + offset;
endfunction

function automatic logic [19:0] car_reg(input int carrier, input int offset);
  return 20'h01000 + 20'h1000 * carrier + offset;
endfunction
