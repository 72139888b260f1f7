typedef struct {
  longint cycle;
  logic [127:0] data;
  logic [1:0] user;
  bit last;
} hoh_element_t;

// random backpressure, now and then in long stalls
class hoh_eq_sink;
  virtual hoh_eq_if vif;
  int unsigned ready_percent = 80;
  int unsigned stall_percent = 0;
  int unsigned stall_cycles = 2000;
  hoh_element_t elements[$];
  int unsigned symbols = 0;
  int unsigned drop_beats = 0;

  function new(virtual hoh_eq_if vif);
    this.vif = vif;
  endfunction

  task run();
    hoh_element_t element;
    int unsigned stall;
    bit ready;
    bit next_ready;
    vif.cb.tready <= 1'b0;
    ready = 1'b0;
    stall = 0;
    forever begin
      @(vif.cb);
      if (!vif.cb.rst_n) begin
        void'(hoh_tb_log::check(!vif.cb.tvalid, "eq_quiet_in_reset", "tvalid in reset"));
        ready = 1'b0;
        vif.cb.tready <= 1'b0;
        continue;
      end
      if (vif.cb.tvalid && ready) begin
        element.cycle = vif.cb.cycle;
        element.data = vif.cb.tdata;
        element.user = vif.cb.tuser;
        element.last = vif.cb.tlast;
        elements.push_back(element);
        if (element.last) symbols++;
        if (element.user[0]) begin
          drop_beats++;
          void'(hoh_tb_log::check(element.last && element.data[95:0] == '0, "eq_drop_beat",
                                  $sformatf("drop beat with tlast %0b data 0x%032x", element.last, element.data)));
        end
        if (element.data[127:118] == '0) hoh_tb_log::pass("eq_reserved_zero");
        else hoh_tb_log::fail("eq_reserved_zero", $sformatf("reserved bits 0x%03x", element.data[127:118]));
      end
      if (stall > 0) stall--;
      else if (stall_percent > 0 && $urandom_range(9999, 0) < stall_percent) stall = stall_cycles;
      next_ready = (stall == 0) && ($urandom_range(99, 0) < ready_percent);
      if (next_ready != ready) vif.cb.tready <= next_ready;
      ready = next_ready;
    end
  endtask
endclass
