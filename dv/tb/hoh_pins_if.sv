interface hoh_pins_if (
  input logic clk
);
  logic rst_n;
  logic pps;
  logic irq;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  clocking cb @(posedge clk);
    default input #1step;
    input rst_n, irq, pps, cycle;
  endclocking
endinterface
