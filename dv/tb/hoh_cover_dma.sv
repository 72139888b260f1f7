// Ring events of the report DMA.
module hoh_cover_dma (
    input logic clk,
    input logic rst_n,
    input logic ring_full_drop,
    input logic dma_error
);

  initial begin
    hoh_cover_pkg::declare("ring_full_drop");
    hoh_cover_pkg::declare("dma_error");
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (ring_full_drop) hoh_cover_pkg::hit("ring_full_drop");
      if (dma_error) hoh_cover_pkg::hit("dma_error");
    end
  end

  final hoh_cover_pkg::print_once();

endmodule

bind hoh_report_dma hoh_cover_dma cover_ring (
    .clk           (clk),
    .rst_n         (rst_n),
    .ring_full_drop(full_drop),
    .dma_error     (dma_irq_error_o)
);
