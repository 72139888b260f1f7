// Rows of the interface manual's table of meeting requests that the register block resolves.
module hoh_cover_regs
  import hoh_pkg::*;
  import hoh_ctrl_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  write_ready,
    input logic                  read_ready,
    input logic                  global_write,
    input logic [          11:0] offset,
    input logic [          31:0] write_data,
    input logic [     IRQ_W-1:0] irq_event,
    input logic [RING_PTR_W-1:0] ring_wr
);

  initial begin
    hoh_cover_pkg::declare("meet_axil_read_write");
    hoh_cover_pkg::declare("meet_irq_clear_event");
    hoh_cover_pkg::declare("meet_irq_two_events");
    hoh_cover_pkg::declare("meet_ring_rd_write_wr_advance");
  end

  logic [RING_PTR_W-1:0] ring_wr_q;

  always @(posedge clk) begin
    ring_wr_q <= ring_wr;
    if (rst_n) begin
      if (write_ready && read_ready) hoh_cover_pkg::hit("meet_axil_read_write");
      if (global_write && offset == 12'h020 && |(write_data[IRQ_W-1:0] & irq_event)) begin
        hoh_cover_pkg::hit("meet_irq_clear_event");
      end
      if ($countones(irq_event) > 1) hoh_cover_pkg::hit("meet_irq_two_events");
      if (global_write && offset == 12'h110 && ring_wr != ring_wr_q) begin
        hoh_cover_pkg::hit("meet_ring_rd_write_wr_advance");
      end
    end
  end

  final hoh_cover_pkg::print_once();

endmodule

bind hoh_regs hoh_cover_regs cover_meetings (
    .clk         (clk),
    .rst_n       (rst_n),
    .write_ready (acc_state_q == ACC_IDLE && aw_valid_q && w_valid_q && !b_valid_q),
    .read_ready  (ar_valid_q && !r_valid_q),
    .global_write(regs_global.global_write),
    .offset      (regs_global.acc_offset_i),
    .write_data  (regs_global.acc_wdata_i),
    .irq_event   (regs_global.irq_event),
    .ring_wr     (regs_global.dma_regs_status_i.wr)
);
