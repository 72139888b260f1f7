class hoh_pps_driver;
  virtual hoh_pins_if vif;
  longint rise_cycles[$];

  function new(virtual hoh_pins_if vif);
    this.vif = vif;
    vif.pps = 1'b0;
  endfunction

  // rising edge inside cycle k, phase_percent of a period after the clock edge that opens it
  task pulse(longint k, int unsigned phase_percent = 50, int unsigned high_cycles = 4);
    if (phase_percent < 5 || phase_percent > 95)
      hoh_tb_log::fail("pps_driver", $sformatf("phase %0d%% too close to a clock edge", phase_percent));
    if (high_cycles < 2) hoh_tb_log::fail("pps_driver", "high time under 2 cycles");
    do @(vif.cb); while (vif.cb.cycle < k - 1);
    if (vif.cb.cycle != k - 1) begin
      hoh_tb_log::fail("pps_driver", $sformatf("cycle %0d already past", k));
      return;
    end
    #(CLOCK_PERIOD * phase_percent / 100);
    vif.pps = 1'b1;
    rise_cycles.push_back(k);
    repeat (high_cycles) @(vif.cb);
    #(CLOCK_PERIOD * phase_percent / 100);
    vif.pps = 1'b0;
    repeat (2) @(vif.cb);
  endtask

  // one pulse per second of the clock, starting in cycle first
  task run_seconds(longint first, int unsigned count, int unsigned phase_percent = 50);
    for (int unsigned n = 0; n < count; n++) pulse(first + longint'(n) * CLK_HZ, phase_percent);
  endtask
endclass
