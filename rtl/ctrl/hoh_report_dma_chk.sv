// a checker reads only the parts of the bound module's buses that its properties need
/* verilator lint_off UNUSEDSIGNAL */
module hoh_report_dma_chk
  import hoh_pkg::*;
  import hoh_ctrl_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            m_axi_awvalid,
    input logic                            m_axi_awready,
    input logic           [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic           [           7:0] m_axi_awlen,
    input logic           [           2:0] m_axi_awsize,
    input logic           [           1:0] m_axi_awburst,
    input logic                            m_axi_wvalid,
    input logic                            m_axi_wready,
    input logic           [AXI_DATA_W-1:0] m_axi_wdata,
    input logic                            m_axi_wlast,
    input logic                            m_axi_bvalid,
    input logic                            m_axi_bready,
    input logic           [           1:0] m_axi_bresp,
    input hoh_ring_cfg_t                   regs_dma_cfg_i,
    input logic                            regs_dma_start_i,
    input logic           [RING_PTR_W-1:0] wr_q,
    input logic           [RING_PTR_W-1:0] wr_next_q,
    input logic                            record_aw,
    input logic                            record_b,
    input logic                            take,
    input logic                            aw_fire,
    input logic                            asm_dma_rec_valid_i,
    input hoh_rec_entry_t                  asm_dma_rec_i,
    input hoh_rec_entry_t                  head,
    input logic           [           3:0] state_q,
    input logic           [           2:0] beat_q,
    input logic                            queue_drop,
    input logic                            full_drop,
    input logic                            stop_drop
);

  // valid held with a stable payload until ready
  aw_hold_a :
  assert property (@(posedge clk) rst_n && m_axi_awvalid && !m_axi_awready |=>
      !rst_n || (m_axi_awvalid && $stable(
      m_axi_awaddr
  )));

  w_hold_a :
  assert property (@(posedge clk) rst_n && m_axi_wvalid && !m_axi_wready |=>
      !rst_n || (m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  )));

  // bursts of eight beats, 64-byte aligned
  burst_shape_a :
  assert property (@(posedge clk) rst_n && m_axi_awvalid |->
      m_axi_awlen == 8'd7 && m_axi_awsize == 3'd3 && m_axi_awburst == 2'b01 &&
      m_axi_awaddr[5:0] == 6'd0);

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
  assert property (@(posedge clk) rst_n && m_axi_awvalid |-> !outstanding_q);

  w_after_aw_a :
  assert property (@(posedge clk) rst_n && m_axi_wvalid |-> outstanding_q && beats_q < 4'd8);

  wlast_a :
  assert property (@(posedge clk) rst_n && m_axi_wvalid |-> m_axi_wlast == (beats_q == 4'd7));

  // ring: the pointer moves once per okay response and only then
  pointer_moves_on_okay_a :
  assert property (@(posedge clk) rst_n && !regs_dma_start_i &&
      !(record_b && m_axi_bresp == 2'b00) |=>
      !rst_n || $stable(
      wr_q
  ));

  pointer_advance_a :
  assert property (@(posedge clk) rst_n && !regs_dma_start_i && record_b && m_axi_bresp == 2'b00 |=>
      !rst_n || wr_q == $past(
      wr_next_q
  ));

  // record bursts go to the write slot
  localparam logic [3:0] STATE_IDLE = 4'd1;
  localparam logic [3:0] STATE_AW = 4'd2;
  localparam logic [3:0] STATE_W = 4'd3;

  record_slot_a :
  assert property (@(posedge clk) rst_n && m_axi_awvalid &&
      state_q inside {STATE_IDLE, STATE_AW} |->
      m_axi_awaddr[AXI_ADDR_W-1:6] == regs_dma_cfg_i.base + (AXI_ADDR_W - 6)'(wr_q));

  // records leave the queue in release order, each taken once, and a taken record is written
  // once or counted as dropped
  localparam int unsigned ORDER_DEPTH = 64;
  localparam int unsigned ORDER_W = $clog2(ORDER_DEPTH);

  logic [15:0] order_q[ORDER_DEPTH];
  logic [ORDER_W-1:0] released_q;
  logic [ORDER_W-1:0] taken_q;
  logic [15:0] expected_seq;
  logic [15:0] taken_seq_q;
  logic enqueued;

  assign enqueued = asm_dma_rec_valid_i && !queue_drop;
  assign expected_seq = released_q == taken_q ? asm_dma_rec_i.record.w0.seq_number :
      order_q[taken_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_q  <= '0;
      taken_q     <= '0;
      taken_seq_q <= '0;
    end else begin
      if (enqueued) begin
        order_q[released_q] <= asm_dma_rec_i.record.w0.seq_number;
        released_q <= released_q + 1'b1;
      end
      if (take && state_q == STATE_IDLE) begin
        taken_q <= taken_q + 1'b1;
        taken_seq_q <= head.record.w0.seq_number;
      end
    end
  end

  release_order_a :
  assert property (@(posedge clk) rst_n && take && state_q == STATE_IDLE |->
      released_q != taken_q || enqueued);

  release_order_seq_a :
  assert property (@(posedge clk) rst_n && take && state_q == STATE_IDLE |->
      head.record.w0.seq_number == expected_seq);

  taken_once_a :
  assert property (@(posedge clk) rst_n && take && state_q == STATE_IDLE |-> $onehot(
      {record_aw, full_drop, stop_drop}
  ));

  written_record_a :
  assert property (@(posedge clk) rst_n && m_axi_wvalid && state_q == STATE_W && beat_q == '0 |->
      m_axi_wdata[15:0] == taken_seq_q);

  // a record burst never starts into a full ring, so no unread slot is overwritten
  never_past_rd_a :
  assert property (@(posedge clk) rst_n && record_aw && take |->
      wr_next_q != regs_dma_cfg_i.rd &&
      wr_next_q == ((wr_q + 1'b1 == regs_dma_cfg_i.size) ? '0 : wr_q + 1'b1));

endmodule

bind hoh_report_dma hoh_report_dma_chk u_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .m_axi_awvalid      (m_axi_awvalid),
    .m_axi_awready      (m_axi_awready),
    .m_axi_awaddr       (m_axi_awaddr),
    .m_axi_awlen        (m_axi_awlen),
    .m_axi_awsize       (m_axi_awsize),
    .m_axi_awburst      (m_axi_awburst),
    .m_axi_wvalid       (m_axi_wvalid),
    .m_axi_wready       (m_axi_wready),
    .m_axi_wdata        (m_axi_wdata),
    .m_axi_wlast        (m_axi_wlast),
    .m_axi_bvalid       (m_axi_bvalid),
    .m_axi_bready       (m_axi_bready),
    .m_axi_bresp        (m_axi_bresp),
    .regs_dma_cfg_i     (regs_dma_cfg_i),
    .regs_dma_start_i   (regs_dma_start_i),
    .wr_q               (wr_q),
    .wr_next_q          (wr_next_q),
    .record_aw          (record_aw),
    .record_b           (record_b),
    .take               (take),
    .aw_fire            (aw_fire),
    .asm_dma_rec_valid_i(asm_dma_rec_valid_i),
    .asm_dma_rec_i      (asm_dma_rec_i),
    .head               (head),
    .state_q            (4'(state_q)),
    .beat_q             (beat_q),
    .queue_drop         (queue_drop),
    .full_drop          (full_drop),
    .stop_drop          (stop_drop)
);
/* verilator lint_on UNUSEDSIGNAL */
