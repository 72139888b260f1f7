module hoh_report_dma
  import hoh_pkg::*;
  import hoh_ctrl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // released records
    input logic           asm_dma_rec_valid_i,
    input hoh_rec_entry_t asm_dma_rec_i,

    // ring settings and commands
    input  hoh_ring_cfg_t                  regs_dma_cfg_i,
    input  logic                           regs_dma_start_i,
    input  logic                           regs_dma_clear_i,
    output hoh_ring_status_t               dma_regs_status_o,
    output logic             [COUNT_W-1:0] dma_regs_full_drops_o,
    output logic             [COUNT_W-1:0] dma_regs_stop_drops_o,
    output logic             [COUNT_W-1:0] dma_regs_queue_drops_o,
    output logic                           dma_irq_record_o,
    output logic                           dma_irq_ring_full_o,
    output logic                           dma_irq_error_o,
    output logic                           dma_snap_done_o,
    output logic                           dma_snap_cancel_o,

    // snapshot image from the channel estimator
    input  logic                  chest_dma_snap_valid_i,
    output logic                  chest_dma_snap_ready_o,
    input  logic [AXI_DATA_W-1:0] chest_dma_snap_data_i,

    // axi4 master, write channels
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [             3:0] m_axi_awid,
    output logic [  AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [             7:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic                    m_axi_awlock,
    output logic [             3:0] m_axi_awcache,
    output logic [             2:0] m_axi_awprot,
    output logic [             3:0] m_axi_awqos,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,
    input  logic [             3:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp
);

  localparam int unsigned LINE_W = AXI_ADDR_W - 6;
  localparam int unsigned HALF_W = 16;
  localparam int unsigned SNAP_BEATS = SNAP_BURSTS * RECORD_BEATS;
  localparam int unsigned SNAP_BEAT_W = $clog2(SNAP_BEATS + 1);
  localparam int unsigned BURST_W = $clog2(SNAP_BURSTS + 1);
  localparam int unsigned QUEUE_W = $bits(hoh_rec_entry_t);
  localparam int unsigned LEVEL_W = $clog2(RECORD_QUEUE_DEPTH + 1);
  localparam logic [1:0] SETTLE_CYCLES = 2'd2;

  typedef enum logic [3:0] {
    DMA_SETTLE,
    DMA_IDLE,
    DMA_AW,
    DMA_W,
    DMA_B,
    DMA_SNAP_SETTLE,
    DMA_SNAP_AW,
    DMA_SNAP_W,
    DMA_SNAP_B,
    DMA_SNAP_DRAIN
  } dma_state_e;

  dma_state_e state_q;
  logic [1:0] settle_q;
  logic [RING_PTR_W-1:0] wr_q;
  logic [RING_PTR_W-1:0] wr_next_q;
  logic stopped_q;
  logic [1:0] bresp_q;
  logic bready_q;
  hoh_rec_entry_t rec_q;
  logic [2:0] beat_q;
  logic [BURST_W-1:0] burst_q;
  logic [SNAP_BEAT_W-1:0] snap_taken_q;
  logic snap_buf_valid_q;
  logic [AXI_DATA_W-1:0] snap_buf_q;
  logic [COUNT_W-1:0] full_drops_q;
  logic [COUNT_W-1:0] stop_drops_q;
  logic [COUNT_W-1:0] queue_drops_q;

  // record queue with a bypass when empty and idle
  logic queue_in_valid;
  logic queue_in_ready;
  logic fifo_in_ready;
  logic direct;
  logic hold_load;
  logic hold_valid_q;
  hoh_rec_entry_t hold_q;
  logic queue_out_valid;
  logic queue_out_ready;
  hoh_rec_entry_t queue_out;
  logic [LEVEL_W-1:0] queue_level;
  logic bypass;
  logic head_valid;
  hoh_rec_entry_t head;
  logic take;
  logic ring_writable;
  logic ring_full;

  assign ring_full = wr_next_q == regs_dma_cfg_i.rd;
  assign ring_writable = regs_dma_cfg_i.enable && !stopped_q;
  // A record released while the master settles waits in the hold register rather than in the
  // RAM queue, whose first word takes three cycles, so it still starts at b + 4.
  assign direct = state_q == DMA_IDLE && queue_level == '0 && !hold_valid_q && asm_dma_rec_valid_i;
  assign hold_load = asm_dma_rec_valid_i && !direct && !hold_valid_q && queue_level == '0;
  assign bypass = direct || hold_load;
  assign head_valid = direct || (state_q == DMA_IDLE && (hold_valid_q || queue_out_valid));
  assign head = hold_valid_q ? hold_q : queue_out_valid ? queue_out : asm_dma_rec_i;
  assign take = head_valid;
  assign queue_in_valid = asm_dma_rec_valid_i && !bypass;
  assign queue_out_ready = state_q == DMA_IDLE && queue_out_valid && !hold_valid_q;

  // the hold register is the first of the 32 queue places
  assign queue_in_ready = fifo_in_ready &&
      !(hold_valid_q && queue_level == LEVEL_W'(RECORD_QUEUE_DEPTH - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      hold_q <= '0;
    end else if (hold_load) begin
      hold_valid_q <= 1'b1;
      hold_q <= asm_dma_rec_i;
    end else if (state_q == DMA_IDLE && hold_valid_q) begin
      hold_valid_q <= 1'b0;
    end
  end

  hoh_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(RECORD_QUEUE_DEPTH)
  ) record_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_i    (1'b0),
      .in_valid_i (queue_in_valid && queue_in_ready),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (asm_dma_rec_i),
      .out_valid_o(queue_out_valid),
      .out_ready_i(queue_out_ready),
      .out_data_o (queue_out),
      .level_o    (queue_level)
  );

  // burst addresses, each add split in two halves over two cycles
  logic [  HALF_W:0] rec_addr_lo_q;
  logic [LINE_W-1:0] rec_line_q;
  logic [  HALF_W:0] snap_addr_lo_q;
  logic [LINE_W-1:0] snap_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_addr_lo_q <= '0;
      rec_line_q <= '0;
      snap_addr_lo_q <= '0;
      snap_line_q <= '0;
    end else begin
      rec_addr_lo_q <= {1'b0, regs_dma_cfg_i.base[HALF_W-1:0]} + {1'b0, wr_q};
      rec_line_q <= {
        regs_dma_cfg_i.base[LINE_W-1:HALF_W] + (LINE_W - HALF_W)'(rec_addr_lo_q[HALF_W]),
        rec_addr_lo_q[HALF_W-1:0]
      };
      snap_addr_lo_q <= {1'b0, regs_dma_cfg_i.snap_addr[HALF_W-1:0]} + (HALF_W + 1)'(burst_q);
      snap_line_q <= {
        regs_dma_cfg_i.snap_addr[LINE_W-1:HALF_W] + (LINE_W - HALF_W)'(snap_addr_lo_q[HALF_W]),
        snap_addr_lo_q[HALF_W-1:0]
      };
    end
  end

  // channel handshakes
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic b_okay;
  logic record_aw;
  logic snap_w_load;
  logic snap_last_beat;

  assign record_aw = take && ring_writable && !ring_full;
  assign m_axi_awvalid = state_q == DMA_AW || state_q == DMA_SNAP_AW ||
      (state_q == DMA_IDLE && record_aw);
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign m_axi_wvalid = state_q == DMA_W || (state_q == DMA_SNAP_W && snap_buf_valid_q);
  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign m_axi_bready = bready_q;
  assign b_fire = m_axi_bvalid && m_axi_bready && (state_q == DMA_B || state_q == DMA_SNAP_B);
  assign b_okay = m_axi_bresp == 2'b00;
  assign m_axi_wlast = beat_q == 3'd7;
  assign snap_last_beat = snap_taken_q == SNAP_BEAT_W'(SNAP_BEATS - 1);

  // snapshot beats come through a one-beat buffer, so wvalid never drops before wready
  always_comb begin
    snap_w_load = 1'b0;
    chest_dma_snap_ready_o = 1'b0;
    if (state_q == DMA_SNAP_DRAIN) begin
      chest_dma_snap_ready_o = snap_taken_q != SNAP_BEAT_W'(SNAP_BEATS);
    end else if (state_q == DMA_SNAP_W && (!snap_buf_valid_q || w_fire) &&
                 snap_taken_q != SNAP_BEAT_W'(SNAP_BEATS) &&
                 (!snap_buf_valid_q || beat_q != 3'd7)) begin
      chest_dma_snap_ready_o = 1'b1;
      snap_w_load = chest_dma_snap_valid_i;
    end
  end

  // the header keeps the record's word 0 identity fields and word 1
  logic [AXI_DATA_W-1:0] header0;
  always_comb begin
    header0 = '0;
    header0[15:0] = rec_q.record.w0.seq_number;
    header0[24:16] = rec_q.record.w0.cell_id;
    header0[25] = rec_q.record.w0.carrier;
    header0[28:26] = rec_q.record.w0.entry;
    header0[36:32] = rec_q.record.w0.slot;
  end

  assign m_axi_wdata = (state_q == DMA_SNAP_W) ? snap_buf_q :
      rec_q.record[AXI_DATA_W*beat_q+:AXI_DATA_W];
  assign m_axi_awaddr = {(state_q == DMA_SNAP_AW) ? snap_line_q : rec_line_q, 6'd0};

  assign m_axi_awid = '0;
  assign m_axi_awlen = 8'd7;
  assign m_axi_awsize = 3'd3;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'b000;
  assign m_axi_awqos = '0;
  assign m_axi_wstrb = '1;

  // record and snapshot sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= DMA_SETTLE;
      settle_q <= '0;
      rec_q <= '0;
      beat_q <= '0;
      burst_q <= '0;
      snap_taken_q <= '0;
      snap_buf_valid_q <= 1'b0;
      snap_buf_q <= '0;
      bready_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
      if (snap_w_load) begin
        snap_taken_q <= snap_taken_q + 1'b1;
        snap_buf_valid_q <= 1'b1;
        if (snap_taken_q == '0) snap_buf_q <= header0;
        else if (snap_taken_q == SNAP_BEAT_W'(1)) snap_buf_q <= rec_q.record.w1;
        else snap_buf_q <= chest_dma_snap_data_i;
      end else if (w_fire && state_q == DMA_SNAP_W) begin
        snap_buf_valid_q <= 1'b0;
      end
      if (state_q == DMA_SNAP_DRAIN && chest_dma_snap_valid_i && chest_dma_snap_ready_o) begin
        snap_taken_q <= snap_taken_q + 1'b1;
      end

      case (state_q)
        DMA_SETTLE: begin
          if (regs_dma_start_i) settle_q <= '0;
          else if (settle_q == SETTLE_CYCLES) state_q <= DMA_IDLE;
          else settle_q <= settle_q + 1'b1;
        end
        DMA_IDLE: begin
          if (regs_dma_start_i) begin
            state_q  <= DMA_SETTLE;
            settle_q <= '0;
          end else if (take) begin
            rec_q <= head;
            beat_q <= '0;
            burst_q <= '0;
            snap_taken_q <= '0;
            snap_buf_valid_q <= 1'b0;
            if (record_aw) begin
              state_q <= aw_fire ? DMA_W : DMA_AW;
            end else if (head.snapshot && ring_writable) begin
              state_q  <= DMA_SNAP_SETTLE;
              settle_q <= '0;
            end else if (head.snapshot) begin
              state_q <= DMA_SNAP_DRAIN;
            end
          end
        end
        DMA_AW: begin
          if (aw_fire) state_q <= DMA_W;
        end
        DMA_W: begin
          if (w_fire) begin
            beat_q <= beat_q + 1'b1;
            if (m_axi_wlast) state_q <= DMA_B;
          end
        end
        DMA_B: begin
          if (b_fire) begin
            settle_q <= '0;
            if (rec_q.snapshot && b_okay) state_q <= DMA_SNAP_SETTLE;
            else if (rec_q.snapshot) state_q <= DMA_SNAP_DRAIN;
            else state_q <= DMA_SETTLE;
          end
        end
        DMA_SNAP_SETTLE: begin
          if (settle_q != SETTLE_CYCLES) begin
            settle_q <= settle_q + 1'b1;
          end else if (burst_q == '0 && !ring_writable) begin
            state_q <= DMA_SNAP_DRAIN;
          end else begin
            state_q <= DMA_SNAP_AW;
          end
        end
        DMA_SNAP_AW: begin
          beat_q <= '0;
          if (aw_fire) state_q <= DMA_SNAP_W;
        end
        DMA_SNAP_W: begin
          if (w_fire) begin
            beat_q <= beat_q + 1'b1;
            if (m_axi_wlast) state_q <= DMA_SNAP_B;
          end
        end
        DMA_SNAP_B: begin
          if (b_fire) begin
            settle_q <= '0;
            if (!b_okay) begin
              state_q <= DMA_SNAP_DRAIN;
            end else if (burst_q == BURST_W'(SNAP_BURSTS - 1)) begin
              state_q <= DMA_SETTLE;
            end else begin
              burst_q <= burst_q + 1'b1;
              state_q <= DMA_SNAP_SETTLE;
            end
          end
        end
        DMA_SNAP_DRAIN: begin
          if (snap_taken_q == SNAP_BEAT_W'(SNAP_BEATS) ||
              (snap_last_beat && chest_dma_snap_valid_i)) begin
            state_q  <= DMA_SETTLE;
            settle_q <= '0;
          end
        end
        default: state_q <= DMA_SETTLE;
      endcase
    end
  end

  // ring pointer and stop state
  logic record_b;
  assign record_b = state_q == DMA_B && b_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_q <= '0;
      wr_next_q <= RING_PTR_W'(1);
      stopped_q <= 1'b0;
      bresp_q <= '0;
    end else begin
      if (regs_dma_start_i) begin
        wr_q <= '0;
      end else if (record_b && b_okay) begin
        wr_q <= wr_next_q;
      end
      wr_next_q <= (wr_q + 1'b1 == regs_dma_cfg_i.size) ? '0 : wr_q + 1'b1;

      if (b_fire && !b_okay) begin
        stopped_q <= 1'b1;
        bresp_q   <= m_axi_bresp;
      end else if (regs_dma_clear_i) begin
        stopped_q <= 1'b0;
      end
    end
  end

  // drop counters
  logic full_drop;
  logic stop_drop;
  logic queue_drop;
  assign full_drop  = state_q == DMA_IDLE && take && ring_writable && ring_full;
  assign stop_drop  = (state_q == DMA_IDLE && take && !ring_writable) || (record_b && !b_okay);
  assign queue_drop = queue_in_valid && !queue_in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_drops_q  <= '0;
      stop_drops_q  <= '0;
      queue_drops_q <= '0;
    end else begin
      if (full_drop && full_drops_q != '1) full_drops_q <= full_drops_q + 1'b1;
      if (stop_drop && stop_drops_q != '1) stop_drops_q <= stop_drops_q + 1'b1;
      if (queue_drop && queue_drops_q != '1) queue_drops_q <= queue_drops_q + 1'b1;
    end
  end

  // events
  logic snap_cancel;
  assign snap_cancel = (state_q == DMA_IDLE && take && head.snapshot && !record_aw &&
                        !ring_writable) ||
      (state_q == DMA_B && b_fire && rec_q.snapshot && !b_okay) ||
      (state_q == DMA_SNAP_SETTLE && settle_q == SETTLE_CYCLES && burst_q == '0 &&
       !ring_writable) ||
      (state_q == DMA_SNAP_B && b_fire && !b_okay);

  assign dma_irq_record_o = record_b && b_okay;
  assign dma_irq_ring_full_o = full_drop;
  assign dma_irq_error_o = b_fire && !b_okay;
  assign dma_snap_done_o = state_q == DMA_SNAP_B && b_fire && b_okay &&
      burst_q == BURST_W'(SNAP_BURSTS - 1);
  assign dma_snap_cancel_o = snap_cancel;

  assign dma_regs_status_o.wr = wr_q;
  assign dma_regs_status_o.stopped = stopped_q;
  assign dma_regs_status_o.bresp = bresp_q;
  assign dma_regs_status_o.busy = state_q inside {DMA_AW, DMA_W, DMA_B, DMA_SNAP_AW, DMA_SNAP_W,
                                                  DMA_SNAP_B};
  assign dma_regs_status_o.full = ring_full;
  assign dma_regs_full_drops_o = full_drops_q;
  assign dma_regs_stop_drops_o = stop_drops_q;
  assign dma_regs_queue_drops_o = queue_drops_q;

  logic unused;
  assign unused = ^m_axi_bid;

endmodule
