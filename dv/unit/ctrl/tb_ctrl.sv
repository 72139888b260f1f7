// testbench arithmetic mixes int, longint and field widths on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
module tb_ctrl;

  import hoh_pkg::*;
  import hoh_sched_pkg::hoh_drop_t;
  import hoh_ctrl_pkg::*;

  localparam int NUM_CARRIERS = 2;
  localparam int NUM_ENTRIES = 8;
  localparam int NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES;
  localparam int COUNT_BITS = $clog2(PEAK_LIST_LEN + 1);

  logic clk;
  logic rst_n;
  longint now;
  string test_name;
  longint watchdog_cycles;
  int errors;
  int checks;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) now <= now + 1;

  // axi4-lite
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [AXIL_ADDR_W-1:0] s_axil_awaddr;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;

  // axi4 master
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [3:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic [3:0] m_axi_awqos;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [63:0] m_axi_wdata;
  logic [7:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;

  // unit inputs driven by the testbench
  hoh_bw_e [NUM_CARRIERS-1:0] tb_bw;
  logic [NUM_CARRIERS-1:0] tb_tick;
  logic [NUM_CARRIERS-1:0][INDEX_W-1:0] tb_index;
  logic [NUM_CARRIERS-1:0] tb_running;
  logic [NUM_CARRIERS-1:0] tb_start;
  logic [NUM_CARRIERS-1:0] tb_wrap;
  logic [NUM_CARRIERS-1:0] tb_pps;
  logic [NUM_CARRIERS-1:0][1:0] tb_pps_valid;
  logic [NUM_CARRIERS-1:0][1:0][INDEX_W-1:0] tb_pps_index;
  logic [NUM_CARRIERS-1:0][1:0][7:0] tb_pps_phase;
  logic [NUM_CARRIERS-1:0][31:0] tb_pps_count;
  logic tb_replica_ready;
  logic [NUM_CARRIERS-1:0] tb_search_running;
  logic [NUM_CARRIERS-1:0][3:0] tb_half_frames;
  logic [NUM_CARRIERS-1:0][NUM_ANTENNAS-1:0][3:0][31:0] tb_ingress_counts;
  logic [NUM_CARRIERS-1:0] tb_deadline_drop;
  logic tb_irq_drop;
  logic tb_fft_busy;
  logic tb_eq_drop;
  logic [NUM_CARRIERS-1:0] tb_peaks_valid;
  hoh_peak_t [NUM_CARRIERS-1:0][PEAK_LIST_LEN-1:0] tb_peaks;
  logic [NUM_CARRIERS-1:0][COUNT_BITS-1:0] tb_peak_count;
  logic tb_job_ready;
  logic [QUEUE_SLOT_W-1:0] tb_confirm_room;
  logic tb_loop_ready;
  logic tb_drop_valid;
  hoh_drop_t tb_drop;
  logic tb_cp_valid;
  hoh_cp_result_t tb_cp;
  logic tb_sss_valid;
  hoh_sss_result_t tb_sss;
  logic tb_meas_valid;
  hoh_meas_t tb_meas;
  logic tb_track_valid;
  logic [CARRIER_W-1:0] tb_track_carrier;
  logic [ENTRY_W-1:0] tb_track_entry;
  logic [GEN_W-1:0] tb_track_gen;
  logic [SLOT_W-1:0] tb_track_slot;
  logic [INDEX_W-1:0] tb_track_frame_start;
  logic [FRAC_W-1:0] tb_track_frame_frac;
  logic signed [FREQ_W-1:0] tb_track_freq;
  logic [PHASE_W-1:0] tb_track_word;
  hoh_lock_e tb_track_lock;
  logic tb_track_timing_valid;
  logic tb_track_freq_valid;
  logic signed [15:0] tb_track_timing_error;
  logic signed [15:0] tb_track_freq_error;
  logic tb_track_earlier_set;
  logic tb_load_ready;
  logic tb_snap_capture_valid;
  logic [CARRIER_W-1:0] tb_snap_capture_carrier;
  logic [ENTRY_W-1:0] tb_snap_capture_entry;
  logic [GEN_W-1:0] tb_snap_capture_gen;
  logic [SLOT_W-1:0] tb_snap_capture_slot;
  logic tb_snap_valid;
  logic [63:0] tb_snap_data;
  logic [31:0] tb_sss_tbl_rdata;
  logic [31:0] tb_pilot_rdata;
  logic tb_sss_tbl_ready;
  logic tb_sss_tbl_done;
  logic tb_pilot_rd_valid;
  logic tb_sss_req_ready;
  logic sss_req_valid;
  logic [CARRIER_W-1:0] sss_req_carrier;
  logic [ENTRY_W-1:0] sss_req_entry;
  logic [GEN_W-1:0] sss_req_gen;
  logic [1:0] sss_req_root;
  logic signed [IFO_W-1:0] sss_req_ifo;
  logic [3:0] sss_req_positions;

  // wiring between the units, as in the core
  logic [NUM_CARRIERS-1:0] regs_enable;
  logic [NUM_CARRIERS-1:0] regs_soft_reset;
  logic [NUM_CARRIERS-1:0] regs_active;
  hoh_bw_e [NUM_CARRIERS-1:0] regs_bw;
  logic [NUM_CARRIERS-1:0][INDEX_W-1:0] regs_preload;
  logic [NUM_CARRIERS-1:0][SHADOWS-1:0][31:0] regs_shadow;
  logic [NUM_CARRIERS-1:0] regs_sss_smooth;
  logic [15:0] regs_cp_rho;
  logic [15:0] regs_cp_prefix_bias;
  hoh_entry_t [NUM_CELLS-1:0] table_entries;
  logic [NUM_CELLS-1:0] table_freed;
  logic [NUM_CARRIERS-1:0] table_confirm_start;
  logic [NUM_CARRIERS-1:0] table_confirm_reject;
  logic [NUM_CARRIERS-1:0] table_pending_timeout;
  logic [NUM_CARRIERS-1:0] table_command_reject;
  logic table_irq_pending;
  logic table_irq_lost;
  logic table_irq_timeout;
  logic regs_cmd_valid;
  logic table_cmd_ready;
  hoh_fw_cmd_t regs_cmd;
  logic table_cmd_done;
  logic [CELL_W-1:0] table_cmd_cell;
  hoh_cmd_status_t table_cmd_status;
  logic regs_sss_tbl_en;
  logic regs_sss_tbl_we;
  logic regs_sss_tbl_sign;
  logic [9:0] regs_sss_tbl_addr;
  logic [31:0] regs_sss_tbl_wdata;
  logic regs_pilot_en;
  logic regs_pilot_we;
  logic [CELL_W-1:0] regs_pilot_cell;
  logic [9:0] regs_pilot_addr;
  logic [31:0] regs_pilot_wdata;
  hoh_ring_cfg_t regs_dma_cfg;
  logic regs_dma_start;
  logic regs_dma_clear;
  hoh_ring_status_t dma_regs_status;
  logic [31:0] dma_full_drops;
  logic [31:0] dma_stop_drops;
  logic [31:0] dma_queue_drops;
  logic dma_irq_record;
  logic dma_irq_ring_full;
  logic dma_irq_error;
  logic dma_snap_done;
  logic dma_snap_cancel;
  logic [SEQ_W-1:0] seq_next;
  logic rec_valid;
  hoh_rec_entry_t rec;
  logic regs_snap_req;
  logic regs_snap_cancel;
  logic [CELL_W-1:0] regs_snap_cell;
  logic snap_ready;
  logic irq;
  logic job_valid;
  hoh_job_t job;
  logic loop_valid;
  hoh_loop_cmd_t loop_cmd;
  hoh_cell_cfg_t [NUM_CELLS-1:0] cell_cfg;
  logic load_valid;
  logic [CARRIER_W-1:0] load_carrier;
  logic [ENTRY_W-1:0] load_entry;
  logic [GEN_W-1:0] load_gen;
  logic [INDEX_W-1:0] load_frame_start;
  logic [FRAC_W-1:0] load_frame_frac;
  logic signed [FREQ_W-1:0] load_freq;
  logic signed [IFO_W-1:0] load_ifo;
  logic [PHASE_W-1:0] load_word;
  hoh_lock_e load_lock;

  // ring tests feed records straight into the master
  bit tb_rec_mode;
  logic tb_rec_valid;
  hoh_rec_entry_t tb_rec;
  logic dma_rec_valid;
  hoh_rec_entry_t dma_rec;
  assign dma_rec_valid = tb_rec_mode ? tb_rec_valid : rec_valid;
  assign dma_rec = tb_rec_mode ? tb_rec : rec;

  hoh_regs #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ENTRIES (NUM_ENTRIES)
  ) regs (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .s_axil_awvalid             (s_axil_awvalid),
      .s_axil_awready             (s_axil_awready),
      .s_axil_awaddr              (s_axil_awaddr),
      .s_axil_awprot              (3'b000),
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
      .s_axil_arprot              (3'b000),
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
      .pssgen_replica_ready_i     (tb_replica_ready),
      .timebase_start_i           (tb_start),
      .timebase_running_i         (tb_running),
      .timebase_frame_wrap_i      (tb_wrap),
      .timebase_index_i           (tb_index),
      .timebase_pps_i             (tb_pps),
      .timebase_pps_valid_i       (tb_pps_valid),
      .timebase_pps_index_i       (tb_pps_index),
      .timebase_pps_phase_i       (tb_pps_phase),
      .timebase_pps_count_i       (tb_pps_count),
      .search_running_i           (tb_search_running),
      .search_half_frames_i       (tb_half_frames),
      .ingress_counts_i           (tb_ingress_counts),
      .sched_deadline_drop_i      (tb_deadline_drop),
      .sched_irq_drop_i           (tb_irq_drop),
      .sched_fft_busy_i           (tb_fft_busy),
      .eq_drop_i                  (tb_eq_drop),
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
      .regs_sss_tbl_en_o          (regs_sss_tbl_en),
      .regs_sss_tbl_we_o          (regs_sss_tbl_we),
      .regs_sss_tbl_sign_o        (regs_sss_tbl_sign),
      .regs_sss_tbl_addr_o        (regs_sss_tbl_addr),
      .regs_sss_tbl_wdata_o       (regs_sss_tbl_wdata),
      .sss_regs_tbl_ready_i       (tb_sss_tbl_ready),
      .sss_regs_tbl_done_i        (tb_sss_tbl_done),
      .sss_regs_tbl_rdata_i       (tb_sss_tbl_rdata),
      .regs_pilot_en_o            (regs_pilot_en),
      .regs_pilot_we_o            (regs_pilot_we),
      .regs_pilot_cell_o          (regs_pilot_cell),
      .regs_pilot_addr_o          (regs_pilot_addr),
      .regs_pilot_wdata_o         (regs_pilot_wdata),
      .chest_regs_pilot_rd_valid_i(tb_pilot_rd_valid),
      .chest_regs_pilot_rdata_i   (tb_pilot_rdata),
      .regs_dma_cfg_o             (regs_dma_cfg),
      .regs_dma_start_o           (regs_dma_start),
      .regs_dma_clear_o           (regs_dma_clear),
      .dma_regs_status_i          (dma_regs_status),
      .dma_regs_full_drops_i      (dma_full_drops),
      .dma_regs_stop_drops_i      (dma_stop_drops),
      .dma_regs_queue_drops_i     (dma_queue_drops),
      .dma_irq_record_i           (dma_irq_record),
      .dma_irq_ring_full_i        (dma_irq_ring_full),
      .dma_irq_error_i            (dma_irq_error),
      .dma_snap_done_i            (dma_snap_done),
      .dma_snap_cancel_i          (dma_snap_cancel),
      .asm_regs_seq_next_i        (seq_next),
      .asm_dma_rec_valid_i        (dma_rec_valid),
      .asm_dma_rec_snapshot_i     (dma_rec.snapshot),
      .regs_snap_req_o            (regs_snap_req),
      .regs_snap_cancel_o         (regs_snap_cancel),
      .regs_snap_cell_o           (regs_snap_cell),
      .irq_o                      (irq)
  );

  hoh_cell_ctrl #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ENTRIES (NUM_ENTRIES)
  ) cell_ctrl (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .carrier_active_i            (regs_active),
      .carrier_bw_i                (tb_bw),
      .regs_shadow_i               (regs_shadow),
      .timebase_tick_i             (tb_tick),
      .timebase_index_i            (tb_index),
      .timebase_frame_wrap_i       (tb_wrap),
      .timebase_pps_valid_i        (tb_pps_valid),
      .timebase_pps_index_i        (tb_pps_index),
      .timebase_pps_phase_i        (tb_pps_phase),
      .timebase_pps_count_i        (tb_pps_count),
      .regs_cmd_valid_i            (regs_cmd_valid),
      .table_cmd_ready_o           (table_cmd_ready),
      .regs_cmd_i                  (regs_cmd),
      .table_cmd_done_o            (table_cmd_done),
      .table_cmd_cell_o            (table_cmd_cell),
      .table_cmd_status_o          (table_cmd_status),
      .search_ctrl_peaks_valid_i   (tb_peaks_valid),
      .search_ctrl_peaks_i         (tb_peaks),
      .search_ctrl_peak_count_i    (tb_peak_count),
      .ctrl_job_valid_o            (job_valid),
      .ctrl_job_ready_i            (tb_job_ready),
      .ctrl_job_o                  (job),
      .ctrl_confirm_room_i         (tb_confirm_room),
      .ctrl_loop_cmd_valid_o       (loop_valid),
      .ctrl_loop_cmd_ready_i       (tb_loop_ready),
      .ctrl_loop_cmd_o             (loop_cmd),
      .ctrl_cell_cfg_o             (cell_cfg),
      .ctrl_sss_req_valid_o        (sss_req_valid),
      .sss_req_ready_i             (tb_sss_req_ready),
      .ctrl_sss_req_carrier_o      (sss_req_carrier),
      .ctrl_sss_req_entry_o        (sss_req_entry),
      .ctrl_sss_req_gen_o          (sss_req_gen),
      .ctrl_sss_req_root_o         (sss_req_root),
      .ctrl_sss_req_ifo_o          (sss_req_ifo),
      .ctrl_sss_req_positions_o    (sss_req_positions),
      .sched_drop_valid_i          (tb_drop_valid),
      .sched_drop_i                (tb_drop),
      .cp_result_valid_i           (tb_cp_valid),
      .cp_result_i                 (tb_cp),
      .sss_result_valid_i          (tb_sss_valid),
      .sss_result_i                (tb_sss),
      .meas_valid_i                (tb_meas_valid),
      .meas_i                      (tb_meas),
      .track_valid_i               (tb_track_valid),
      .track_carrier_i             (tb_track_carrier),
      .track_entry_i               (tb_track_entry),
      .track_gen_i                 (tb_track_gen),
      .track_slot_i                (tb_track_slot),
      .track_frame_start_i         (tb_track_frame_start),
      .track_frame_frac_i          (tb_track_frame_frac),
      .track_freq_offset_i         (tb_track_freq),
      .track_freq_word_i           (tb_track_word),
      .track_lock_i                (tb_track_lock),
      .track_timing_valid_i        (tb_track_timing_valid),
      .track_freq_valid_i          (tb_track_freq_valid),
      .track_timing_error_i        (tb_track_timing_error),
      .track_freq_error_i          (tb_track_freq_error),
      .track_earlier_set_i         (tb_track_earlier_set),
      .ctrl_load_valid_o           (load_valid),
      .load_ready_i                (tb_load_ready),
      .ctrl_load_carrier_o         (load_carrier),
      .ctrl_load_entry_o           (load_entry),
      .ctrl_load_gen_o             (load_gen),
      .ctrl_load_frame_start_o     (load_frame_start),
      .ctrl_load_frame_frac_o      (load_frame_frac),
      .ctrl_load_freq_o            (load_freq),
      .ctrl_load_ifo_o             (load_ifo),
      .ctrl_load_freq_word_o       (load_word),
      .ctrl_load_lock_o            (load_lock),
      .chest_snap_capture_valid_i  (tb_snap_capture_valid),
      .chest_snap_capture_carrier_i(tb_snap_capture_carrier),
      .chest_snap_capture_entry_i  (tb_snap_capture_entry),
      .chest_snap_capture_gen_i    (tb_snap_capture_gen),
      .chest_snap_capture_slot_i   (tb_snap_capture_slot),
      .asm_dma_rec_valid_o         (rec_valid),
      .asm_dma_rec_o               (rec),
      .asm_regs_seq_next_o         (seq_next),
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

  hoh_report_dma report_dma (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .asm_dma_rec_valid_i   (dma_rec_valid),
      .asm_dma_rec_i         (dma_rec),
      .regs_dma_cfg_i        (regs_dma_cfg),
      .regs_dma_start_i      (regs_dma_start),
      .regs_dma_clear_i      (regs_dma_clear),
      .dma_regs_status_o     (dma_regs_status),
      .dma_regs_full_drops_o (dma_full_drops),
      .dma_regs_stop_drops_o (dma_stop_drops),
      .dma_regs_queue_drops_o(dma_queue_drops),
      .dma_irq_record_o      (dma_irq_record),
      .dma_irq_ring_full_o   (dma_irq_ring_full),
      .dma_irq_error_o       (dma_irq_error),
      .dma_snap_done_o       (dma_snap_done),
      .dma_snap_cancel_o     (dma_snap_cancel),
      .chest_dma_snap_valid_i(tb_snap_valid),
      .chest_dma_snap_ready_o(snap_ready),
      .chest_dma_snap_data_i (tb_snap_data),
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

  `include "tb_ctrl_env.svh"
  `include "tb_ctrl_tests.svh"

endmodule
