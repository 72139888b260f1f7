// a checker reads only the parts of the bound module's buses that its properties need
/* verilator lint_off UNUSEDSIGNAL */
module hoh_report_dma_chk
  import hoh_pkg::*;
  import hoh_ctrl_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           m_axi_awvalid,
    input logic                           m_axi_awready,
    input logic          [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic          [           7:0] m_axi_awlen,
    input logic          [           2:0] m_axi_awsize,
    input logic          [           1:0] m_axi_awburst,
    input logic                           m_axi_wvalid,
    input logic                           m_axi_wready,
    input logic          [AXI_DATA_W-1:0] m_axi_wdata,
    input logic                           m_axi_wlast,
    input logic                           m_axi_bvalid,
    input logic                           m_axi_bready,
    input logic          [           1:0] m_axi_bresp,
    input hoh_ring_cfg_t                  regs_dma_cfg_i,
    input logic                           regs_dma_start_i,
    input logic          [RING_PTR_W-1:0] wr_q,
    input logic          [RING_PTR_W-1:0] wr_next_q,
    input logic                           record_aw,
    input logic                           record_b,
    input logic                           take,
    input logic                           aw_fire
);

  // valid held with a stable payload until ready
  aw_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ));

  w_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_wvalid && !m_axi_wready |=>
                   m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ));

  // bursts of eight beats, 64-byte aligned
  burst_shape_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid |-> m_axi_awlen == 8'd7 && m_axi_awsize == 3'd3 &&
                   m_axi_awburst == 2'b01 && m_axi_awaddr[5:0] == 6'd0);

  nothing_in_reset_a :
  assert property (@(posedge clk) !rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready);

  // one burst outstanding: address, eight beats, response
  logic outstanding_q;
  logic [3:0] beats_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= 1'b0;
      beats_q <= '0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        outstanding_q <= 1'b1;
        beats_q <= '0;
      end else if (m_axi_bvalid && m_axi_bready) begin
        outstanding_q <= 1'b0;
      end
      if (m_axi_wvalid && m_axi_wready) beats_q <= beats_q + 1'b1;
    end
  end

  single_burst_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> !outstanding_q);

  w_after_aw_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_wvalid |-> outstanding_q && beats_q < 4'd8);

  wlast_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_wvalid |-> m_axi_wlast == (beats_q == 4'd7));

  // ring: the pointer moves once per okay response and only then
  pointer_moves_on_okay_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !regs_dma_start_i && !(record_b && m_axi_bresp == 2'b00) |=> $stable(
      wr_q
  ));

  pointer_advance_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !regs_dma_start_i && record_b && m_axi_bresp == 2'b00 |=>
                   wr_q == $past(
      wr_next_q
  ));

  // a record burst never starts into a full ring, so no unread slot is overwritten
  never_past_rd_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   record_aw && take |-> wr_next_q != regs_dma_cfg_i.rd &&
                   wr_next_q == ((wr_q + 1'b1 == regs_dma_cfg_i.size) ? '0 : wr_q + 1'b1));

endmodule

bind hoh_report_dma hoh_report_dma_chk u_chk (.*);
/* verilator lint_on UNUSEDSIGNAL */
