module ring_formal
  import hoh_pkg::*;
  import hoh_ctrl_pkg::*;
(
    input logic                  clk,
    input logic                  release_valid,
    input logic                  release_snapshot,
    input logic                  fw_enable,
    input logic                  fw_disable,
    input logic                  fw_read,
    input logic [           1:0] fw_read_count,
    input logic                  fw_clear,
    input logic [           1:0] fw_size,
    input logic [           3:0] fw_base,
    input logic                  awready,
    input logic                  wready,
    input logic                  bvalid,
    input logic [           1:0] bresp,
    input logic                  snap_valid,
    input logic [AXI_DATA_W-1:0] snap_data
);

  logic past_valid_q;
  initial past_valid_q = 1'b0;
  always_ff @(posedge clk) past_valid_q <= 1'b1;

  logic rst_n;
  assign rst_n = past_valid_q;

  // firmware side of the ring registers: base and size are written only while the ring is
  // disabled, enabling sets the read pointer to 0, and a read pointer write frees records that
  // have been written, in order
  logic enable_q;
  logic [RING_PTR_W-1:0] size_q;
  logic [AXI_ADDR_W-7:0] base_q;
  logic [RING_PTR_W-1:0] rd_q;
  logic [RING_PTR_W-1:0] unread_q;
  logic start;
  logic busy;

  hoh_ring_cfg_t cfg;
  hoh_ring_status_t status;

  always_comb begin
    cfg = '0;
    cfg.base = base_q;
    cfg.size = size_q;
    cfg.rd = rd_q;
    cfg.enable = enable_q;
    start = fw_enable && !enable_q && !busy;
  end

  assign busy = status.busy;

  function automatic logic [RING_PTR_W-1:0] ring_add(logic [RING_PTR_W-1:0] pointer,
                                                     logic [RING_PTR_W-1:0] count,
                                                     logic [RING_PTR_W-1:0] size);
    logic [RING_PTR_W:0] sum;
    sum = {1'b0, pointer} + {1'b0, count};
    return sum >= {1'b0, size} ? RING_PTR_W'(sum - {1'b0, size}) : RING_PTR_W'(sum);
  endfunction

  // released records, every field zero but the snapshot request
  logic [3:0] released_q;
  hoh_rec_entry_t record;
  always_comb begin
    record = '0;
    record.snapshot = release_snapshot;
  end

  logic awvalid;
  logic [3:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic wvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_DATA_W/8-1:0] wstrb;
  logic wlast;
  logic bready;
  logic [COUNT_W-1:0] full_drops;
  logic [COUNT_W-1:0] stop_drops;
  logic [COUNT_W-1:0] queue_drops;
  logic irq_record;
  logic irq_full;
  logic irq_error;
  logic snap_done;
  logic snap_cancel;
  logic snap_ready;

  hoh_report_dma dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .asm_dma_rec_valid_i   (release_valid),
      .asm_dma_rec_i         (record),
      .regs_dma_cfg_i        (cfg),
      .regs_dma_start_i      (start),
      .regs_dma_clear_i      (fw_clear),
      .dma_regs_status_o     (status),
      .dma_regs_full_drops_o (full_drops),
      .dma_regs_stop_drops_o (stop_drops),
      .dma_regs_queue_drops_o(queue_drops),
      .dma_irq_record_o      (irq_record),
      .dma_irq_ring_full_o   (irq_full),
      .dma_irq_error_o       (irq_error),
      .dma_snap_done_o       (snap_done),
      .dma_snap_cancel_o     (snap_cancel),
      .chest_dma_snap_valid_i(snap_valid),
      .chest_dma_snap_ready_o(snap_ready),
      .chest_dma_snap_data_i (snap_data),
      .m_axi_awvalid         (awvalid),
      .m_axi_awready         (awready),
      .m_axi_awid            (awid),
      .m_axi_awaddr          (awaddr),
      .m_axi_awlen           (awlen),
      .m_axi_awsize          (awsize),
      .m_axi_awburst         (awburst),
      .m_axi_awlock          (awlock),
      .m_axi_awcache         (awcache),
      .m_axi_awprot          (awprot),
      .m_axi_awqos           (awqos),
      .m_axi_wvalid          (wvalid),
      .m_axi_wready          (wready),
      .m_axi_wdata           (wdata),
      .m_axi_wstrb           (wstrb),
      .m_axi_wlast           (wlast),
      .m_axi_bvalid          (bvalid),
      .m_axi_bready          (bready),
      .m_axi_bid             (4'd0),
      .m_axi_bresp           (bresp)
  );

  // the slave answers a burst once, after its last beat
  logic aw_open_q;
  logic w_done_q;
  logic record_burst_q;

  always_comb begin
    if (!rst_n) assume (!release_valid);
    assume (!bvalid || (aw_open_q && w_done_q));
    assume (!fw_read || fw_read_count <= unread_q);
  end

  // Ring sizes of 2 to 5 records reach the full ring and the wrap within the depth. The base
  // takes a carry into the upper address half.
  logic [RING_PTR_W-1:0] size_pick;
  logic [AXI_ADDR_W-7:0] base_pick;
  assign size_pick = RING_PTR_W'(fw_size) + RING_PTR_W'(2);
  assign base_pick = {17'd0, fw_base[3], fw_base[2], 13'h1fff, fw_base[1], fw_base[0]};

  // firmware model
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      size_q <= RING_PTR_W'(2);
      base_q <= '0;
      rd_q <= '0;
      unread_q <= '0;
    end else begin
      logic [RING_PTR_W-1:0] freed;
      freed = fw_read ? RING_PTR_W'(fw_read_count) : '0;
      if (start) begin
        enable_q <= 1'b1;
        rd_q <= '0;
      end else if (fw_disable) begin
        enable_q <= 1'b0;
      end
      if (!enable_q && !start && !busy) begin
        size_q <= size_pick;
        base_q <= base_pick;
      end
      if (!start) rd_q <= ring_add(rd_q, freed, size_q);
      unread_q <= start ? '0 : unread_q - freed + RING_PTR_W'(irq_record);
    end
  end

  // slave model and record count
  logic [3:0] accounted_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open_q <= 1'b0;
      w_done_q <= 1'b0;
      record_burst_q <= 1'b0;
      released_q <= '0;
      accounted_q <= '0;
    end else begin
      if (release_valid) released_q <= released_q + 1'b1;
      if (awvalid && awready) begin
        aw_open_q <= 1'b1;
        w_done_q <= 1'b0;
        record_burst_q <= dut.state_q inside {4'd1, 4'd2};
      end
      if (wvalid && wready && wlast) w_done_q <= 1'b1;
      if (bvalid && bready) aw_open_q <= 1'b0;
      accounted_q <= accounted_q + 4'(irq_record) + 4'(dut.full_drop) + 4'(dut.stop_drop) +
          4'(dut.queue_drop);
    end
  end

  logic [RING_PTR_W-1:0] slot_after;
  assign slot_after = ring_add(status.wr, RING_PTR_W'(1), size_q);

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // the pointer counts the unread records, so it never laps the read pointer
      if (enable_q) begin
        assert (unread_q == (status.wr >= rd_q ? status.wr - rd_q : status.wr + size_q - rd_q));
        assert (unread_q < size_q);
      end

      // a record burst goes to the slot after the last written one, never to an unread slot
      if (awvalid && awready && dut.state_q inside {4'd1, 4'd2}) begin
        assert (awaddr == {base_q + (AXI_ADDR_W - 6)'(status.wr), 6'd0});
        assert (slot_after != rd_q);
        assert (unread_q < size_q - 1'b1);
      end

      // the pointer moves only on an okay response to a record burst, by one slot
      if (irq_record) assert (record_burst_q && bvalid && bresp == 2'b00);

      // once the master is idle and nothing waits, every release is written or counted
      if (dut.state_q == 4'd1 && !dut.hold_valid_q && dut.queue_level == '0 &&
          !release_valid) begin
        assert (released_q == accounted_q);
      end
    end
  end

  logic [RING_PTR_W-1:0] wr_last_q;
  logic okay_last_q;
  logic start_last_q;
  always_ff @(posedge clk) begin
    wr_last_q <= status.wr;
    okay_last_q <= irq_record;
    start_last_q <= start;
    if (rst_n && past_valid_q && !start_last_q) begin
      if (okay_last_q) assert (status.wr == ring_add(wr_last_q, RING_PTR_W'(1), size_q));
      else assert (status.wr == wr_last_q);
    end
  end

endmodule
