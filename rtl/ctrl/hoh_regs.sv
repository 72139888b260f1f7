module hoh_regs
  import hoh_pkg::*;
  import hoh_ctrl_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = NUM_CARRIERS_MAX,
    parameter int unsigned NUM_ENTRIES = ENTRIES_PER_CARRIER_MAX,
    parameter bit RECEIVER = 1'b0,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES,
    localparam int unsigned ENTRY_BITS = $clog2(NUM_ENTRIES),
    localparam int unsigned WORD_W = AXIL_DATA_W
) (
    input logic clk,
    input logic rst_n,

    // axi4-lite slave
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [     WORD_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [     WORD_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    // carrier control and settings
    output logic    [NUM_CARRIERS-1:0]                          regs_enable_o,
    output logic    [NUM_CARRIERS-1:0]                          regs_soft_reset_o,
    output logic    [NUM_CARRIERS-1:0]                          regs_active_o,
    output hoh_bw_e [NUM_CARRIERS-1:0]                          regs_bw_o,
    output logic    [NUM_CARRIERS-1:0][INDEX_W-1:0]             regs_preload_o,
    output logic    [NUM_CARRIERS-1:0][SHADOWS-1:0][WORD_W-1:0] regs_shadow_o,
    output logic    [NUM_CARRIERS-1:0]                          regs_sss_smooth_o,
    output logic    [            15:0]                          regs_cp_rho_o,
    output logic    [            15:0]                          regs_cp_prefix_bias_o,

    // carrier state and counters
    input logic pssgen_replica_ready_i,
    input logic [NUM_CARRIERS-1:0] timebase_start_i,
    input logic [NUM_CARRIERS-1:0] timebase_running_i,
    input logic [NUM_CARRIERS-1:0] timebase_frame_wrap_i,
    input logic [NUM_CARRIERS-1:0][INDEX_W-1:0] timebase_index_i,
    input logic [NUM_CARRIERS-1:0] timebase_pps_i,
    input logic [NUM_CARRIERS-1:0][1:0] timebase_pps_valid_i,
    input logic [NUM_CARRIERS-1:0][1:0][INDEX_W-1:0] timebase_pps_index_i,
    input logic [NUM_CARRIERS-1:0][1:0][7:0] timebase_pps_phase_i,
    input logic [NUM_CARRIERS-1:0][31:0] timebase_pps_count_i,
    input logic [NUM_CARRIERS-1:0] search_running_i,
    input logic [NUM_CARRIERS-1:0][3:0] search_half_frames_i,
    input logic [NUM_CARRIERS-1:0][NUM_ANTENNAS-1:0][3:0][COUNT_W-1:0] ingress_counts_i,
    input logic [NUM_CARRIERS-1:0] sched_deadline_drop_i,
    input logic sched_irq_drop_i,
    input logic sched_fft_busy_i,
    input logic eq_drop_i,

    // cell table
    input  hoh_entry_t      [   NUM_CELLS-1:0] table_entries_i,
    input  logic            [   NUM_CELLS-1:0] table_freed_i,
    input  logic            [NUM_CARRIERS-1:0] table_confirm_start_i,
    input  logic            [NUM_CARRIERS-1:0] table_confirm_reject_i,
    input  logic            [NUM_CARRIERS-1:0] table_pending_timeout_i,
    input  logic            [NUM_CARRIERS-1:0] table_command_reject_i,
    input  logic                               table_irq_pending_i,
    input  logic                               table_irq_lost_i,
    input  logic                               table_irq_timeout_i,
    output logic                               regs_cmd_valid_o,
    input  logic                               table_cmd_ready_i,
    output hoh_fw_cmd_t                        regs_cmd_o,
    input  logic                               table_cmd_done_i,
    input  logic            [      CELL_W-1:0] table_cmd_cell_i,
    input  hoh_cmd_status_t                    table_cmd_status_i,

    // table windows
    output logic              regs_sss_tbl_en_o,
    output logic              regs_sss_tbl_we_o,
    output logic              regs_sss_tbl_sign_o,
    output logic [       9:0] regs_sss_tbl_addr_o,
    output logic [WORD_W-1:0] regs_sss_tbl_wdata_o,
    input  logic              sss_regs_tbl_ready_i,
    input  logic              sss_regs_tbl_done_i,
    input  logic [WORD_W-1:0] sss_regs_tbl_rdata_i,
    output logic              regs_pilot_en_o,
    output logic              regs_pilot_we_o,
    output logic [CELL_W-1:0] regs_pilot_cell_o,
    output logic [       9:0] regs_pilot_addr_o,
    output logic [WORD_W-1:0] regs_pilot_wdata_o,
    input  logic              chest_regs_pilot_rd_valid_i,
    input  logic [WORD_W-1:0] chest_regs_pilot_rdata_i,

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

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [3:0] TABLE_WAIT = 4'd12;

  // channel holding registers
  logic aw_valid_q;
  logic [AXIL_ADDR_W-1:0] aw_addr_q;
  logic w_valid_q;
  logic [WORD_W-1:0] w_data_q;
  logic [3:0] w_strb_q;
  logic ar_valid_q;
  logic [AXIL_ADDR_W-1:0] ar_addr_q;
  logic b_valid_q;
  logic [1:0] b_resp_q;
  logic r_valid_q;
  logic [WORD_W-1:0] r_data_q;
  logic [1:0] r_resp_q;

  assign s_axil_awready = rst_n && !aw_valid_q;
  assign s_axil_wready  = rst_n && !w_valid_q;
  assign s_axil_arready = rst_n && !ar_valid_q;
  assign s_axil_bvalid  = b_valid_q;
  assign s_axil_bresp   = b_resp_q;
  assign s_axil_rvalid  = r_valid_q;
  assign s_axil_rdata   = r_data_q;
  assign s_axil_rresp   = r_resp_q;

  // access engine, one access per cycle, the write first
  typedef enum logic [1:0] {
    ACC_IDLE,
    ACC_TABLE,
    ACC_COMMAND,
    ACC_COMMAND_DONE
  } acc_state_e;

  acc_state_e acc_state_q;
  logic [3:0] wait_q;
  logic tbl_offer_q;
  logic tbl_write_q;
  logic tbl_pilot_q;
  logic tbl_sign_q;
  logic [9:0] tbl_addr_q;
  logic [CELL_W-1:0] tbl_cell_q;
  logic [WORD_W-1:0] tbl_wdata_q;
  logic tbl_answer;
  logic [WORD_W-1:0] tbl_rdata;

  logic do_write;
  logic do_read;
  logic acc_valid;
  logic acc_write;
  logic [AXIL_ADDR_W-1:0] acc_addr;
  logic [WORD_W-1:0] acc_wdata;

  // The direction and address of the next access, and the one-hot decodes of that address here
  // and in the register blocks, are registered from the channels' next state, so that the read
  // data and the response start at flops. They equal the choice that the engine makes in
  // ACC_IDLE and are used only there. Both channels' addresses are decoded, and the direction
  // picks one decode last.
  logic write_sel_q;
  logic [AXIL_ADDR_W-1:0] acc_addr_q;
  logic write_sel_next;
  logic [AXIL_ADDR_W-1:2] aw_addr_next;
  logic [AXIL_ADDR_W-1:2] ar_addr_next;

  always_comb begin
    logic b_set;
    b_set = (acc_state_q == ACC_TABLE && (tbl_answer || wait_q == TABLE_WAIT) && tbl_write_q) ||
        (acc_state_q == ACC_COMMAND_DONE && table_cmd_done_i);
    write_sel_next = !do_write && (aw_valid_q || s_axil_awvalid) &&
        (w_valid_q || s_axil_wvalid) && !(b_set || (b_valid_q && !s_axil_bready));

    // the readies' reset term is left out, because every register fed from here is held in reset
    aw_addr_next = (s_axil_awvalid && !aw_valid_q) ? s_axil_awaddr[AXIL_ADDR_W-1:2] :
        aw_addr_q[AXIL_ADDR_W-1:2];
    ar_addr_next = (s_axil_arvalid && !ar_valid_q) ? s_axil_araddr[AXIL_ADDR_W-1:2] :
        ar_addr_q[AXIL_ADDR_W-1:2];
  end

  assign do_write  = acc_state_q == ACC_IDLE && write_sel_q;
  assign do_read   = acc_state_q == ACC_IDLE && ar_valid_q && !r_valid_q && !do_write;
  assign acc_valid = do_write || do_read;
  assign acc_write = write_sel_q;
  assign acc_addr  = acc_addr_q;
  assign acc_wdata = w_data_q;

  // region of the access and the cell of a pilot table, decoded one-hot from the next access
  typedef struct packed {
    logic global_block;
    logic [NUM_CARRIERS-1:0] carrier;
    logic cells;
    logic sss;
    logic sign;
    logic pilot;
  } region_t;

  function automatic region_t region_of(logic [AXIL_ADDR_W-1:2] addr);
    region_t region;
    region.global_block = addr[19:12] == 8'h00;
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      region.carrier[carrier] = addr[19:12] == 8'(carrier + 1);
    end
    region.cells = addr[19:10] == 10'h010;
    region.sss   = addr[19:12] == 8'h08 && addr[11:2] < 10'd672;
    region.sign  = addr[19:12] == 8'h09 && addr[11:2] < 10'd6;
    region.pilot = addr[19:16] == 4'h1 && addr[11:2] < 10'd1000;
    return region;
  endfunction

  function automatic logic [NUM_CELLS-1:0] cell_of(logic [CELL_W-1:0] number);
    logic [NUM_CELLS-1:0] selected;
    for (int index = 0; index < NUM_CELLS; index++) begin
      selected[index] = number == CELL_W'(((index >> ENTRY_BITS) << ENTRY_W) |
                                      (index & (NUM_ENTRIES - 1)));
    end
    return selected;
  endfunction

  logic [AXIL_ADDR_W-1:0] acc_addr_next;
  region_t region_q;
  logic [NUM_CELLS-1:0] pilot_cell_q;

  assign acc_addr_next = {write_sel_next ? aw_addr_next : ar_addr_next, 2'b00};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_q <= '0;
      pilot_cell_q <= '0;
    end else if (write_sel_next) begin
      region_q <= region_of(aw_addr_next);
      pilot_cell_q <= cell_of(aw_addr_next[15:12]);
    end else begin
      region_q <= region_of(ar_addr_next);
      pilot_cell_q <= cell_of(ar_addr_next[15:12]);
    end
  end

  logic in_global;
  logic in_carrier;
  logic in_cell;
  logic in_sss;
  logic in_sign;
  logic in_pilot;
  logic [CELL_W-1:0] cell_sel;
  logic any_active;

  always_comb begin
    in_global = region_q.global_block;
    in_carrier = |region_q.carrier;
    in_cell = region_q.cells;
    in_sss = region_q.sss;
    in_sign = region_q.sign;
    in_pilot = region_q.pilot;
    cell_sel = in_pilot ? acc_addr[15:12] : acc_addr[9:6];
    any_active = |regs_active_o;
  end

  // global registers, interrupts, ring and snapshot settings
  logic global_error;
  logic [WORD_W-1:0] global_rdata;

  hoh_regs_global #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ENTRIES (NUM_ENTRIES),
      .RECEIVER    (RECEIVER)
  ) regs_global (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .acc_valid_i           (acc_valid && in_global && (!acc_write || w_strb_q == 4'hF)),
      .acc_write_i           (acc_write),
      .acc_next_write_i      (write_sel_next),
      .acc_next_aw_offset_i  ({aw_addr_next[11:2], 2'b00}),
      .acc_next_ar_offset_i  ({ar_addr_next[11:2], 2'b00}),
      .acc_wdata_i           (acc_wdata),
      .acc_error_o           (global_error),
      .acc_rdata_o           (global_rdata),
      .regs_enable_o         (regs_enable_o),
      .regs_soft_reset_o     (regs_soft_reset_o),
      .regs_active_o         (regs_active_o),
      .regs_cp_rho_o         (regs_cp_rho_o),
      .regs_cp_prefix_bias_o (regs_cp_prefix_bias_o),
      .pssgen_replica_ready_i(pssgen_replica_ready_i),
      .timebase_running_i    (timebase_running_i),
      .timebase_pps_i        (timebase_pps_i),
      .sched_irq_drop_i      (sched_irq_drop_i),
      .sched_fft_busy_i      (sched_fft_busy_i),
      .eq_drop_i             (eq_drop_i),
      .table_entries_i       (table_entries_i),
      .table_freed_i         (table_freed_i),
      .table_irq_pending_i   (table_irq_pending_i),
      .table_irq_lost_i      (table_irq_lost_i),
      .table_irq_timeout_i   (table_irq_timeout_i),
      .regs_dma_cfg_o        (regs_dma_cfg_o),
      .regs_dma_start_o      (regs_dma_start_o),
      .regs_dma_clear_o      (regs_dma_clear_o),
      .dma_regs_status_i     (dma_regs_status_i),
      .dma_regs_full_drops_i (dma_regs_full_drops_i),
      .dma_regs_stop_drops_i (dma_regs_stop_drops_i),
      .dma_regs_queue_drops_i(dma_regs_queue_drops_i),
      .dma_irq_record_i      (dma_irq_record_i),
      .dma_irq_ring_full_i   (dma_irq_ring_full_i),
      .dma_irq_error_i       (dma_irq_error_i),
      .dma_snap_done_i       (dma_snap_done_i),
      .dma_snap_cancel_i     (dma_snap_cancel_i),
      .asm_regs_seq_next_i   (asm_regs_seq_next_i),
      .asm_dma_rec_valid_i   (asm_dma_rec_valid_i),
      .asm_dma_rec_snapshot_i(asm_dma_rec_snapshot_i),
      .regs_snap_req_o       (regs_snap_req_o),
      .regs_snap_cancel_o    (regs_snap_cancel_o),
      .regs_snap_cell_o      (regs_snap_cell_o),
      .irq_o                 (irq_o)
  );

  // carrier blocks
  logic [NUM_CARRIERS-1:0][3:0] confirming;
  logic [NUM_CARRIERS-1:0] carrier_error;
  logic [NUM_CARRIERS-1:0][WORD_W-1:0] carrier_rdata;

  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_carrier
    hoh_regs_carrier #(
        .RECEIVER(RECEIVER)
    ) regs_carrier (
        .clk(clk),
        .rst_n(rst_n),
        .acc_valid_i(acc_valid && region_q.carrier[carrier] && (!acc_write || w_strb_q == 4'hF)),
        .acc_write_i(acc_write),
        .acc_next_write_i(write_sel_next),
        .acc_next_aw_offset_i({aw_addr_next[11:2], 2'b00}),
        .acc_next_ar_offset_i({ar_addr_next[11:2], 2'b00}),
        .acc_wdata_i(acc_wdata),
        .acc_error_o(carrier_error[carrier]),
        .acc_rdata_o(carrier_rdata[carrier]),
        .soft_reset_i(regs_soft_reset_o[carrier]),
        .enable_i(regs_enable_o[carrier]),
        .timebase_start_i(timebase_start_i[carrier]),
        .timebase_running_i(timebase_running_i[carrier]),
        .timebase_frame_wrap_i(timebase_frame_wrap_i[carrier]),
        .timebase_index_i(timebase_index_i[carrier]),
        .timebase_pps_valid_i(timebase_pps_valid_i[carrier]),
        .timebase_pps_index_i(timebase_pps_index_i[carrier]),
        .timebase_pps_phase_i(timebase_pps_phase_i[carrier]),
        .timebase_pps_count_i(timebase_pps_count_i[carrier]),
        .search_running_i(search_running_i[carrier]),
        .search_half_frames_i(search_half_frames_i[carrier]),
        .table_confirming_i(confirming[carrier]),
        .ingress_counts_i(ingress_counts_i[carrier]),
        .sched_deadline_drop_i(sched_deadline_drop_i[carrier]),
        .table_confirm_start_i(table_confirm_start_i[carrier]),
        .table_confirm_reject_i(table_confirm_reject_i[carrier]),
        .table_pending_timeout_i(table_pending_timeout_i[carrier]),
        .table_command_reject_i(table_command_reject_i[carrier]),
        .eq_drop_i(eq_drop_i && carrier == 0),
        .regs_bw_o(regs_bw_o[carrier]),
        .regs_preload_o(regs_preload_o[carrier]),
        .regs_active_o(regs_shadow_o[carrier]),
        .regs_sss_smooth_o(regs_sss_smooth_o[carrier])
    );
  end

  always_comb begin
    confirming = '0;
    for (int index = 0; index < NUM_CELLS; index++) begin
      if (table_entries_i[index].state == CELL_CONFIRM) begin
        confirming[index>>ENTRY_BITS] = confirming[index>>ENTRY_BITS] + 1'b1;
      end
    end
  end

  // cell block
  logic cell_error;
  logic cell_command;
  logic [WORD_W-1:0] cell_rdata;
  hoh_fw_cmd_t cell_cmd;
  hoh_fw_cmd_t cmd_q;

  hoh_regs_cells #(
      .NUM_CARRIERS (NUM_CARRIERS),
      .NUM_ENTRIES  (NUM_ENTRIES),
      .SERVING_ENTRY(RECEIVER)
  ) regs_cells (
      .clk               (clk),
      .rst_n             (rst_n),
      .acc_valid_i       (acc_valid && in_cell && (!acc_write || w_strb_q == 4'hF)),
      .acc_write_i       (acc_write),
      .acc_cell_i        (acc_addr[9:6]),
      .acc_next_write_i  (write_sel_next),
      .acc_next_aw_addr_i({aw_addr_next[9:2], 2'b00}),
      .acc_next_ar_addr_i({ar_addr_next[9:2], 2'b00}),
      .acc_wdata_i       (acc_wdata),
      .acc_error_o       (cell_error),
      .acc_command_o     (cell_command),
      .acc_rdata_o       (cell_rdata),
      .table_entries_i   (table_entries_i),
      .table_cmd_done_i  (table_cmd_done_i),
      .table_cmd_cell_i  (table_cmd_cell_i),
      .table_cmd_status_i(table_cmd_status_i),
      .regs_cmd_o        (cell_cmd)
  );

  // table windows
  logic [NUM_CELLS-1:0] pilot_open;
  logic table_ok;
  always_comb begin
    for (int index = 0; index < NUM_CELLS; index++) begin
      pilot_open[index] = table_entries_i[index].state == CELL_FREE ||
          table_entries_i[index].state == CELL_PENDING;
    end
    table_ok = ((in_sss || in_sign) && !any_active) || (in_pilot && |(pilot_cell_q & pilot_open));
  end

  // Response of the access. The read data of each block is zero for an unknown register, and a
  // read has no other error, so the data is taken without waiting for the error.
  logic acc_error;
  logic [WORD_W-1:0] acc_rdata;
  logic strobe_error;
  always_comb begin
    strobe_error = acc_write && w_strb_q != 4'hF;
    acc_error = !(in_global || in_carrier || in_cell || in_sss || in_sign || in_pilot) ||
        (in_global && global_error) || |(region_q.carrier & carrier_error) ||
        (in_cell && cell_error) || ((in_sss || in_sign || in_pilot) && !table_ok) || strobe_error;
    acc_rdata = '0;
    if (in_global) acc_rdata |= global_rdata;
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      if (region_q.carrier[carrier]) acc_rdata |= carrier_rdata[carrier];
    end
    if (in_cell) acc_rdata |= cell_rdata;
  end

  // engine and channels
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_addr_q <= '0;
      w_valid_q <= 1'b0;
      w_data_q <= '0;
      w_strb_q <= '0;
      ar_valid_q <= 1'b0;
      ar_addr_q <= '0;
      b_valid_q <= 1'b0;
      b_resp_q <= OKAY;
      r_valid_q <= 1'b0;
      r_data_q <= '0;
      r_resp_q <= OKAY;
      acc_state_q <= ACC_IDLE;
      cmd_q <= '0;
      write_sel_q <= 1'b0;
      acc_addr_q <= '0;
    end else begin
      write_sel_q <= write_sel_next;
      acc_addr_q  <= acc_addr_next;
      if (s_axil_awvalid && s_axil_awready) begin
        aw_valid_q <= 1'b1;
        aw_addr_q  <= s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_valid_q <= 1'b1;
        w_data_q  <= s_axil_wdata;
        w_strb_q  <= s_axil_wstrb;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        ar_valid_q <= 1'b1;
        ar_addr_q  <= s_axil_araddr;
      end
      if (s_axil_bvalid && s_axil_bready) b_valid_q <= 1'b0;
      if (s_axil_rvalid && s_axil_rready) r_valid_q <= 1'b0;

      case (acc_state_q)
        ACC_IDLE: begin
          if (do_write) begin
            aw_valid_q <= 1'b0;
            w_valid_q  <= 1'b0;
            if (!acc_error && cell_command) begin
              cmd_q <= cell_cmd;
              acc_state_q <= ACC_COMMAND;
            end else if (!acc_error && (in_sss || in_sign || in_pilot)) begin
              acc_state_q <= ACC_TABLE;
            end else begin
              b_valid_q <= 1'b1;
              b_resp_q  <= acc_error ? SLVERR : OKAY;
            end
          end else if (do_read) begin
            ar_valid_q <= 1'b0;
            // a read in a table region fails only on a closed table, so table_ok alone decides
            if (table_ok) begin
              acc_state_q <= ACC_TABLE;
            end else begin
              r_valid_q <= 1'b1;
              r_data_q  <= acc_rdata;
              r_resp_q  <= acc_error ? SLVERR : OKAY;
            end
          end
        end
        // a table that does not answer within TABLE_WAIT cycles gets SLVERR
        ACC_TABLE: begin
          if (tbl_answer || wait_q == TABLE_WAIT) begin
            acc_state_q <= ACC_IDLE;
            if (tbl_write_q) begin
              b_valid_q <= 1'b1;
              b_resp_q  <= tbl_answer ? OKAY : SLVERR;
            end else begin
              r_valid_q <= 1'b1;
              r_data_q  <= tbl_answer ? tbl_rdata : '0;
              r_resp_q  <= tbl_answer ? OKAY : SLVERR;
            end
          end
        end
        ACC_COMMAND: begin
          if (table_cmd_ready_i) acc_state_q <= ACC_COMMAND_DONE;
        end
        ACC_COMMAND_DONE: begin
          if (table_cmd_done_i) begin
            b_valid_q <= 1'b1;
            b_resp_q <= OKAY;
            acc_state_q <= ACC_IDLE;
          end
        end
        default: acc_state_q <= ACC_IDLE;
      endcase
    end
  end

  assign regs_cmd_valid_o = acc_state_q == ACC_COMMAND;
  assign regs_cmd_o = cmd_q;

  // table accesses: the sss tables take valid and ready and answer with done, the pilot tables
  // take a one-cycle request and answer reads with a valid
  logic table_access;
  assign table_access = acc_valid && !acc_error && (in_sss || in_sign || in_pilot);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_offer_q <= 1'b0;
      tbl_write_q <= 1'b0;
      tbl_pilot_q <= 1'b0;
      tbl_sign_q <= 1'b0;
      tbl_addr_q <= '0;
      tbl_cell_q <= '0;
      tbl_wdata_q <= '0;
      wait_q <= '0;
    end else if (table_access) begin
      tbl_offer_q <= 1'b1;
      tbl_write_q <= acc_write;
      tbl_pilot_q <= in_pilot;
      tbl_sign_q <= in_sign;
      tbl_addr_q <= acc_addr[11:2];
      tbl_cell_q <= cell_sel;
      tbl_wdata_q <= (in_pilot || !acc_addr[2]) ? acc_wdata : {2'b00, acc_wdata[29:0]};
      wait_q <= '0;
    end else if (acc_state_q == ACC_TABLE) begin
      if (tbl_pilot_q || sss_regs_tbl_ready_i) tbl_offer_q <= 1'b0;
      if (wait_q != TABLE_WAIT) wait_q <= wait_q + 1'b1;
    end
  end

  always_comb begin
    if (tbl_pilot_q) begin
      tbl_answer = tbl_write_q ? tbl_offer_q : chest_regs_pilot_rd_valid_i;
      tbl_rdata  = chest_regs_pilot_rdata_i;
    end else begin
      tbl_answer = sss_regs_tbl_done_i && !tbl_offer_q;
      tbl_rdata  = sss_regs_tbl_rdata_i;
    end
  end

  assign regs_sss_tbl_en_o = acc_state_q == ACC_TABLE && tbl_offer_q && !tbl_pilot_q;
  assign regs_sss_tbl_we_o = tbl_write_q;
  assign regs_sss_tbl_sign_o = tbl_sign_q;
  assign regs_sss_tbl_addr_o = tbl_addr_q;
  assign regs_sss_tbl_wdata_o = tbl_wdata_q;
  assign regs_pilot_en_o = acc_state_q == ACC_TABLE && tbl_offer_q && tbl_pilot_q;
  assign regs_pilot_we_o = tbl_write_q;
  assign regs_pilot_cell_o = tbl_cell_q;
  assign regs_pilot_addr_o = tbl_addr_q;
  assign regs_pilot_wdata_o = tbl_wdata_q;

  logic unused;
  assign unused = ^{s_axil_awprot, s_axil_arprot, aw_addr_q[1:0], ar_addr_q[1:0], acc_addr[19:16],
                   acc_addr[1:0]};

endmodule
