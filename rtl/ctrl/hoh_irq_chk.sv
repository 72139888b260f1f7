module hoh_irq_chk
  import hoh_ctrl_pkg::*;
#(
    parameter logic [IRQ_W-1:0] SOURCE_MASK = '1
) (
    input logic             clk,
    input logic             rst_n,
    input logic [IRQ_W-1:0] irq_event_i,
    input logic [IRQ_W-1:0] irq_raw_o,
    input logic [IRQ_W-1:0] irq_enable_o,
    input logic             irq_o
);

  // every event of a present source is recorded, whatever a clear in the same cycle
  event_recorded_a :
  assert property (@(posedge clk) rst_n && |(irq_event_i & SOURCE_MASK) |=> !rst_n || (($past(
      irq_event_i
  ) & SOURCE_MASK) & ~irq_raw_o) == '0);

  absent_never_set_a :
  assert property (@(posedge clk) rst_n |-> (irq_raw_o & ~SOURCE_MASK) == '0);

  level_a :
  assert property (@(posedge clk) rst_n |-> irq_o == |(irq_raw_o & irq_enable_o));

endmodule

bind hoh_irq hoh_irq_chk #(.SOURCE_MASK(SOURCE_MASK)) u_chk (.*);
