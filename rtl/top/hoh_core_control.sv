module hoh_core_control
  import hoh_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = NUM_CARRIERS_MAX,
    parameter int unsigned ENTRIES_PER_CARRIER = ENTRIES_PER_CARRIER_MAX,
    parameter bit RECEIVER = 1'b0,
    localparam int unsigned NUM_STREAMS = NUM_ANTENNAS * NUM_CARRIERS,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * ENTRIES_PER_CARRIER,
    localparam int unsigned COUNT_W = hoh_ctrl_pkg::COUNT_W,
    localparam int unsigned SHADOWS = hoh_ctrl_pkg::SHADOWS,
    localparam int unsigned PEAK_COUNT_W = $clog2(PEAK_LIST_LEN + 1),
    localparam int unsigned TICK_PHASE_W = 8
) (
    input logic clk,
    input logic core_rst_n,

    input logic [NUM_CARRIERS-1:0] carrier_active,
    input logic [NUM_CARRIERS-1:0] carrier_stop,
    output hoh_cell_cfg_t [NUM_CELLS-1:0] cell_cfg,
    input logic [AXI_DATA_W-1:0] chest_dma_snap_data,
    output logic chest_dma_snap_ready,
    input logic chest_dma_snap_valid,
    input logic [31:0] chest_pilot_rd_data,
    input logic chest_pilot_rd_valid,
    input logic chest_snap_cancel,
    input hoh_cp_result_t cp_result,
    input logic cp_result_valid,
    output hoh_loop_cmd_t ctrl_cmd,
    input logic ctrl_cmd_ready,
    output logic ctrl_cmd_valid,
    input logic [QUEUE_SLOT_W-1:0] ctrl_confirm_room,
    output hoh_job_t ctrl_job,
    input logic ctrl_job_ready,
    output logic ctrl_job_valid,
    input logic [NUM_CELLS-1:0][GEN_W-1:0] entry_gen,
    input logic eq_drop,
    output logic record_sinr_valid,
    output logic signed [DB_W-1:0] record_sinr,
    output logic [INDEX_W-1:0] record_sinr_index,
    input logic fft_busy,
    input logic gen_search_replica_ready,
    input logic [NUM_STREAMS-1:0][COUNT_W-1:0] ingress_discard_count,
    input logic [NUM_STREAMS-1:0][COUNT_W-1:0] ingress_gap_count,
    input logic [NUM_STREAMS-1:0][COUNT_W-1:0] ingress_overflow_count,
    input logic [NUM_STREAMS-1:0][COUNT_W-1:0] ingress_overrun_count,
    output logic irq_o,
    output logic [CARRIER_W-1:0] load_carrier,
    output logic [ENTRY_W-1:0] load_entry,
    output logic [FRAC_W-1:0] load_frame_frac,
    output logic [INDEX_W-1:0] load_frame_start,
    output logic signed [FREQ_W-1:0] load_freq,
    output logic [PHASE_W-1:0] load_freq_word,
    output logic [GEN_W-1:0] load_gen,
    output logic signed [IFO_W-1:0] load_ifo,
    output hoh_lock_e load_lock,
    input logic load_ready,
    output logic load_valid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [1:0] m_axi_awburst,
    output logic [3:0] m_axi_awcache,
    output logic [3:0] m_axi_awid,
    output logic [7:0] m_axi_awlen,
    output logic m_axi_awlock,
    output logic [2:0] m_axi_awprot,
    output logic [3:0] m_axi_awqos,
    input logic m_axi_awready,
    output logic [2:0] m_axi_awsize,
    output logic m_axi_awvalid,
    input logic [3:0] m_axi_bid,
    output logic m_axi_bready,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic m_axi_wlast,
    input logic m_axi_wready,
    output logic [AXI_DATA_W/8-1:0] m_axi_wstrb,
    output logic m_axi_wvalid,
    input hoh_meas_t meas,
    input logic meas_valid,
    input hoh_elem_beat_t post_elem_beat,
    input logic post_elem_valid,
    output logic [NUM_CARRIERS-1:0] regs_active,
    output hoh_bw_e [NUM_CARRIERS-1:0] regs_bw,
    output logic [15:0] regs_cp_prefix_bias,
    output logic [hoh_cp_pkg::RHO_W-1:0] regs_cp_rho,
    output logic [NUM_CARRIERS-1:0] regs_enable,
    output logic [hoh_chan_pkg::PILOT_ADDR_W-1:0] regs_pilot_addr,
    output logic [$clog2(NUM_CELLS)-1:0] regs_pilot_cell,
    output logic regs_pilot_rd_valid,
    output logic [31:0] regs_pilot_wr_data,
    output logic regs_pilot_wr_valid,
    output logic [NUM_CARRIERS-1:0][INDEX_W-1:0] regs_preload,
    output logic [NUM_CARRIERS-1:0][SHADOWS-1:0][AXIL_DATA_W-1:0] regs_shadow,
    output logic regs_snap_cancel,
    output logic [$clog2(NUM_CELLS)-1:0] regs_snap_cell,
    output logic regs_snap_request,
    output logic [NUM_CARRIERS-1:0] regs_soft_reset,
    input logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic [2:0] s_axil_arprot,
    output logic s_axil_arready,
    input logic s_axil_arvalid,
    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic [2:0] s_axil_awprot,
    output logic s_axil_awready,
    input logic s_axil_awvalid,
    input logic s_axil_bready,
    output logic [1:0] s_axil_bresp,
    output logic s_axil_bvalid,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    input logic s_axil_rready,
    output logic [1:0] s_axil_rresp,
    output logic s_axil_rvalid,
    input logic [AXIL_DATA_W-1:0] s_axil_wdata,
    output logic s_axil_wready,
    input logic [3:0] s_axil_wstrb,
    input logic s_axil_wvalid,
    input logic [NUM_CARRIERS-1:0] sched_carrier_drop,
    input hoh_sched_pkg::hoh_drop_t sched_drop,
    input logic sched_drop_valid,
    input logic sched_irq_drop,
    input logic [NUM_CARRIERS-1:0][PEAK_COUNT_W-1:0] search_ctrl_peak_count,
    input hoh_peak_t [NUM_CARRIERS-1:0][PEAK_LIST_LEN-1:0] search_ctrl_peaks,
    input logic [NUM_CARRIERS-1:0] search_ctrl_peaks_valid,
    input logic [NUM_CARRIERS-1:0][3:0] search_half_frames_done,
    input logic [NUM_CARRIERS-1:0] search_running,
    input logic [CARRIER_W-1:0] snap_capture_carrier,
    input logic [ENTRY_W-1:0] snap_capture_entry,
    input logic [GEN_W-1:0] snap_capture_gen,
    input logic [SLOT_W-1:0] snap_capture_slot,
    input logic snap_capture_valid,
    output logic sss_busy,
    input hoh_bw_e [NUM_CARRIERS-1:0] timebase_bw,
    input logic [NUM_CARRIERS-1:0] timebase_frame_wrap,
    input logic [NUM_CARRIERS-1:0][INDEX_W-1:0] timebase_index,
    input logic [NUM_CARRIERS-1:0] timebase_pps,
    input logic [NUM_CARRIERS-1:0][COUNT_W-1:0] timebase_pps_count,
    input logic [NUM_CARRIERS-1:0][1:0][INDEX_W-1:0] timebase_pps_index,
    input logic [NUM_CARRIERS-1:0][1:0][TICK_PHASE_W-1:0] timebase_pps_phase,
    input logic [NUM_CARRIERS-1:0][1:0] timebase_pps_valid,
    input logic [NUM_CARRIERS-1:0] timebase_running,
    input logic [NUM_CARRIERS-1:0] timebase_start,
    input logic [NUM_CARRIERS-1:0] timebase_tick,
    input logic [CARRIER_W-1:0] track_carrier,
    input logic [ENTRY_W-1:0] track_entry,
    input logic [FRAC_W-1:0] track_frame_frac,
    input logic [INDEX_W-1:0] track_frame_start,
    input logic signed [hoh_track_pkg::ERROR_W-1:0] track_freq_error,
    input logic track_earlier_set,
    input logic signed [FREQ_W-1:0] track_freq_offset,
    input logic track_freq_valid,
    input logic [PHASE_W-1:0] track_freq_word,
    input logic [GEN_W-1:0] track_gen,
    input hoh_lock_e track_lock,
    input logic [SLOT_W-1:0] track_slot,
    input logic signed [hoh_track_pkg::ERROR_W-1:0] track_timing_error,
    input logic track_timing_valid,
    input logic track_valid
);


  logic [NUM_CARRIERS-1:0] regs_sss_smooth;
  hoh_ctrl_pkg::hoh_ring_cfg_t regs_dma_cfg;
  logic regs_dma_start;
  logic regs_dma_clear;

  // record dma
  logic dma_irq_record;
  logic dma_irq_ring_full;
  logic dma_irq_error;
  logic dma_snap_done;
  logic dma_snap_cancel;
  logic asm_dma_rec_valid;
  hoh_ctrl_pkg::hoh_rec_entry_t asm_dma_rec;
  hoh_ctrl_pkg::hoh_ring_status_t dma_regs_status;
  logic [COUNT_W-1:0] dma_regs_full_drops;
  logic [COUNT_W-1:0] dma_regs_stop_drops;
  logic [COUNT_W-1:0] dma_regs_queue_drops;

  hoh_report_dma u_dma (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .asm_dma_rec_valid_i   (asm_dma_rec_valid),
      .asm_dma_rec_i         (asm_dma_rec),
      .regs_dma_cfg_i        (regs_dma_cfg),
      .regs_dma_start_i      (regs_dma_start),
      .regs_dma_clear_i      (regs_dma_clear),
      .dma_regs_status_o     (dma_regs_status),
      .dma_regs_full_drops_o (dma_regs_full_drops),
      .dma_regs_stop_drops_o (dma_regs_stop_drops),
      .dma_regs_queue_drops_o(dma_regs_queue_drops),
      .dma_irq_record_o      (dma_irq_record),
      .dma_irq_ring_full_o   (dma_irq_ring_full),
      .dma_irq_error_o       (dma_irq_error),
      .dma_snap_done_o       (dma_snap_done),
      .dma_snap_cancel_o     (dma_snap_cancel),
      .chest_dma_snap_valid_i(chest_dma_snap_valid),
      .chest_dma_snap_ready_o(chest_dma_snap_ready),
      .chest_dma_snap_data_i (chest_dma_snap_data),
      .m_axi_awvalid         (m_axi_awvalid),
      .m_axi_awready         (m_axi_awready),
      .m_axi_awid            (m_axi_awid),
      .m_axi_awaddr          (m_axi_awaddr),
      .m_axi_awlen           (m_axi_awlen),
      .m_axi_awsize          (m_axi_awsize),
      .m_axi_awburst         (m_axi_awburst),
      .m_axi_awlock          (m_axi_awlock),
      .m_axi_awcache         (m_axi_awcache),
      .m_axi_awprot          (m_axi_awprot),
      .m_axi_awqos           (m_axi_awqos),
      .m_axi_wvalid          (m_axi_wvalid),
      .m_axi_wready          (m_axi_wready),
      .m_axi_wdata           (m_axi_wdata),
      .m_axi_wstrb           (m_axi_wstrb),
      .m_axi_wlast           (m_axi_wlast),
      .m_axi_bvalid          (m_axi_bvalid),
      .m_axi_bready          (m_axi_bready),
      .m_axi_bid             (m_axi_bid),
      .m_axi_bresp           (m_axi_bresp)
  );

  // cell control
  hoh_ctrl_pkg::hoh_entry_t [NUM_CELLS-1:0] table_entries;
  logic [NUM_CELLS-1:0] table_freed;
  logic table_irq_pending;
  logic table_irq_lost;
  logic table_irq_timeout;
  logic [NUM_CARRIERS-1:0] table_confirm_start;
  logic [NUM_CARRIERS-1:0] table_confirm_reject;
  logic [NUM_CARRIERS-1:0] table_pending_timeout;
  logic [NUM_CARRIERS-1:0] table_command_reject;
  logic regs_cmd_valid;
  logic table_cmd_ready;
  hoh_ctrl_pkg::hoh_fw_cmd_t regs_cmd;
  logic table_cmd_done;
  logic [CELL_W-1:0] table_cmd_cell;
  hoh_ctrl_pkg::hoh_cmd_status_t table_cmd_status;
  logic [hoh_ctrl_pkg::SEQ_W-1:0] asm_regs_seq_next;
  logic sss_result_valid;
  hoh_sss_result_t sss_result;
  logic sss_req_valid;
  logic sss_req_ready;
  logic [CARRIER_W-1:0] sss_req_carrier;
  logic [ENTRY_W-1:0] sss_req_entry;
  logic [GEN_W-1:0] sss_req_gen;
  logic [1:0] sss_req_root;
  logic signed [IFO_W-1:0] sss_req_ifo;
  logic [3:0] sss_req_positions;

  hoh_cell_ctrl #(
      .NUM_CARRIERS (NUM_CARRIERS),
      .NUM_ENTRIES  (ENTRIES_PER_CARRIER),
      .SERVING_ENTRY(RECEIVER)
  ) u_cell_ctrl (
      .clk                         (clk),
      .rst_n                       (core_rst_n),
      .carrier_active_i            (carrier_active),
      .carrier_bw_i                (timebase_bw),
      .regs_shadow_i               (regs_shadow),
      .timebase_tick_i             (timebase_tick),
      .timebase_index_i            (timebase_index),
      .timebase_frame_wrap_i       (timebase_frame_wrap),
      .timebase_pps_valid_i        (timebase_pps_valid),
      .timebase_pps_index_i        (timebase_pps_index),
      .timebase_pps_phase_i        (timebase_pps_phase),
      .timebase_pps_count_i        (timebase_pps_count),
      .regs_cmd_valid_i            (regs_cmd_valid),
      .table_cmd_ready_o           (table_cmd_ready),
      .regs_cmd_i                  (regs_cmd),
      .table_cmd_done_o            (table_cmd_done),
      .table_cmd_cell_o            (table_cmd_cell),
      .table_cmd_status_o          (table_cmd_status),
      .search_ctrl_peaks_valid_i   (search_ctrl_peaks_valid),
      .search_ctrl_peaks_i         (search_ctrl_peaks),
      .search_ctrl_peak_count_i    (search_ctrl_peak_count),
      .ctrl_job_valid_o            (ctrl_job_valid),
      .ctrl_job_ready_i            (ctrl_job_ready),
      .ctrl_job_o                  (ctrl_job),
      .ctrl_confirm_room_i         (ctrl_confirm_room),
      .ctrl_loop_cmd_valid_o       (ctrl_cmd_valid),
      .ctrl_loop_cmd_ready_i       (ctrl_cmd_ready),
      .ctrl_loop_cmd_o             (ctrl_cmd),
      .ctrl_sss_req_valid_o        (sss_req_valid),
      .sss_req_ready_i             (sss_req_ready),
      .ctrl_sss_req_carrier_o      (sss_req_carrier),
      .ctrl_sss_req_entry_o        (sss_req_entry),
      .ctrl_sss_req_gen_o          (sss_req_gen),
      .ctrl_sss_req_root_o         (sss_req_root),
      .ctrl_sss_req_ifo_o          (sss_req_ifo),
      .ctrl_sss_req_positions_o    (sss_req_positions),
      .ctrl_cell_cfg_o             (cell_cfg),
      .sched_drop_valid_i          (sched_drop_valid),
      .sched_drop_i                (sched_drop),
      .cp_result_valid_i           (cp_result_valid),
      .cp_result_i                 (cp_result),
      .sss_result_valid_i          (sss_result_valid),
      .sss_result_i                (sss_result),
      .meas_valid_i                (meas_valid),
      .meas_i                      (meas),
      .track_valid_i               (track_valid),
      .track_carrier_i             (track_carrier),
      .track_entry_i               (track_entry),
      .track_gen_i                 (track_gen),
      .track_slot_i                (track_slot),
      .track_frame_start_i         (track_frame_start),
      .track_frame_frac_i          (track_frame_frac),
      .track_freq_offset_i         (track_freq_offset),
      .track_freq_word_i           (track_freq_word),
      .track_lock_i                (track_lock),
      .track_timing_valid_i        (track_timing_valid),
      .track_freq_valid_i          (track_freq_valid),
      .track_timing_error_i        (track_timing_error),
      .track_freq_error_i          (track_freq_error),
      .track_earlier_set_i         (track_earlier_set),
      .ctrl_load_valid_o           (load_valid),
      .load_ready_i                (load_ready),
      .ctrl_load_carrier_o         (load_carrier),
      .ctrl_load_entry_o           (load_entry),
      .ctrl_load_gen_o             (load_gen),
      .ctrl_load_frame_start_o     (load_frame_start),
      .ctrl_load_frame_frac_o      (load_frame_frac),
      .ctrl_load_freq_o            (load_freq),
      .ctrl_load_ifo_o             (load_ifo),
      .ctrl_load_freq_word_o       (load_freq_word),
      .ctrl_load_lock_o            (load_lock),
      .chest_snap_capture_valid_i  (snap_capture_valid),
      .chest_snap_capture_carrier_i(snap_capture_carrier),
      .chest_snap_capture_entry_i  (snap_capture_entry),
      .chest_snap_capture_gen_i    (snap_capture_gen),
      .chest_snap_capture_slot_i   (snap_capture_slot),
      .asm_dma_rec_valid_o         (asm_dma_rec_valid),
      .asm_dma_rec_o               (asm_dma_rec),
      .asm_regs_seq_next_o         (asm_regs_seq_next),
      .table_entries_o             (table_entries),
      .table_freed_o               (table_freed),
      .table_irq_pending_o         (table_irq_pending),
      .table_irq_lost_o            (table_irq_lost),
      .table_irq_timeout_o         (table_irq_timeout),
      .table_confirm_start_o       (table_confirm_start),
      .table_confirm_reject_o      (table_confirm_reject),
      .table_pending_timeout_o     (table_pending_timeout),
      .table_command_reject_o      (table_command_reject)
  );

  // sss detector
  logic sss_smooth;
  logic sss_tbl_valid;
  logic sss_tbl_ready;
  logic sss_tbl_done;
  logic [31:0] sss_tbl_rdata;
  logic [9:0] regs_sss_tbl_addr;
  logic regs_sss_tbl_we;
  logic regs_sss_tbl_sign;
  logic [AXIL_DATA_W-1:0] regs_sss_tbl_wdata;

  hoh_sss_detect #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ENTRIES (ENTRIES_PER_CARRIER)
  ) u_sss (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .soft_reset_i      (carrier_stop),
      .entry_gen_i       (entry_gen),
      .cfg_smooth_i      (sss_smooth),
      .req_valid_i       (sss_req_valid),
      .req_ready_o       (sss_req_ready),
      .req_carrier_i     (sss_req_carrier),
      .req_entry_i       (sss_req_entry),
      .req_gen_i         (sss_req_gen),
      .req_root_i        (sss_req_root),
      .req_ifo_i         (sss_req_ifo),
      .req_positions_i   (sss_req_positions),
      .busy_o            (sss_busy),
      .elem_valid_i      (post_elem_valid),
      .elem_i            (post_elem_beat),
      .sss_result_valid_o(sss_result_valid),
      .sss_result_o      (sss_result),
      .tbl_valid_i       (sss_tbl_valid),
      .tbl_ready_o       (sss_tbl_ready),
      .tbl_write_i       (regs_sss_tbl_we),
      .tbl_signs_i       (regs_sss_tbl_sign),
      .tbl_index_i       (regs_sss_tbl_addr[9:1]),
      .tbl_word_i        (regs_sss_tbl_addr[0]),
      .tbl_wdata_i       (regs_sss_tbl_wdata),
      .tbl_done_o        (sss_tbl_done),
      .tbl_rdata_o       (sss_tbl_rdata)
  );

  // registers
  logic [NUM_CARRIERS-1:0][NUM_ANTENNAS-1:0][3:0][COUNT_W-1:0] ingress_counts;
  logic regs_pilot_en;
  logic regs_pilot_we;
  logic [CELL_W-1:0] regs_pilot_cell_number;
  logic regs_snap_req;
  logic [CELL_W-1:0] regs_snap_cell_number;
  logic snap_cancel;

  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_counts
    for (genvar antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin : g_antenna
      localparam int unsigned STREAM = NUM_ANTENNAS * carrier + antenna;

      assign ingress_counts[carrier][antenna][0] = ingress_gap_count[STREAM];
      assign ingress_counts[carrier][antenna][1] = ingress_overrun_count[STREAM];
      assign ingress_counts[carrier][antenna][2] = ingress_overflow_count[STREAM];
      assign ingress_counts[carrier][antenna][3] = ingress_discard_count[STREAM];
    end
  end

  assign regs_snap_request = regs_snap_req;

  hoh_regs #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ENTRIES (ENTRIES_PER_CARRIER),
      .RECEIVER    (RECEIVER)
  ) u_regs (
      .clk                        (clk),
      .rst_n                      (core_rst_n),
      .s_axil_awvalid             (s_axil_awvalid),
      .s_axil_awready             (s_axil_awready),
      .s_axil_awaddr              (s_axil_awaddr),
      .s_axil_awprot              (s_axil_awprot),
      .s_axil_wvalid              (s_axil_wvalid),
      .s_axil_wready              (s_axil_wready),
      .s_axil_wdata               (s_axil_wdata),
      .s_axil_wstrb               (s_axil_wstrb),
      .s_axil_bvalid              (s_axil_bvalid),
      .s_axil_bready              (s_axil_bready),
      .s_axil_bresp               (s_axil_bresp),
      .s_axil_arvalid             (s_axil_arvalid),
      .s_axil_arready             (s_axil_arready),
      .s_axil_araddr              (s_axil_araddr),
      .s_axil_arprot              (s_axil_arprot),
      .s_axil_rvalid              (s_axil_rvalid),
      .s_axil_rready              (s_axil_rready),
      .s_axil_rdata               (s_axil_rdata),
      .s_axil_rresp               (s_axil_rresp),
      .regs_enable_o              (regs_enable),
      .regs_soft_reset_o          (regs_soft_reset),
      .regs_active_o              (regs_active),
      .regs_bw_o                  (regs_bw),
      .regs_preload_o             (regs_preload),
      .regs_shadow_o              (regs_shadow),
      .regs_sss_smooth_o          (regs_sss_smooth),
      .regs_cp_rho_o              (regs_cp_rho),
      .regs_cp_prefix_bias_o      (regs_cp_prefix_bias),
      .pssgen_replica_ready_i     (gen_search_replica_ready),
      .timebase_start_i           (timebase_start),
      .timebase_running_i         (timebase_running),
      .timebase_frame_wrap_i      (timebase_frame_wrap),
      .timebase_index_i           (timebase_index),
      .timebase_pps_i             (timebase_pps),
      .timebase_pps_valid_i       (timebase_pps_valid),
      .timebase_pps_index_i       (timebase_pps_index),
      .timebase_pps_phase_i       (timebase_pps_phase),
      .timebase_pps_count_i       (timebase_pps_count),
      .search_running_i           (search_running),
      .search_half_frames_i       (search_half_frames_done),
      .ingress_counts_i           (ingress_counts),
      .sched_deadline_drop_i      (sched_carrier_drop),
      .sched_irq_drop_i           (sched_irq_drop),
      .sched_fft_busy_i           (fft_busy),
      .eq_drop_i                  (eq_drop),
      .table_entries_i            (table_entries),
      .table_freed_i              (table_freed),
      .table_confirm_start_i      (table_confirm_start),
      .table_confirm_reject_i     (table_confirm_reject),
      .table_pending_timeout_i    (table_pending_timeout),
      .table_command_reject_i     (table_command_reject),
      .table_irq_pending_i        (table_irq_pending),
      .table_irq_lost_i           (table_irq_lost),
      .table_irq_timeout_i        (table_irq_timeout),
      .regs_cmd_valid_o           (regs_cmd_valid),
      .table_cmd_ready_i          (table_cmd_ready),
      .regs_cmd_o                 (regs_cmd),
      .table_cmd_done_i           (table_cmd_done),
      .table_cmd_cell_i           (table_cmd_cell),
      .table_cmd_status_i         (table_cmd_status),
      .regs_sss_tbl_en_o          (sss_tbl_valid),
      .regs_sss_tbl_we_o          (regs_sss_tbl_we),
      .regs_sss_tbl_sign_o        (regs_sss_tbl_sign),
      .regs_sss_tbl_addr_o        (regs_sss_tbl_addr),
      .regs_sss_tbl_wdata_o       (regs_sss_tbl_wdata),
      .sss_regs_tbl_ready_i       (sss_tbl_ready),
      .sss_regs_tbl_done_i        (sss_tbl_done),
      .sss_regs_tbl_rdata_i       (sss_tbl_rdata),
      .regs_pilot_en_o            (regs_pilot_en),
      .regs_pilot_we_o            (regs_pilot_we),
      .regs_pilot_cell_o          (regs_pilot_cell_number),
      .regs_pilot_addr_o          (regs_pilot_addr),
      .regs_pilot_wdata_o         (regs_pilot_wr_data),
      .chest_regs_pilot_rd_valid_i(chest_pilot_rd_valid),
      .chest_regs_pilot_rdata_i   (chest_pilot_rd_data),
      .regs_dma_cfg_o             (regs_dma_cfg),
      .regs_dma_start_o           (regs_dma_start),
      .regs_dma_clear_o           (regs_dma_clear),
      .dma_regs_status_i          (dma_regs_status),
      .dma_regs_full_drops_i      (dma_regs_full_drops),
      .dma_regs_stop_drops_i      (dma_regs_stop_drops),
      .dma_regs_queue_drops_i     (dma_regs_queue_drops),
      .dma_irq_record_i           (dma_irq_record),
      .dma_irq_ring_full_i        (dma_irq_ring_full),
      .dma_irq_error_i            (dma_irq_error),
      .dma_snap_done_i            (dma_snap_done),
      .dma_snap_cancel_i          (snap_cancel),
      .asm_regs_seq_next_i        (asm_regs_seq_next),
      .asm_dma_rec_valid_i        (asm_dma_rec_valid),
      .asm_dma_rec_snapshot_i     (asm_dma_rec.snapshot),
      .regs_snap_req_o            (regs_snap_req),
      .regs_snap_cancel_o         (regs_snap_cancel),
      .regs_snap_cell_o           (regs_snap_cell_number),

      .irq_o(irq_o)
  );

  // serving sinr, sss smoothing, pilot and snapshot requests
  hoh_measure_link #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ENTRIES (ENTRIES_PER_CARRIER)
  ) u_measure_link (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .asm_rec_valid_i      (asm_dma_rec_valid),
      .asm_rec_snapshot_i   (asm_dma_rec.snapshot),
      .asm_rec_carrier_i    (asm_dma_rec.record.w0.carrier),
      .asm_rec_entry_i      (asm_dma_rec.record.w0.entry),
      .asm_rec_no_meas_i    (asm_dma_rec.record.w0.flags[REC_FLAG_NO_MEAS]),
      .asm_rec_sinr_i       (asm_dma_rec.record.w5.sinr),
      .asm_rec_last_index_i (asm_dma_rec.record.w7.last_index),
      .record_sinr_valid_o  (record_sinr_valid),
      .record_sinr_o        (record_sinr),
      .record_sinr_index_o  (record_sinr_index),
      .regs_sss_smooth_i    (regs_sss_smooth),
      .sss_req_carrier_i    (sss_req_carrier),
      .sss_smooth_o         (sss_smooth),
      .regs_pilot_en_i      (regs_pilot_en),
      .regs_pilot_we_i      (regs_pilot_we),
      .regs_pilot_cell_i    (regs_pilot_cell_number),
      .regs_pilot_wr_valid_o(regs_pilot_wr_valid),
      .regs_pilot_rd_valid_o(regs_pilot_rd_valid),
      .regs_pilot_cell_o    (regs_pilot_cell),
      .regs_snap_cell_i     (regs_snap_cell_number),
      .regs_snap_cell_o     (regs_snap_cell),
      .dma_snap_cancel_i    (dma_snap_cancel),
      .chest_snap_cancel_i  (chest_snap_cancel),
      .snap_cancel_o        (snap_cancel)
  );

endmodule
