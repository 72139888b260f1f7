module hoh_cell_ctrl
  import hoh_pkg::*;
  import hoh_sched_pkg::hoh_drop_t;
  import hoh_ctrl_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = NUM_CARRIERS_MAX,
    parameter int unsigned NUM_ENTRIES = ENTRIES_PER_CARRIER_MAX,
    parameter bit SERVING_ENTRY = 1'b0,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES,
    localparam int unsigned PEAK_COUNT_W = $clog2(PEAK_LIST_LEN + 1)
) (
    input logic clk,
    input logic rst_n,

    // carriers and settings
    input logic    [NUM_CARRIERS-1:0]                               carrier_active_i,
    input hoh_bw_e [NUM_CARRIERS-1:0]                               carrier_bw_i,
    input logic    [NUM_CARRIERS-1:0][SHADOWS-1:0][AXIL_DATA_W-1:0] regs_shadow_i,
    input logic    [NUM_CARRIERS-1:0]                               timebase_tick_i,
    input logic    [NUM_CARRIERS-1:0][INDEX_W-1:0]                  timebase_index_i,
    input logic    [NUM_CARRIERS-1:0]                               timebase_frame_wrap_i,
    input logic    [NUM_CARRIERS-1:0][        1:0]                  timebase_pps_valid_i,
    input logic    [NUM_CARRIERS-1:0][        1:0][    INDEX_W-1:0] timebase_pps_index_i,
    input logic    [NUM_CARRIERS-1:0][        1:0][            7:0] timebase_pps_phase_i,
    input logic    [NUM_CARRIERS-1:0][       31:0]                  timebase_pps_count_i,

    // firmware commands
    input  logic                         regs_cmd_valid_i,
    output logic                         table_cmd_ready_o,
    input  hoh_fw_cmd_t                  regs_cmd_i,
    output logic                         table_cmd_done_o,
    output logic            [CELL_W-1:0] table_cmd_cell_o,
    output hoh_cmd_status_t              table_cmd_status_o,

    // search
    input logic      [NUM_CARRIERS-1:0]                    search_ctrl_peaks_valid_i,
    input hoh_peak_t [NUM_CARRIERS-1:0][PEAK_LIST_LEN-1:0] search_ctrl_peaks_i,
    input logic      [NUM_CARRIERS-1:0][ PEAK_COUNT_W-1:0] search_ctrl_peak_count_i,

    // scheduler
    output logic                             ctrl_job_valid_o,
    input  logic                             ctrl_job_ready_i,
    output hoh_job_t                         ctrl_job_o,
    input  logic          [QUEUE_SLOT_W-1:0] ctrl_confirm_room_i,
    output logic                             ctrl_loop_cmd_valid_o,
    input  logic                             ctrl_loop_cmd_ready_i,
    output hoh_loop_cmd_t                    ctrl_loop_cmd_o,
    output hoh_cell_cfg_t [   NUM_CELLS-1:0] ctrl_cell_cfg_o,
    output logic                             ctrl_sss_req_valid_o,
    input  logic                             sss_req_ready_i,
    output logic          [   CARRIER_W-1:0] ctrl_sss_req_carrier_o,
    output logic          [     ENTRY_W-1:0] ctrl_sss_req_entry_o,
    output logic          [       GEN_W-1:0] ctrl_sss_req_gen_o,
    output logic          [             1:0] ctrl_sss_req_root_o,
    output logic signed   [       IFO_W-1:0] ctrl_sss_req_ifo_o,
    output logic          [             3:0] ctrl_sss_req_positions_o,
    input  logic                             sched_drop_valid_i,
    input  hoh_drop_t                        sched_drop_i,

    // confirmation results
    input logic            cp_result_valid_i,
    input hoh_cp_result_t  cp_result_i,
    input logic            sss_result_valid_i,
    input hoh_sss_result_t sss_result_i,

    // measurements and loops
    input  logic                        meas_valid_i,
    input  hoh_meas_t                   meas_i,
    input  logic                        track_valid_i,
    input  logic        [CARRIER_W-1:0] track_carrier_i,
    input  logic        [  ENTRY_W-1:0] track_entry_i,
    input  logic        [    GEN_W-1:0] track_gen_i,
    input  logic        [   SLOT_W-1:0] track_slot_i,
    input  logic        [  INDEX_W-1:0] track_frame_start_i,
    input  logic        [   FRAC_W-1:0] track_frame_frac_i,
    input  logic signed [   FREQ_W-1:0] track_freq_offset_i,
    input  logic        [  PHASE_W-1:0] track_freq_word_i,
    input  hoh_lock_e                   track_lock_i,
    input  logic                        track_timing_valid_i,
    input  logic                        track_freq_valid_i,
    input  logic signed [         15:0] track_timing_error_i,
    input  logic signed [         15:0] track_freq_error_i,
    input  logic                        track_earlier_set_i,
    output logic                        ctrl_load_valid_o,
    input  logic                        load_ready_i,
    output logic        [CARRIER_W-1:0] ctrl_load_carrier_o,
    output logic        [  ENTRY_W-1:0] ctrl_load_entry_o,
    output logic        [    GEN_W-1:0] ctrl_load_gen_o,
    output logic        [  INDEX_W-1:0] ctrl_load_frame_start_o,
    output logic        [   FRAC_W-1:0] ctrl_load_frame_frac_o,
    output logic signed [   FREQ_W-1:0] ctrl_load_freq_o,
    output logic signed [    IFO_W-1:0] ctrl_load_ifo_o,
    output logic        [  PHASE_W-1:0] ctrl_load_freq_word_o,
    output hoh_lock_e                   ctrl_load_lock_o,

    // snapshot captures from the channel estimator
    input logic                 chest_snap_capture_valid_i,
    input logic [CARRIER_W-1:0] chest_snap_capture_carrier_i,
    input logic [  ENTRY_W-1:0] chest_snap_capture_entry_i,
    input logic [    GEN_W-1:0] chest_snap_capture_gen_i,
    input logic [   SLOT_W-1:0] chest_snap_capture_slot_i,

    // records
    output logic                       asm_dma_rec_valid_o,
    output hoh_rec_entry_t             asm_dma_rec_o,
    output logic           [SEQ_W-1:0] asm_regs_seq_next_o,

    // table and events
    output hoh_entry_t [   NUM_CELLS-1:0] table_entries_o,
    output logic       [   NUM_CELLS-1:0] table_freed_o,
    output logic                          table_irq_pending_o,
    output logic                          table_irq_lost_o,
    output logic                          table_irq_timeout_o,
    output logic       [NUM_CARRIERS-1:0] table_confirm_start_o,
    output logic       [NUM_CARRIERS-1:0] table_confirm_reject_o,
    output logic       [NUM_CARRIERS-1:0] table_pending_timeout_o,
    output logic       [NUM_CARRIERS-1:0] table_command_reject_o
);

  localparam int unsigned CELL_IDX_W = $clog2(NUM_CELLS);

  // settings in use
  logic [NUM_CARRIERS-1:0][1:0] confirm_max;
  logic [NUM_CARRIERS-1:0][3:0] cp_symbols;
  logic [NUM_CARRIERS-1:0][1:0] duplex_hint;
  logic [NUM_CARRIERS-1:0][1:0] prefix_hint;
  logic [NUM_CARRIERS-1:0][TIMEOUT_W-1:0] pending_timeout;
  logic [NUM_CARRIERS-1:0][CONF_W-1:0] sss_threshold;
  logic [NUM_CARRIERS-1:0][7:0] backoff;
  logic [NUM_CARRIERS-1:0][9:0] dl_mask;

  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      confirm_max[carrier] = regs_shadow_i[carrier][SHADOW_CONFIRM_CFG][1:0];
      cp_symbols[carrier] = regs_shadow_i[carrier][SHADOW_CONFIRM_CFG][7:4];
      duplex_hint[carrier] = regs_shadow_i[carrier][SHADOW_CONFIRM_CFG][17:16];
      prefix_hint[carrier] = regs_shadow_i[carrier][SHADOW_CONFIRM_CFG][21:20];
      pending_timeout[carrier] = regs_shadow_i[carrier][SHADOW_CONFIRM_CFG][31:24];
      sss_threshold[carrier] = regs_shadow_i[carrier][SHADOW_SSS_THRESHOLD][CONF_W-1:0];
      backoff[carrier] = regs_shadow_i[carrier][SHADOW_BACKOFF][7:0];
      dl_mask[carrier] = regs_shadow_i[carrier][SHADOW_DL_MASK][9:0];
    end
  end

  // table
  hoh_entry_t [NUM_CELLS-1:0] entries;
  logic hw_valid;
  logic hw_ready;
  hoh_hw_req_t hw_req;
  logic hw_done;
  logic hw_ok;
  logic [CELL_W-1:0] hw_cell;
  logic unused_apply_valid;
  logic [CELL_W-1:0] unused_apply_cell;
  logic [NUM_CELLS-1:0] load_req;
  logic load_done;
  logic [CELL_IDX_W-1:0] load_done_cell;

  hoh_cell_table #(
      .NUM_CARRIERS (NUM_CARRIERS),
      .NUM_ENTRIES  (NUM_ENTRIES),
      .SERVING_ENTRY(SERVING_ENTRY)
  ) cell_table (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .carrier_active_i       (carrier_active_i),
      .timebase_frame_wrap_i  (timebase_frame_wrap_i),
      .regs_pending_timeout_i (pending_timeout),
      .regs_cmd_valid_i       (regs_cmd_valid_i),
      .table_cmd_ready_o      (table_cmd_ready_o),
      .regs_cmd_i             (regs_cmd_i),
      .table_cmd_done_o       (table_cmd_done_o),
      .table_cmd_cell_o       (table_cmd_cell_o),
      .table_cmd_status_o     (table_cmd_status_o),
      .confirm_hw_valid_i     (hw_valid),
      .table_hw_ready_o       (hw_ready),
      .confirm_hw_i           (hw_req),
      .table_hw_done_o        (hw_done),
      .table_hw_ok_o          (hw_ok),
      .table_hw_cell_o        (hw_cell),
      .track_valid_i          (track_valid_i),
      .track_carrier_i        (track_carrier_i),
      .track_entry_i          (track_entry_i),
      .track_gen_i            (track_gen_i),
      .track_frame_start_i    (track_frame_start_i),
      .track_frame_frac_i     (track_frame_frac_i),
      .track_freq_offset_i    (track_freq_offset_i),
      .track_lock_i           (track_lock_i),
      .table_load_req_o       (load_req),
      .load_done_i            (load_done),
      .load_done_cell_i       (load_done_cell),
      .table_entries_o        (entries),
      .table_freed_o          (table_freed_o),
      .table_irq_pending_o    (table_irq_pending_o),
      .table_irq_lost_o       (table_irq_lost_o),
      .table_irq_timeout_o    (table_irq_timeout_o),
      .table_confirm_start_o  (table_confirm_start_o),
      .table_confirm_reject_o (table_confirm_reject_o),
      .table_pending_timeout_o(table_pending_timeout_o),
      .table_command_reject_o (table_command_reject_o),
      .table_apply_valid_o    (unused_apply_valid),
      .table_apply_cell_o     (unused_apply_cell)
  );

  hoh_cell_load #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ENTRIES (NUM_ENTRIES)
  ) cell_load (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .carrier_active_i       (carrier_active_i),
      .carrier_bw_i           (carrier_bw_i),
      .timebase_index_i       (timebase_index_i),
      .table_entries_i        (entries),
      .table_load_req_i       (load_req),
      .load_done_o            (load_done),
      .load_done_cell_o       (load_done_cell),
      .ctrl_load_valid_o      (ctrl_load_valid_o),
      .load_ready_i           (load_ready_i),
      .ctrl_load_carrier_o    (ctrl_load_carrier_o),
      .ctrl_load_entry_o      (ctrl_load_entry_o),
      .ctrl_load_gen_o        (ctrl_load_gen_o),
      .ctrl_load_frame_start_o(ctrl_load_frame_start_o),
      .ctrl_load_frame_frac_o (ctrl_load_frame_frac_o),
      .ctrl_load_freq_o       (ctrl_load_freq_o),
      .ctrl_load_ifo_o        (ctrl_load_ifo_o),
      .ctrl_load_freq_word_o  (ctrl_load_freq_word_o),
      .ctrl_load_lock_o       (ctrl_load_lock_o)
  );

  // peak lists and confirmation share the hardware port, one owner at a time
  logic match_valid;
  hoh_hw_req_t match_req;
  logic confirm_valid;
  hoh_hw_req_t confirm_req;
  logic start_valid;
  logic [CELL_IDX_W-1:0] start_cell;
  hoh_peak_t start_peak;
  logic [NUM_CARRIERS-1:0] match_busy;

  assign hw_valid = match_valid || confirm_valid;
  assign hw_req   = match_valid ? match_req : confirm_req;

  hoh_peak_match #(
      .NUM_CARRIERS (NUM_CARRIERS),
      .NUM_ENTRIES  (NUM_ENTRIES),
      .SERVING_ENTRY(SERVING_ENTRY)
  ) peak_match (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .carrier_active_i         (carrier_active_i),
      .carrier_bw_i             (carrier_bw_i),
      .regs_confirm_max_i       (confirm_max),
      .search_ctrl_peaks_valid_i(search_ctrl_peaks_valid_i),
      .search_ctrl_peaks_i      (search_ctrl_peaks_i),
      .search_ctrl_peak_count_i (search_ctrl_peak_count_i),
      .table_entries_i          (entries),
      .match_hw_valid_o         (match_valid),
      .table_hw_ready_i         (hw_ready),
      .match_hw_o               (match_req),
      .table_hw_done_i          (hw_done),
      .table_hw_ok_i            (hw_ok),
      .table_hw_cell_i          (hw_cell),
      .match_start_valid_o      (start_valid),
      .match_start_cell_o       (start_cell),
      .match_start_peak_o       (start_peak),
      .match_busy_o             (match_busy)
  );

  hoh_confirm_seq #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ENTRIES (NUM_ENTRIES)
  ) confirm_seq (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .carrier_active_i        (carrier_active_i),
      .carrier_bw_i            (carrier_bw_i),
      .timebase_index_i        (timebase_index_i),
      .timebase_frame_wrap_i   (timebase_frame_wrap_i),
      .regs_confirm_max_i      (confirm_max),
      .regs_cp_symbols_i       (cp_symbols),
      .regs_duplex_hint_i      (duplex_hint),
      .regs_prefix_hint_i      (prefix_hint),
      .regs_sss_threshold_i    (sss_threshold),
      .regs_dl_mask_i          (dl_mask),
      .table_entries_i         (entries),
      .match_start_valid_i     (start_valid),
      .match_start_cell_i      (start_cell),
      .match_start_peak_i      (start_peak),
      .ctrl_job_valid_o        (ctrl_job_valid_o),
      .ctrl_job_ready_i        (ctrl_job_ready_i),
      .ctrl_job_o              (ctrl_job_o),
      .ctrl_confirm_room_i     (ctrl_confirm_room_i),
      .ctrl_loop_cmd_valid_o   (ctrl_loop_cmd_valid_o),
      .ctrl_loop_cmd_ready_i   (ctrl_loop_cmd_ready_i),
      .ctrl_loop_cmd_o         (ctrl_loop_cmd_o),
      .ctrl_sss_req_valid_o    (ctrl_sss_req_valid_o),
      .sss_req_ready_i         (sss_req_ready_i),
      .ctrl_sss_req_carrier_o  (ctrl_sss_req_carrier_o),
      .ctrl_sss_req_entry_o    (ctrl_sss_req_entry_o),
      .ctrl_sss_req_gen_o      (ctrl_sss_req_gen_o),
      .ctrl_sss_req_root_o     (ctrl_sss_req_root_o),
      .ctrl_sss_req_ifo_o      (ctrl_sss_req_ifo_o),
      .ctrl_sss_req_positions_o(ctrl_sss_req_positions_o),
      .cp_result_valid_i       (cp_result_valid_i),
      .cp_result_i             (cp_result_i),
      .sss_result_valid_i      (sss_result_valid_i),
      .sss_result_i            (sss_result_i),
      .confirm_hw_valid_o      (confirm_valid),
      .table_hw_ready_i        (hw_ready && !match_valid),
      .confirm_hw_o            (confirm_req),
      .table_hw_done_i         (hw_done),
      .table_hw_cell_i         (hw_cell)
  );

  hoh_record_asm #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ENTRIES (NUM_ENTRIES)
  ) record_asm (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .carrier_active_i            (carrier_active_i),
      .carrier_bw_i                (carrier_bw_i),
      .regs_backoff_i              (backoff),
      .timebase_tick_i             (timebase_tick_i),
      .timebase_index_i            (timebase_index_i),
      .timebase_pps_valid_i        (timebase_pps_valid_i),
      .timebase_pps_index_i        (timebase_pps_index_i),
      .timebase_pps_phase_i        (timebase_pps_phase_i),
      .timebase_pps_count_i        (timebase_pps_count_i),
      .table_entries_i             (entries),
      .meas_valid_i                (meas_valid_i),
      .meas_i                      (meas_i),
      .track_valid_i               (track_valid_i),
      .track_carrier_i             (track_carrier_i),
      .track_entry_i               (track_entry_i),
      .track_gen_i                 (track_gen_i),
      .track_slot_i                (track_slot_i),
      .track_frame_start_i         (track_frame_start_i),
      .track_frame_frac_i          (track_frame_frac_i),
      .track_freq_offset_i         (track_freq_offset_i),
      .track_freq_word_i           (track_freq_word_i),
      .track_lock_i                (track_lock_i),
      .track_timing_valid_i        (track_timing_valid_i),
      .track_freq_valid_i          (track_freq_valid_i),
      .track_timing_error_i        (track_timing_error_i),
      .track_freq_error_i          (track_freq_error_i),
      .track_earlier_set_i         (track_earlier_set_i),
      .sched_drop_valid_i          (sched_drop_valid_i),
      .sched_drop_i                (sched_drop_i),
      .chest_snap_capture_valid_i  (chest_snap_capture_valid_i),
      .chest_snap_capture_carrier_i(chest_snap_capture_carrier_i),
      .chest_snap_capture_entry_i  (chest_snap_capture_entry_i),
      .chest_snap_capture_gen_i    (chest_snap_capture_gen_i),
      .chest_snap_capture_slot_i   (chest_snap_capture_slot_i),
      .ctrl_load_valid_i           (ctrl_load_valid_o),
      .ctrl_load_carrier_i         (ctrl_load_carrier_o),
      .ctrl_load_entry_i           (ctrl_load_entry_o),
      .ctrl_load_gen_i             (ctrl_load_gen_o),
      .ctrl_load_freq_word_i       (ctrl_load_freq_word_o),
      .asm_dma_rec_valid_o         (asm_dma_rec_valid_o),
      .asm_dma_rec_o               (asm_dma_rec_o),
      .asm_regs_seq_next_o         (asm_regs_seq_next_o)
  );

  // cell view for the scheduler
  always_comb begin
    for (int index = 0; index < NUM_CELLS; index++) begin
      ctrl_cell_cfg_o[index].state = entries[index].state;
      ctrl_cell_cfg_o[index].gen = entries[index].gen;
      ctrl_cell_cfg_o[index].cell_id = entries[index].params.cell_id;
      ctrl_cell_cfg_o[index].serving = SERVING_ENTRY && index == 0;
      ctrl_cell_cfg_o[index].extended_cp = entries[index].params.extended_cp;
      ctrl_cell_cfg_o[index].tdd = entries[index].params.tdd;
      ctrl_cell_cfg_o[index].dl_subframe_mask = entries[index].params.dl_mask;
      ctrl_cell_cfg_o[index].ifo = entries[index].ifo;
    end
  end

  assign table_entries_o = entries;

  logic unused;
  assign unused = ^{unused_apply_valid, unused_apply_cell, match_busy};

endmodule
