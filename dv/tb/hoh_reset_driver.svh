// The design's synchronizer lets its reset go at the second rising edge after rst_n rises, so
// first_cycle is the first cycle in which the design runs.
class hoh_reset_driver;
  virtual hoh_pins_if vif;
  longint first_cycle = -1;
  int unsigned resets = 0;

  function new(virtual hoh_pins_if vif);
    this.vif = vif;
    vif.rst_n = 1'b0;
  endfunction

  task reset(int unsigned cycles = 8, int unsigned phase_percent = 30);
    @(vif.cb);
    #(CLOCK_PERIOD * phase_percent / 100);
    vif.rst_n = 1'b0;
    repeat (cycles) @(vif.cb);
    #(CLOCK_PERIOD * phase_percent / 100);
    vif.rst_n = 1'b1;
    first_cycle = vif.cb.cycle + 1 + RESET_SYNC_EDGES;
    resets++;
    while (vif.cb.cycle < first_cycle - 1) @(vif.cb);
  endtask

  function bit in_reset(longint cycle);
    return !vif.rst_n || cycle < first_cycle;
  endfunction
endclass

class hoh_watchdog;
  static task run(virtual hoh_pins_if vif, longint limit);
    while (vif.cb.cycle < limit) @(vif.cb);
    $fatal(1, "watchdog: test still running after %0d cycles", limit);
  endtask

  // a run cut short for its coverage ends without a verdict
  static task stop(virtual hoh_pins_if vif, longint limit);
    while (vif.cb.cycle < limit) @(vif.cb);
    $display("run stopped at cycle %0d, before the end of the test", limit);
    $finish;
  endtask
endclass
