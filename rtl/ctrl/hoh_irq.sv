module hoh_irq
  import hoh_ctrl_pkg::*;
#(
    parameter logic [IRQ_W-1:0] SOURCE_MASK = '1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [IRQ_W-1:0] irq_event_i,
    input  logic             regs_irq_clear_valid_i,
    input  logic [IRQ_W-1:0] regs_irq_clear_mask_i,
    input  logic             regs_irq_enable_valid_i,
    input  logic [IRQ_W-1:0] regs_irq_enable_i,
    output logic [IRQ_W-1:0] irq_raw_o,
    output logic [IRQ_W-1:0] irq_enable_o,
    output logic [IRQ_W-1:0] irq_status_o,
    output logic             irq_o
);

  logic [IRQ_W-1:0] raw_q;
  logic [IRQ_W-1:0] enable_q;
  logic [IRQ_W-1:0] clear;

  // an event wins over a clear of the same bit
  assign clear = regs_irq_clear_valid_i ? regs_irq_clear_mask_i : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_q <= '0;
    end else if (regs_irq_clear_valid_i || |irq_event_i) begin
      raw_q <= ((raw_q & ~clear) | irq_event_i) & SOURCE_MASK;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= '0;
    end else if (regs_irq_enable_valid_i) begin
      enable_q <= regs_irq_enable_i;
    end
  end

  assign irq_raw_o = raw_q;
  assign irq_enable_o = enable_q;
  assign irq_status_o = raw_q & enable_q;
  assign irq_o = |(raw_q & enable_q);

endmodule
