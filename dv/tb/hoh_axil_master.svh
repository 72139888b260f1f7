typedef enum logic [1:0] {
  AXI_OKAY   = 2'b00,
  AXI_EXOKAY = 2'b01,
  AXI_SLVERR = 2'b10,
  AXI_DECERR = 2'b11
} hoh_axi_resp_e;

// one write and one read can be in progress at once, as the slave allows
class hoh_axil_master;
  virtual hoh_axil_if vif;
  semaphore write_lock;
  semaphore read_lock;
  int unsigned max_delay = 3;
  int unsigned response_limit = 16;
  int unsigned command_limit = 24;
  int unsigned command_offset = 'hffff_ffff;
  int unsigned writes = 0;
  int unsigned reads = 0;

  function new(virtual hoh_axil_if vif);
    this.vif = vif;
    write_lock = new(1);
    read_lock = new(1);
  endfunction

  task init();
    vif.cb.awvalid <= 1'b0;
    vif.cb.awaddr <= '0;
    vif.cb.awprot <= '0;
    vif.cb.wvalid <= 1'b0;
    vif.cb.wdata <= '0;
    vif.cb.wstrb <= '0;
    vif.cb.bready <= 1'b0;
    vif.cb.arvalid <= 1'b0;
    vif.cb.araddr <= '0;
    vif.cb.arprot <= '0;
    vif.cb.rready <= 1'b0;
  endtask

  function int unsigned delay();
    return (max_delay == 0) ? 0 : $urandom_range(max_delay, 0);
  endfunction

  // response limit, longer for a cell command whose response waits for the command
  function int unsigned limit_for(int unsigned address);
    return (address[7:0] == 8'h20 && address >= 'h4000 && address < 'h4400) ? command_limit : response_limit;
  endfunction

  task write(int unsigned address, logic [31:0] data, output hoh_axi_resp_e resp,
             input logic [3:0] strobe = 4'hf);
    longint aw_cycle;
    longint w_cycle;
    longint b_cycle;
    int unsigned ready_delay;
    write_lock.get();
    if (!vif.cb.rst_n) @(vif.cb iff vif.cb.rst_n);
    fork
      begin
        repeat (delay()) @(vif.cb);
        vif.cb.awvalid <= 1'b1;
        vif.cb.awaddr <= address[19:0];
        vif.cb.awprot <= 3'($urandom);
        do @(vif.cb); while (!vif.cb.awready && vif.cb.rst_n);
        aw_cycle = vif.cb.cycle;
        vif.cb.awvalid <= 1'b0;
      end
      begin
        repeat (delay()) @(vif.cb);
        vif.cb.wvalid <= 1'b1;
        vif.cb.wdata <= data;
        vif.cb.wstrb <= strobe;
        do @(vif.cb); while (!vif.cb.wready && vif.cb.rst_n);
        w_cycle = vif.cb.cycle;
        vif.cb.wvalid <= 1'b0;
      end
    join
    ready_delay = delay();
    b_cycle = -1;
    for (int unsigned n = 0;; n++) begin
      if (n >= ready_delay) vif.cb.bready <= 1'b1;
      @(vif.cb);
      if (!vif.cb.rst_n) break;
      if (vif.cb.bvalid && b_cycle < 0) b_cycle = vif.cb.cycle;
      if (vif.cb.bvalid && n >= ready_delay) break;
      if (n > 1000) begin
        hoh_tb_log::fail("axil_b_latency", $sformatf("write 0x%05x: no B response", address));
        break;
      end
    end
    vif.cb.bready <= 1'b0;
    resp = hoh_axi_resp_e'(vif.cb.bresp);
    if (vif.cb.rst_n) begin
      longint later;
      later = (aw_cycle > w_cycle) ? aw_cycle : w_cycle;
      void'(hoh_tb_log::check(b_cycle >= 0 && b_cycle - later <= limit_for(address), "axil_b_latency",
                              $sformatf("write 0x%05x: B %0d cycles after the later handshake", address,
                                        b_cycle - later)));
    end
    writes++;
    write_lock.put();
  endtask

  task read(int unsigned address, output logic [31:0] data, output hoh_axi_resp_e resp);
    longint ar_cycle;
    longint r_cycle;
    int unsigned ready_delay;
    read_lock.get();
    if (!vif.cb.rst_n) @(vif.cb iff vif.cb.rst_n);
    repeat (delay()) @(vif.cb);
    vif.cb.arvalid <= 1'b1;
    vif.cb.araddr <= address[19:0];
    vif.cb.arprot <= 3'($urandom);
    do @(vif.cb); while (!vif.cb.arready && vif.cb.rst_n);
    ar_cycle = vif.cb.cycle;
    vif.cb.arvalid <= 1'b0;
    ready_delay = delay();
    r_cycle = -1;
    for (int unsigned n = 0;; n++) begin
      if (n >= ready_delay) vif.cb.rready <= 1'b1;
      @(vif.cb);
      if (!vif.cb.rst_n) break;
      if (vif.cb.rvalid && r_cycle < 0) r_cycle = vif.cb.cycle;
      if (vif.cb.rvalid && n >= ready_delay) break;
      if (n > 1000) begin
        hoh_tb_log::fail("axil_r_latency", $sformatf("read 0x%05x: no R response", address));
        break;
      end
    end
    vif.cb.rready <= 1'b0;
    data = vif.cb.rdata;
    resp = hoh_axi_resp_e'(vif.cb.rresp);
    if (vif.cb.rst_n) begin
      void'(hoh_tb_log::check(r_cycle >= 0 && r_cycle - ar_cycle <= response_limit, "axil_r_latency",
                              $sformatf("read 0x%05x: R %0d cycles after AR", address, r_cycle - ar_cycle)));
      if (resp == AXI_SLVERR)
        void'(hoh_tb_log::check(data == 0, "axil_slverr_data",
                                $sformatf("read 0x%05x: SLVERR with data 0x%08x", address, data)));
    end
    reads++;
    read_lock.put();
  endtask

  // register-level access
  task write_ok(int unsigned address, logic [31:0] data);
    hoh_axi_resp_e resp;
    write(address, data, resp);
    void'(hoh_tb_log::check(resp == AXI_OKAY, "axil_okay",
                            $sformatf("write 0x%05x = 0x%08x: %s", address, data, resp.name())));
  endtask

  task read_ok(int unsigned address, output logic [31:0] data);
    hoh_axi_resp_e resp;
    read(address, data, resp);
    void'(hoh_tb_log::check(resp == AXI_OKAY, "axil_okay", $sformatf("read 0x%05x: %s", address, resp.name())));
  endtask

  task expect_read(int unsigned address, logic [31:0] expected, logic [31:0] mask = '1);
    logic [31:0] data;
    read_ok(address, data);
    void'(hoh_tb_log::check((data & mask) == (expected & mask), "register_value",
                            $sformatf("0x%05x reads 0x%08x, expected 0x%08x under mask 0x%08x", address,
                                      data, expected, mask)));
  endtask

  task expect_write_slverr(int unsigned address, logic [31:0] data, logic [3:0] strobe = 4'hf);
    hoh_axi_resp_e resp;
    write(address, data, resp, strobe);
    void'(hoh_tb_log::check(resp == AXI_SLVERR, "axil_slverr",
                            $sformatf("write 0x%05x: %s, expected SLVERR", address, resp.name())));
  endtask

  task expect_read_slverr(int unsigned address);
    hoh_axi_resp_e resp;
    logic [31:0] data;
    read(address, data, resp);
    void'(hoh_tb_log::check(resp == AXI_SLVERR, "axil_slverr",
                            $sformatf("read 0x%05x: %s, expected SLVERR", address, resp.name())));
  endtask

  // read until the masked value matches, false on time-out
  task poll(int unsigned address, logic [31:0] mask, logic [31:0] value, longint timeout_cycles,
            output bit matched, input int unsigned interval = 64);
    logic [31:0] data;
    longint deadline;
    deadline = vif.cb.cycle + timeout_cycles;
    matched = 1'b0;
    while (vif.cb.cycle < deadline) begin
      read_ok(address, data);
      if ((data & mask) == (value & mask)) begin
        matched = 1'b1;
        return;
      end
      repeat (interval) @(vif.cb);
    end
  endtask

  // a write offered in exactly one cycle, which must be taken in that cycle; call it at a clock edge
  // no later than the one that opens the cycle, or the offer slips by one
  task write_in_cycle(longint cycle, int unsigned address, logic [31:0] data, output hoh_axi_resp_e resp);
    bit aw_done;
    bit w_done;
    write_lock.get();
    while (vif.cb.cycle < cycle - 1) @(vif.cb);
    if (vif.cb.cycle != cycle - 1) hoh_tb_log::fail("axil_first_cycle", $sformatf("cycle %0d already past", cycle));
    vif.cb.awvalid <= 1'b1;
    vif.cb.awaddr <= address[19:0];
    vif.cb.wvalid <= 1'b1;
    vif.cb.wdata <= data;
    vif.cb.wstrb <= 4'hf;
    vif.cb.bready <= 1'b1;
    aw_done = 1'b0;
    w_done = 1'b0;
    @(vif.cb);
    void'(hoh_tb_log::check(vif.cb.cycle == cycle && vif.cb.awready && vif.cb.wready, "axil_first_cycle",
                            $sformatf("write in cycle %0d not taken at once", cycle)));
    forever begin
      if (vif.cb.awready) aw_done = 1'b1;
      if (vif.cb.wready) w_done = 1'b1;
      if (aw_done) vif.cb.awvalid <= 1'b0;
      if (w_done) vif.cb.wvalid <= 1'b0;
      if (aw_done && w_done) break;
      @(vif.cb);
    end
    while (!vif.cb.bvalid) @(vif.cb);
    vif.cb.bready <= 1'b0;
    resp = hoh_axi_resp_e'(vif.cb.bresp);
    write_lock.put();
  endtask
endclass
