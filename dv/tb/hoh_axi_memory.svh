class hoh_axi_burst;
  int number;
  logic [39:0] address;
  logic [63:0] data[8];
  hoh_axi_resp_e resp;
  longint aw_first_cycle;
  longint aw_cycle;
  longint last_cycle;
  longint b_cycle;
endclass

// write slave for the record DMA: bursts are checked against the port rules, stored when answered
// OKAY, and kept in arrival order for the scoreboard
class hoh_axi_memory;
  virtual hoh_axi_wr_if vif;
  int unsigned aw_ready_percent = 70;
  int unsigned w_ready_percent = 70;
  int unsigned b_delay_max = 6;
  int unsigned error_percent = 0;
  hoh_axi_resp_e error_at[int];

  logic [63:0] memory[longint unsigned];
  hoh_axi_burst bursts[$];
  hoh_axi_burst open_burst;
  int beats;
  int burst_count = 0;
  bit data_done;
  int b_wait;
  bit b_presenting;
  longint reset_release = -1;

  function new(virtual hoh_axi_wr_if vif);
    this.vif = vif;
  endfunction

  function logic [63:0] read_word(longint unsigned address);
    longint unsigned key;
    key = address >> 3;
    return memory.exists(key) ? memory[key] : 64'h0;
  endfunction

  function void check_address(logic [39:0] address);
    void'(hoh_tb_log::check(vif.cb.awid == 0 && vif.cb.awlen == 8'd7 && vif.cb.awsize == 3'd3
                            && vif.cb.awburst == 2'b01 && vif.cb.awlock == 1'b0 && vif.cb.awcache == 4'b0011
                            && vif.cb.awprot == 3'b000 && vif.cb.awqos == 4'd0, "axi_aw_format",
                            $sformatf("burst %0d: id %0d len %0d size %0d burst %0d lock %0d cache %0d prot %0d qos %0d",
                                      burst_count, vif.cb.awid, vif.cb.awlen, vif.cb.awsize, vif.cb.awburst,
                                      vif.cb.awlock, vif.cb.awcache, vif.cb.awprot, vif.cb.awqos)));
    void'(hoh_tb_log::check(address[5:0] == 0, "axi_aw_aligned",
                            $sformatf("burst %0d at 0x%010x not 64-byte aligned", burst_count, address)));
  endfunction

  function hoh_axi_resp_e response(int number);
    if (error_at.exists(number)) return error_at[number];
    if (error_percent > 0 && $urandom_range(99, 0) < error_percent)
      return $urandom_range(1, 0) ? AXI_SLVERR : AXI_DECERR;
    return AXI_OKAY;
  endfunction

  task run();
    longint cycle;
    bit aw_taken;
    bit aw_ready;
    bit w_ready;
    bit aw_next;
    bit w_next;
    bit b_driven;
    vif.cb.awready <= 1'b0;
    vif.cb.wready <= 1'b0;
    vif.cb.bvalid <= 1'b0;
    vif.cb.bid <= '0;
    vif.cb.bresp <= '0;
    aw_ready = 1'b0;
    w_ready = 1'b0;
    b_driven = 1'b0;
    forever begin
      @(vif.cb);
      cycle = vif.cb.cycle;

      // reset ends two edges after rst_n rises; nothing moves until then
      if (!vif.cb.rst_n) begin
        void'(hoh_tb_log::check(!vif.cb.awvalid && !vif.cb.wvalid, "axi_quiet_in_reset",
                                $sformatf("cycle %0d: awvalid %0b wvalid %0b in reset", cycle, vif.cb.awvalid,
                                          vif.cb.wvalid)));
        open_burst = null;
        b_presenting = 1'b0;
        reset_release = -1;
        aw_ready = 1'b0;
        w_ready = 1'b0;
        b_driven = 1'b0;
        vif.cb.awready <= 1'b0;
        vif.cb.wready <= 1'b0;
        vif.cb.bvalid <= 1'b0;
        continue;
      end
      if (reset_release < 0) reset_release = cycle + 2;
      // checked every cycle, so the message is formatted only on a failure
      if (cycle > reset_release) begin
        if (vif.cb.bready) hoh_tb_log::pass("axi_bready_high");
        else hoh_tb_log::fail("axi_bready_high", $sformatf("cycle %0d: bready low", cycle));
      end

      // address
      aw_taken = 1'b0;
      if (vif.cb.awvalid && open_burst != null && open_burst.aw_cycle >= 0)
        hoh_tb_log::fail("axi_one_outstanding", $sformatf("cycle %0d: awvalid before the B handshake", cycle));
      if (vif.cb.awvalid && open_burst == null) begin
        open_burst = new();
        open_burst.number = burst_count;
        open_burst.aw_first_cycle = cycle;
        open_burst.aw_cycle = -1;
        beats = 0;
        data_done = 1'b0;
        b_wait = -1;
      end
      if (vif.cb.awvalid && aw_ready && open_burst != null && open_burst.aw_cycle < 0) begin
        open_burst.aw_cycle = cycle;
        open_burst.address = vif.cb.awaddr;
        check_address(vif.cb.awaddr);
        aw_taken = 1'b1;
      end

      // data, only after the address handshake
      if (vif.cb.wvalid && (open_burst == null || open_burst.aw_cycle < 0 || aw_taken || data_done))
        hoh_tb_log::fail("axi_w_after_aw", $sformatf("cycle %0d: wvalid without an accepted address", cycle));
      else if (vif.cb.wvalid && w_ready) begin
        open_burst.data[beats] = vif.cb.wdata;
        void'(hoh_tb_log::check(vif.cb.wstrb == 8'hff, "axi_w_strobe",
                                $sformatf("burst %0d beat %0d: wstrb 0x%02x", open_burst.number, beats, vif.cb.wstrb)));
        void'(hoh_tb_log::check(vif.cb.wlast == (beats == 7), "axi_w_last",
                                $sformatf("burst %0d beat %0d: wlast %0b", open_burst.number, beats, vif.cb.wlast)));
        beats++;
        if (beats == 8) begin
          data_done = 1'b1;
          open_burst.last_cycle = cycle;
          open_burst.resp = response(open_burst.number);
          b_wait = (b_delay_max == 0) ? 0 : $urandom_range(b_delay_max, 0);
        end
      end

      // response
      if (b_presenting && vif.cb.bready) begin
        open_burst.b_cycle = cycle;
        if (open_burst.resp == AXI_OKAY)
          for (int n = 0; n < 8; n++) memory[(open_burst.address >> 3) + n] = open_burst.data[n];
        bursts.push_back(open_burst);
        burst_count++;
        open_burst = null;
        b_presenting = 1'b0;
        b_wait = -1;
      end else if (!b_presenting && data_done && open_burst != null) begin
        if (b_wait == 0) b_presenting = 1'b1;
        else b_wait--;
      end

      // ready and valid for the next cycle
      aw_next = ($urandom_range(99, 0) < aw_ready_percent);
      w_next = ($urandom_range(99, 0) < w_ready_percent);
      if (aw_next != aw_ready) vif.cb.awready <= aw_next;
      if (w_next != w_ready) vif.cb.wready <= w_next;
      if (b_presenting != b_driven) begin
        vif.cb.bvalid <= b_presenting;
        vif.cb.bresp <= b_presenting ? open_burst.resp : AXI_OKAY;
      end
      aw_ready = aw_next;
      w_ready = w_next;
      b_driven = b_presenting;
    end
  endtask
endclass
