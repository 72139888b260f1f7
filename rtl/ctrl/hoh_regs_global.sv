module hoh_regs_global
  import hoh_pkg::*;
  import hoh_ctrl_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = NUM_CARRIERS_MAX,
    parameter int unsigned NUM_ENTRIES = ENTRIES_PER_CARRIER_MAX,
    parameter bit RECEIVER = 1'b0,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES,
    localparam int unsigned ENTRY_BITS = $clog2(NUM_ENTRIES),
    localparam int unsigned CELL_IDX_W = $clog2(NUM_CELLS),
    localparam int unsigned WORD_W = AXIL_DATA_W
) (
    input logic clk,
    input logic rst_n,

    // access to the global block
    input  logic              acc_valid_i,
    input  logic              acc_write_i,
    input  logic              acc_next_write_i,
    input  logic [      11:0] acc_next_aw_offset_i,
    input  logic [      11:0] acc_next_ar_offset_i,
    input  logic [WORD_W-1:0] acc_wdata_i,
    output logic              acc_error_o,
    output logic [WORD_W-1:0] acc_rdata_o,

    // carrier control
    output logic [NUM_CARRIERS-1:0] regs_enable_o,
    output logic [NUM_CARRIERS-1:0] regs_soft_reset_o,
    output logic [NUM_CARRIERS-1:0] regs_active_o,
    output logic [            15:0] regs_cp_rho_o,
    output logic [            15:0] regs_cp_prefix_bias_o,

    // status and events
    input logic                    pssgen_replica_ready_i,
    input logic [NUM_CARRIERS-1:0] timebase_running_i,
    input logic [NUM_CARRIERS-1:0] timebase_pps_i,
    input logic                    sched_irq_drop_i,
    input logic                    sched_fft_busy_i,
    input logic                    eq_drop_i,

    // cell table
    input hoh_entry_t [NUM_CELLS-1:0] table_entries_i,
    input logic       [NUM_CELLS-1:0] table_freed_i,
    input logic                       table_irq_pending_i,
    input logic                       table_irq_lost_i,
    input logic                       table_irq_timeout_i,

    // ring, snapshot and records
    output hoh_ring_cfg_t                  regs_dma_cfg_o,
    output logic                           regs_dma_start_o,
    output logic                           regs_dma_clear_o,
    input  hoh_ring_status_t               dma_regs_status_i,
    input  logic             [COUNT_W-1:0] dma_regs_full_drops_i,
    input  logic             [COUNT_W-1:0] dma_regs_stop_drops_i,
    input  logic             [COUNT_W-1:0] dma_regs_queue_drops_i,
    input  logic                           dma_irq_record_i,
    input  logic                           dma_irq_ring_full_i,
    input  logic                           dma_irq_error_i,
    input  logic                           dma_snap_done_i,
    input  logic                           dma_snap_cancel_i,
    input  logic             [  SEQ_W-1:0] asm_regs_seq_next_i,
    input  logic                           asm_dma_rec_valid_i,
    input  logic                           asm_dma_rec_snapshot_i,
    output logic                           regs_snap_req_o,
    output logic                           regs_snap_cancel_o,
    output logic             [ CELL_W-1:0] regs_snap_cell_o,

    // interrupt
    output logic irq_o
);

  localparam logic [IRQ_W-1:0] SOURCE_MASK = RECEIVER ? 12'hDFF : 12'hBFF;
  localparam logic [WORD_W-1:0] BUILD_VALUE = {
    14'd0,
    RECEIVER,
    RECEIVER,
    4'd0,
    4'(NUM_ENTRIES),
    2'd0,
    2'(NUM_CARRIERS),
    1'b0,
    3'(NUM_CARRIERS * NUM_ANTENNAS)
  };
  localparam logic [WORD_W-1:0] FFT_WINDOW_RESET = 32'd3_379_200;
  localparam logic [WORD_W-1:0] CP_CFG_RESET = 32'h27B3_4000;
  localparam logic [15:0] RHO_MAX = 16'd32768;

  // global registers
  logic [NUM_CARRIERS-1:0] enable_q;
  logic [NUM_CARRIERS-1:0] soft_reset_q;
  logic [WORD_W-1:0] fft_window_q;
  logic [WORD_W-1:0] fft_cycles_q;
  logic [WORD_W-1:0] fft_last_q;
  logic [WORD_W-1:0] fft_count_q;
  logic [WORD_W-1:0] fft_busy_q;
  logic [WORD_W-1:0] fft_peak_q;
  logic [WORD_W-1:0] fft_windows_q;
  logic [WORD_W-1:0] cp_cfg_q;
  logic [AXI_ADDR_W-7:0] ring_base_q;
  logic [RING_PTR_W-1:0] ring_size_q;
  logic [RING_PTR_W-1:0] ring_rd_q;
  logic ring_enable_q;
  logic [AXI_ADDR_W-7:0] snap_addr_q;
  logic [CELL_W-1:0] snap_cell_q;
  logic snap_busy_q;
  logic snap_done_q;
  logic snap_cancelled_q;
  logic snap_released_q;
  logic replica_ready_q;

  logic [IRQ_W-1:0] irq_raw;
  logic [IRQ_W-1:0] irq_enable;
  logic [IRQ_W-1:0] irq_status;
  logic [NUM_CELLS-1:0] pending_map;
  logic [NUM_CELLS-1:0] lost_map;
  logic [15:0] pending_word;
  logic [15:0] lost_word;

  // index of a cell number within the table, and the reverse
  function automatic logic [CELL_W-1:0] number_of(int unsigned index);
    return CELL_W'(((index >> ENTRY_BITS) << ENTRY_W) | (index & (NUM_ENTRIES - 1)));
  endfunction

  function automatic logic [CELL_IDX_W-1:0] index_of(logic [CELL_W-1:0] number);
    return CELL_IDX_W'((int'(number[CELL_W-1:ENTRY_W]) << ENTRY_BITS) |
                       int'(number[ENTRY_BITS-1:0]));
  endfunction

  always_comb begin
    pending_word = '0;
    lost_word = '0;
    for (int index = 0; index < NUM_CELLS; index++) begin
      pending_map[index] = table_entries_i[index].state == CELL_PENDING;
      lost_map[index] = table_entries_i[index].state == CELL_LOST;
      pending_word[number_of(index)] = pending_map[index];
      lost_word[number_of(index)] = lost_map[index];
    end
  end

  // register of the access, decoded one-hot from the offset of the next access
  typedef struct packed {
    logic version;
    logic build;
    logic status;
    logic ctrl;
    logic irq_status;
    logic irq_enable;
    logic irq_raw;
    logic pending_map;
    logic lost_map;
    logic fft_window;
    logic fft_busy;
    logic fft_busy_peak;
    logic fft_windows;
    logic seq_next;
    logic cp_cfg;
    logic ring_base_lo;
    logic ring_base_hi;
    logic ring_size;
    logic ring_wr;
    logic ring_rd;
    logic ring_ctrl;
    logic ring_status;
    logic ring_clear;
    logic ring_full_drops;
    logic ring_stop_drops;
    logic ring_queue_drops;
    logic snap_addr_lo;
    logic snap_addr_hi;
    logic snap_ctrl;
    logic snap_req;
    logic snap_status;
  } global_select_t;

  function automatic global_select_t select_of(logic [11:0] offset);
    global_select_t select;
    select = '0;
    case (offset)
      12'h000: select.version = 1'b1;
      12'h004: select.build = 1'b1;
      12'h008: select.status = 1'b1;
      12'h010: select.ctrl = 1'b1;
      12'h020: select.irq_status = 1'b1;
      12'h024: select.irq_enable = 1'b1;
      12'h028: select.irq_raw = 1'b1;
      12'h030: select.pending_map = 1'b1;
      12'h034: select.lost_map = 1'b1;
      12'h040: select.fft_window = 1'b1;
      12'h044: select.fft_busy = 1'b1;
      12'h048: select.fft_busy_peak = 1'b1;
      12'h04C: select.fft_windows = 1'b1;
      12'h050: select.seq_next = 1'b1;
      12'h060: select.cp_cfg = 1'b1;
      12'h100: select.ring_base_lo = 1'b1;
      12'h104: select.ring_base_hi = 1'b1;
      12'h108: select.ring_size = 1'b1;
      12'h10C: select.ring_wr = 1'b1;
      12'h110: select.ring_rd = 1'b1;
      12'h114: select.ring_ctrl = 1'b1;
      12'h118: select.ring_status = 1'b1;
      12'h11C: select.ring_clear = 1'b1;
      12'h120: select.ring_full_drops = 1'b1;
      12'h124: select.ring_stop_drops = 1'b1;
      12'h128: select.ring_queue_drops = 1'b1;
      12'h140: select.snap_addr_lo = 1'b1;
      12'h144: select.snap_addr_hi = 1'b1;
      12'h148: select.snap_ctrl = 1'b1;
      12'h14C: select.snap_req = 1'b1;
      12'h150: select.snap_status = 1'b1;
      default: ;
    endcase
    return select;
  endfunction

  global_select_t select_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) select_q <= '0;
    else if (acc_next_write_i) select_q <= select_of(acc_next_aw_offset_i);
    else select_q <= select_of(acc_next_ar_offset_i);
  end

  // The read data is an OR of the selected words and zero for an unknown offset, so that it
  // waits for no decode of the access.
  logic global_known;
  logic global_writable;
  logic global_error;
  logic [WORD_W-1:0] global_rdata;

  always_comb begin
    logic [1:0] running;
    running = '0;
    running[NUM_CARRIERS-1:0] = timebase_running_i;
    global_rdata = '0;
    if (select_q.version) global_rdata |= 32'h0000_0100;
    if (select_q.build) global_rdata |= BUILD_VALUE;
    if (select_q.status) global_rdata |= {26'd0, running[1:0], 3'd0, replica_ready_q};
    if (select_q.ctrl) global_rdata |= WORD_W'(enable_q) | (WORD_W'(soft_reset_q) << 8);
    if (select_q.irq_status) global_rdata |= WORD_W'(irq_status);
    if (select_q.irq_enable) global_rdata |= WORD_W'(irq_enable);
    if (select_q.irq_raw) global_rdata |= WORD_W'(irq_raw);
    if (select_q.pending_map) global_rdata |= {16'd0, pending_word};
    if (select_q.lost_map) global_rdata |= {16'd0, lost_word};
    if (select_q.fft_window) global_rdata |= fft_window_q;
    if (select_q.fft_busy) global_rdata |= fft_busy_q;
    if (select_q.fft_busy_peak) global_rdata |= fft_peak_q;
    if (select_q.fft_windows) global_rdata |= fft_windows_q;
    if (select_q.seq_next) global_rdata |= {16'd0, asm_regs_seq_next_i};
    if (select_q.cp_cfg) global_rdata |= cp_cfg_q;
    if (select_q.ring_base_lo) global_rdata |= {ring_base_q[25:0], 6'd0};
    if (select_q.ring_base_hi) global_rdata |= {24'd0, ring_base_q[33:26]};
    if (select_q.ring_size) global_rdata |= {16'd0, ring_size_q};
    if (select_q.ring_wr) global_rdata |= {16'd0, dma_regs_status_i.wr};
    if (select_q.ring_rd) global_rdata |= {16'd0, ring_rd_q};
    if (select_q.ring_ctrl) global_rdata |= {31'd0, ring_enable_q};
    if (select_q.ring_status) begin
      global_rdata |= {
        27'd0,
        dma_regs_status_i.full,
        dma_regs_status_i.busy,
        dma_regs_status_i.bresp,
        dma_regs_status_i.stopped
      };
    end
    if (select_q.ring_full_drops) global_rdata |= dma_regs_full_drops_i;
    if (select_q.ring_stop_drops) global_rdata |= dma_regs_stop_drops_i;
    if (select_q.ring_queue_drops) global_rdata |= dma_regs_queue_drops_i;
    if (select_q.snap_addr_lo) global_rdata |= {snap_addr_q[25:0], 6'd0};
    if (select_q.snap_addr_hi) global_rdata |= {24'd0, snap_addr_q[33:26]};
    if (select_q.snap_ctrl) global_rdata |= {28'd0, snap_cell_q};
    if (select_q.snap_status) global_rdata |= {29'd0, snap_cancelled_q, snap_done_q, snap_busy_q};
  end

  // writable registers and the write values they refuse
  always_comb begin
    global_known = |select_q;
    global_writable = select_q.ctrl || select_q.irq_status || select_q.irq_enable ||
        select_q.fft_window || select_q.cp_cfg || select_q.ring_base_lo || select_q.ring_base_hi ||
        select_q.ring_size || select_q.ring_rd || select_q.ring_ctrl || select_q.ring_clear ||
        select_q.snap_addr_lo || select_q.snap_addr_hi || select_q.snap_ctrl || select_q.snap_req;
    global_error =
        (select_q.fft_window && acc_wdata_i < 32'd1024) ||
        (select_q.cp_cfg && (acc_wdata_i[15:0] == '0 || acc_wdata_i[15:0] > RHO_MAX)) ||
        ((select_q.ring_base_lo || select_q.ring_base_hi) && ring_enable_q) ||
        (select_q.ring_size && (ring_enable_q || acc_wdata_i[15:0] < 16'd2)) ||
        (select_q.ring_rd && acc_wdata_i[15:0] >= ring_size_q) ||
        (select_q.ring_ctrl && acc_wdata_i[0] && !ring_enable_q && dma_regs_status_i.busy) ||
        ((select_q.snap_addr_lo || select_q.snap_addr_hi || select_q.snap_req) && snap_busy_q) ||
        (select_q.snap_ctrl && (snap_busy_q || 32'(acc_wdata_i[3]) >= NUM_CARRIERS ||
                                32'(acc_wdata_i[2:0]) >= NUM_ENTRIES));
  end

  assign acc_error_o = !global_known || (acc_write_i && (!global_writable || global_error));
  assign acc_rdata_o = global_rdata;

  logic global_write;
  assign global_write = acc_valid_i && acc_write_i && !acc_error_o;

  // global register state
  logic ring_start;
  logic ring_clear;
  logic snap_request;
  logic snap_cancel_early;
  logic irq_clear;
  logic irq_enable_write;
  logic fft_restart;

  assign ring_start = global_write && select_q.ring_ctrl && acc_wdata_i[0] && !ring_enable_q;
  assign ring_clear = global_write && select_q.ring_clear && acc_wdata_i[0];
  assign snap_request = global_write && select_q.snap_req && acc_wdata_i[0];
  assign irq_clear = global_write && select_q.irq_status;
  assign irq_enable_write = global_write && select_q.irq_enable;
  assign fft_restart = global_write && select_q.fft_window;

  // snap_cell_q always names a present cell, SNAP_CTRL refuses the others
  always_comb begin
    logic carrier_stopped;
    carrier_stopped = !regs_active_o[snap_cell_q[CELL_W-1:ENTRY_W]];
    snap_cancel_early = snap_busy_q && !snap_released_q &&
        (table_freed_i[index_of(snap_cell_q)] || carrier_stopped);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= '0;
      soft_reset_q <= '0;
      ring_base_q <= '0;
      ring_size_q <= 16'd16;
      ring_rd_q <= '0;
      ring_enable_q <= 1'b0;
      snap_addr_q <= '0;
      snap_cell_q <= '0;
      snap_busy_q <= 1'b0;
      snap_done_q <= 1'b0;
      snap_cancelled_q <= 1'b0;
      snap_released_q <= 1'b0;
      replica_ready_q <= 1'b0;
      cp_cfg_q <= CP_CFG_RESET;
    end else begin
      replica_ready_q <= pssgen_replica_ready_i;
      if (global_write && select_q.ctrl) begin
        enable_q <= acc_wdata_i[NUM_CARRIERS-1:0];
        soft_reset_q <= acc_wdata_i[8+:NUM_CARRIERS];
      end
      if (global_write && select_q.cp_cfg) cp_cfg_q <= acc_wdata_i;
      if (global_write && select_q.ring_base_lo) ring_base_q[25:0] <= acc_wdata_i[31:6];
      if (global_write && select_q.ring_base_hi) ring_base_q[33:26] <= acc_wdata_i[7:0];
      if (global_write && select_q.ring_size) ring_size_q <= acc_wdata_i[15:0];
      if (global_write && select_q.ring_rd) ring_rd_q <= acc_wdata_i[15:0];
      if (global_write && select_q.ring_ctrl) ring_enable_q <= acc_wdata_i[0];
      if (global_write && select_q.snap_addr_lo) snap_addr_q[25:0] <= acc_wdata_i[31:6];
      if (global_write && select_q.snap_addr_hi) snap_addr_q[33:26] <= acc_wdata_i[7:0];
      if (global_write && select_q.snap_ctrl) snap_cell_q <= acc_wdata_i[3:0];
      if (ring_start) ring_rd_q <= '0;

      if (snap_request) begin
        snap_busy_q <= 1'b1;
        snap_done_q <= 1'b0;
        snap_cancelled_q <= 1'b0;
        snap_released_q <= 1'b0;
      end else if (snap_busy_q) begin
        if (asm_dma_rec_valid_i && asm_dma_rec_snapshot_i) snap_released_q <= 1'b1;
        if (dma_snap_done_i) begin
          snap_busy_q <= 1'b0;
          snap_done_q <= 1'b1;
        end else if (dma_snap_cancel_i || snap_cancel_early) begin
          snap_busy_q <= 1'b0;
          snap_cancelled_q <= 1'b1;
        end
      end
    end
  end

  assign regs_snap_req_o = snap_request;
  assign regs_snap_cancel_o = snap_busy_q && !snap_request && !dma_snap_done_i &&
      !dma_snap_cancel_i && snap_cancel_early;
  assign regs_snap_cell_o = snap_cell_q;

  // fft occupancy windows; the window's last cycle count is formed when the window is written,
  // so that the end of a window is one compare of two registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_window_q <= FFT_WINDOW_RESET;
      fft_last_q <= FFT_WINDOW_RESET - 1'b1;
      fft_cycles_q <= '0;
      fft_count_q <= '0;
      fft_busy_q <= '0;
      fft_peak_q <= '0;
      fft_windows_q <= '0;
    end else if (fft_restart) begin
      fft_window_q <= acc_wdata_i;
      fft_last_q <= acc_wdata_i - 1'b1;
      fft_cycles_q <= '0;
      fft_count_q  <= '0;
    end else if (fft_cycles_q == fft_last_q) begin
      logic [WORD_W-1:0] total;
      total = fft_count_q + WORD_W'(sched_fft_busy_i);
      fft_cycles_q <= '0;
      fft_count_q  <= '0;
      fft_busy_q   <= total;
      if (total > fft_peak_q) fft_peak_q <= total;
      fft_windows_q <= fft_windows_q + 1'b1;
    end else begin
      fft_cycles_q <= fft_cycles_q + 1'b1;
      fft_count_q  <= fft_count_q + WORD_W'(sched_fft_busy_i);
    end
  end

  // interrupts
  logic [IRQ_W-1:0] irq_event;
  always_comb begin
    irq_event = '0;
    irq_event[IRQ_RECORD] = dma_irq_record_i;
    irq_event[IRQ_RING_FULL] = dma_irq_ring_full_i;
    irq_event[IRQ_DMA_ERROR] = dma_irq_error_i;
    irq_event[IRQ_SNAPSHOT] = snap_busy_q && !snap_request &&
        (dma_snap_done_i || dma_snap_cancel_i || snap_cancel_early);
    irq_event[IRQ_CELL_PENDING] = table_irq_pending_i;
    irq_event[IRQ_CELL_LOST] = table_irq_lost_i;
    irq_event[IRQ_PENDING_TIMEOUT] = table_irq_timeout_i;
    irq_event[IRQ_DEADLINE_DROP] = sched_irq_drop_i;
    irq_event[IRQ_PPS0] = timebase_pps_i[0];
    if (NUM_CARRIERS > 1) irq_event[IRQ_PPS1] = timebase_pps_i[NUM_CARRIERS-1];
    irq_event[IRQ_EQ_DROP] = eq_drop_i;
    irq_event[IRQ_REPLICA_READY] = pssgen_replica_ready_i && !replica_ready_q;
  end

  hoh_irq #(
      .SOURCE_MASK(SOURCE_MASK)
  ) irq (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .irq_event_i            (irq_event),
      .regs_irq_clear_valid_i (irq_clear),
      .regs_irq_clear_mask_i  (acc_wdata_i[IRQ_W-1:0]),
      .regs_irq_enable_valid_i(irq_enable_write),
      .regs_irq_enable_i      (acc_wdata_i[IRQ_W-1:0]),
      .irq_raw_o              (irq_raw),
      .irq_enable_o           (irq_enable),
      .irq_status_o           (irq_status),
      .irq_o                  (irq_o)
  );

  // outputs
  assign regs_enable_o = enable_q;
  assign regs_soft_reset_o = soft_reset_q;
  assign regs_active_o = enable_q & ~soft_reset_q;
  assign regs_dma_cfg_o = '{
          base: ring_base_q,
          size: ring_size_q,
          rd: ring_rd_q,
          enable: ring_enable_q,
          snap_addr: snap_addr_q
      };
  assign regs_cp_rho_o = cp_cfg_q[15:0];
  assign regs_cp_prefix_bias_o = cp_cfg_q[31:16];
  assign regs_dma_start_o = ring_start;
  assign regs_dma_clear_o = ring_clear;

  logic unused;
  assign unused = ^{pending_map, lost_map};

endmodule
