module hoh_core_measure
  import hoh_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = NUM_CARRIERS_MAX,
    parameter int unsigned ENTRIES_PER_CARRIER = ENTRIES_PER_CARRIER_MAX,
    parameter bit RECEIVER = 1'b0,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * ENTRIES_PER_CARRIER,
    localparam int unsigned SHADOWS = hoh_ctrl_pkg::SHADOWS
) (
    input logic clk,
    input logic core_rst_n,

    input logic [NUM_CARRIERS-1:0] carrier_stop,
    input hoh_cell_cfg_t [NUM_CELLS-1:0] cell_cfg,
    input logic [NUM_CELLS-1:0][GEN_W-1:0] entry_gen,
    input hoh_bw_e [NUM_CARRIERS-1:0] timebase_bw,
    input logic [NUM_CARRIERS-1:0][INDEX_W-1:0] timebase_index,
    input logic [NUM_CARRIERS-1:0] timebase_tick,
    input logic [NUM_CARRIERS-1:0][SHADOWS-1:0][AXIL_DATA_W-1:0] regs_shadow,
    input logic [hoh_cp_pkg::RHO_W-1:0] regs_cp_rho,
    input logic [15:0] regs_cp_prefix_bias,

    // capture pairs and post-fft elements
    input logic cp_pair_valid,
    input hoh_cp_pair_t cp_pair,
    input logic post_elem_valid,
    input hoh_elem_beat_t post_elem_beat,

    // cell control
    output logic cp_result_valid,
    output hoh_cp_result_t cp_result,
    input logic load_valid,
    output logic load_ready,
    input logic [CARRIER_W-1:0] load_carrier,
    input logic [ENTRY_W-1:0] load_entry,
    input logic [GEN_W-1:0] load_gen,
    input logic [INDEX_W-1:0] load_frame_start,
    input logic [FRAC_W-1:0] load_frame_frac,
    input logic signed [FREQ_W-1:0] load_freq,
    input logic signed [IFO_W-1:0] load_ifo,
    input logic [PHASE_W-1:0] load_freq_word,
    input hoh_lock_e load_lock,
    output logic meas_valid,
    output hoh_meas_t meas,
    output logic track_valid,
    output logic [CARRIER_W-1:0] track_carrier,
    output logic [ENTRY_W-1:0] track_entry,
    output logic [GEN_W-1:0] track_gen,
    output logic [SLOT_W-1:0] track_slot,
    output logic [INDEX_W-1:0] track_frame_start,
    output logic [FRAC_W-1:0] track_frame_frac,
    output logic signed [FREQ_W-1:0] track_freq_offset,
    output logic [PHASE_W-1:0] track_freq_word,
    output hoh_lock_e track_lock,
    output logic track_timing_valid,
    output logic track_freq_valid,
    output logic signed [hoh_track_pkg::ERROR_W-1:0] track_timing_error,
    output logic signed [hoh_track_pkg::ERROR_W-1:0] track_freq_error,
    output logic track_earlier_set,
    input logic record_sinr_valid,
    input logic signed [DB_W-1:0] record_sinr,
    input logic [INDEX_W-1:0] record_sinr_index,
    output logic track_cmd_valid,
    input logic track_cmd_ready,
    output hoh_loop_cmd_t track_cmd,

    // registers and snapshot dma
    input logic regs_pilot_wr_valid,
    input logic regs_pilot_rd_valid,
    input logic [$clog2(NUM_CELLS)-1:0] regs_pilot_cell,
    input logic [hoh_chan_pkg::PILOT_ADDR_W-1:0] regs_pilot_addr,
    input logic [31:0] regs_pilot_wr_data,
    output logic chest_pilot_rd_valid,
    output logic [31:0] chest_pilot_rd_data,
    input logic regs_snap_request,
    input logic [$clog2(NUM_CELLS)-1:0] regs_snap_cell,
    input logic regs_snap_cancel,
    output logic snap_capture_valid,
    output logic [CARRIER_W-1:0] snap_capture_carrier,
    output logic [ENTRY_W-1:0] snap_capture_entry,
    output logic [GEN_W-1:0] snap_capture_gen,
    output logic [SLOT_W-1:0] snap_capture_slot,
    output logic chest_dma_snap_valid,
    input logic chest_dma_snap_ready,
    output logic [AXI_DATA_W-1:0] chest_dma_snap_data,
    output logic chest_snap_last,
    output logic chest_snap_cancel,

    // scheduler and fft
    input logic sched_drop_valid,
    input hoh_sched_pkg::hoh_drop_t sched_drop,
    output logic chest_job_valid,
    input logic chest_job_ready,
    output hoh_job_t chest_job,
    input logic sched_chest_start,
    input hoh_job_t sched_chest_job,
    output logic chest_ready,
    output logic chest_grid_release_valid,
    output logic [GRID_W-1:0] chest_grid_release_grid,
    output hoh_sched_pkg::hoh_owner_t chest_grid_release_owner,
    output logic chest_pdp_release_valid,
    output logic [PDP_W-1:0] chest_pdp_release_pdp,
    output hoh_sched_pkg::hoh_owner_t chest_pdp_release_owner,
    output logic chest_fft_valid,
    output hoh_fft_in_t chest_fft,

    // equalized elements, receiver only
    output logic m_axis_eq_tvalid,
    input logic m_axis_eq_tready,
    output logic [127:0] m_axis_eq_tdata,
    output logic [1:0] m_axis_eq_tuser,
    output logic m_axis_eq_tlast,
    output logic eq_drop
);

  // active shadow fields of the measurement units
  logic [NUM_CARRIERS-1:0][31:0] regs_dll_acq;
  logic [NUM_CARRIERS-1:0][31:0] regs_dll_trk;
  logic [NUM_CARRIERS-1:0][31:0] regs_fll_acq;
  logic [NUM_CARRIERS-1:0][31:0] regs_fll_trk;
  logic [NUM_CARRIERS-1:0][15:0] regs_lock_windows;
  logic [NUM_CARRIERS-1:0][31:0] regs_lock_errors;
  logic [NUM_CARRIERS-1:0][15:0] regs_lock_sinr;
  logic [NUM_CARRIERS-1:0][15:0] regs_firstpath_cfg;
  logic [NUM_CARRIERS-1:0][ 7:0] regs_noise_cfg;

  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_shadow
    assign regs_dll_acq[carrier] = regs_shadow[carrier][hoh_ctrl_pkg::SHADOW_DLL_ACQ];
    assign regs_dll_trk[carrier] = regs_shadow[carrier][hoh_ctrl_pkg::SHADOW_DLL_TRK];
    assign regs_fll_acq[carrier] = regs_shadow[carrier][hoh_ctrl_pkg::SHADOW_FLL_ACQ];
    assign regs_fll_trk[carrier] = regs_shadow[carrier][hoh_ctrl_pkg::SHADOW_FLL_TRK];
    assign regs_lock_windows[carrier] =
        regs_shadow[carrier][hoh_ctrl_pkg::SHADOW_LOCK_WINDOWS][15:0];
    assign regs_lock_errors[carrier] = regs_shadow[carrier][hoh_ctrl_pkg::SHADOW_LOCK_ERRORS];
    assign regs_lock_sinr[carrier] = regs_shadow[carrier][hoh_ctrl_pkg::SHADOW_LOCK_SINR][15:0];
    assign regs_firstpath_cfg[carrier] =
        regs_shadow[carrier][hoh_ctrl_pkg::SHADOW_FIRSTPATH_CFG][15:0];
    assign regs_noise_cfg[carrier] = regs_shadow[carrier][hoh_ctrl_pkg::SHADOW_NOISE_CFG][7:0];
  end

  // cp correlator
  logic [15:0] cp_invalid_count;
  logic [15:0] cp_drop_count;
  logic [15:0] cp_stale_count;

  hoh_cp_corr #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .ENTRIES     (ENTRIES_PER_CARRIER)
  ) u_cp_corr (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .cp_pair_valid_i   (cp_pair_valid),
      .cp_pair_i         (cp_pair),
      .cfg_bw_i          (timebase_bw),
      .cfg_rho_i         (regs_cp_rho),
      .cfg_prefix_bias_i (regs_cp_prefix_bias),
      .entry_gen_i       (entry_gen),
      .cp_result_valid_o (cp_result_valid),
      .cp_result_o       (cp_result),
      .cp_invalid_count_o(cp_invalid_count),
      .cp_drop_count_o   (cp_drop_count),
      .cp_stale_count_o  (cp_stale_count)
  );

  // tracking loops
  logic meas_ready;
  logic [15:0] track_stale_count;

  hoh_track_loop #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ENTRIES (ENTRIES_PER_CARRIER)
  ) u_track (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .soft_reset_i        (carrier_stop),
      .cfg_bw_i            (timebase_bw),
      .cfg_dll_acq_i       (regs_dll_acq),
      .cfg_dll_trk_i       (regs_dll_trk),
      .cfg_fll_acq_i       (regs_fll_acq),
      .cfg_fll_trk_i       (regs_fll_trk),
      .cfg_lock_windows_i  (regs_lock_windows),
      .cfg_lock_errors_i   (regs_lock_errors),
      .cfg_lock_sinr_i     (regs_lock_sinr),
      .entry_gen_i         (entry_gen),
      .carrier_index_i     (timebase_index),
      .cell_cfg_i          (cell_cfg),
      .load_valid_i        (load_valid),
      .load_ready_o        (load_ready),
      .load_carrier_i      (load_carrier),
      .load_entry_i        (load_entry),
      .load_gen_i          (load_gen),
      .load_frame_start_i  (load_frame_start),
      .load_frame_frac_i   (load_frame_frac),
      .load_freq_i         (load_freq),
      .load_ifo_i          (load_ifo),
      .load_freq_word_i    (load_freq_word),
      .load_lock_i         (load_lock),
      .meas_valid_i        (meas_valid),
      .meas_ready_o        (meas_ready),
      .meas_i              (meas),
      .loop_cmd_valid_o    (track_cmd_valid),
      .loop_cmd_ready_i    (track_cmd_ready),
      .loop_cmd_o          (track_cmd),
      .track_valid_o       (track_valid),
      .track_carrier_o     (track_carrier),
      .track_entry_o       (track_entry),
      .track_gen_o         (track_gen),
      .track_slot_o        (track_slot),
      .track_frame_start_o (track_frame_start),
      .track_frame_frac_o  (track_frame_frac),
      .track_freq_offset_o (track_freq_offset),
      .track_freq_word_o   (track_freq_word),
      .track_lock_o        (track_lock),
      .track_timing_valid_o(track_timing_valid),
      .track_freq_valid_o  (track_freq_valid),
      .track_timing_error_o(track_timing_error),
      .track_freq_error_o  (track_freq_error),
      .track_earlier_set_o (track_earlier_set),
      .track_stale_count_o (track_stale_count)
  );

  // channel estimator
  logic chest_ls_valid;
  hoh_chan_pkg::hoh_chan_ls_t chest_ls;

  hoh_chan_est #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ENTRIES (ENTRIES_PER_CARRIER)
  ) u_chan_est (
      .clk                         (clk),
      .rst_n                       (core_rst_n),
      .soft_reset_i                (carrier_stop),
      .cell_cfg_i                  (cell_cfg),
      .carrier_index_i             (timebase_index),
      .carrier_tick_i              (timebase_tick),
      .carrier_firstpath_cfg_i     (regs_firstpath_cfg),
      .carrier_noise_cfg_i         (regs_noise_cfg),
      .post_elem_valid_i           (post_elem_valid),
      .post_elem_beat_i            (post_elem_beat),
      .regs_pilot_wr_valid_i       (regs_pilot_wr_valid),
      .regs_pilot_rd_valid_i       (regs_pilot_rd_valid),
      .regs_pilot_cell_i           (regs_pilot_cell),
      .regs_pilot_addr_i           (regs_pilot_addr),
      .regs_pilot_wr_data_i        (regs_pilot_wr_data),
      .regs_pilot_rd_valid_o       (chest_pilot_rd_valid),
      .regs_pilot_rd_data_o        (chest_pilot_rd_data),
      .regs_snap_request_i         (regs_snap_request),
      .regs_snap_cell_i            (regs_snap_cell),
      .regs_snap_cancel_i          (regs_snap_cancel),
      .sched_drop_valid_i          (sched_drop_valid),
      .sched_drop_i                (sched_drop),
      .chest_job_valid_o           (chest_job_valid),
      .chest_job_ready_i           (chest_job_ready),
      .chest_job_o                 (chest_job),
      .sched_chest_start_i         (sched_chest_start),
      .sched_chest_job_i           (sched_chest_job),
      .chest_ready_o               (chest_ready),
      .chest_grid_release_valid_o  (chest_grid_release_valid),
      .chest_grid_release_grid_o   (chest_grid_release_grid),
      .chest_grid_release_owner_o  (chest_grid_release_owner),
      .chest_pdp_release_valid_o   (chest_pdp_release_valid),
      .chest_pdp_release_pdp_o     (chest_pdp_release_pdp),
      .chest_pdp_release_owner_o   (chest_pdp_release_owner),
      .chest_fft_valid_o           (chest_fft_valid),
      .chest_fft_o                 (chest_fft),
      .chest_meas_valid_o          (meas_valid),
      .chest_meas_o                (meas),
      .chest_ls_valid_o            (chest_ls_valid),
      .chest_ls_o                  (chest_ls),
      .chest_snap_capture_valid_o  (snap_capture_valid),
      .chest_snap_capture_carrier_o(snap_capture_carrier),
      .chest_snap_capture_entry_o  (snap_capture_entry),
      .chest_snap_capture_gen_o    (snap_capture_gen),
      .chest_snap_capture_slot_o   (snap_capture_slot),
      .chest_snap_valid_o          (chest_dma_snap_valid),
      .chest_snap_ready_i          (chest_dma_snap_ready),
      .chest_snap_data_o           (chest_dma_snap_data),
      .chest_snap_last_o           (chest_snap_last),
      .chest_snap_cancel_o         (chest_snap_cancel)
  );

  // equalizer of the serving cell, entry 0 of carrier 0
  if (RECEIVER) begin : g_eq
    hoh_equalizer #(
        .SERVING_ENTRY('0)
    ) u_equalizer (
        .clk                (clk),
        .rst_n              (core_rst_n),
        .soft_reset_i       (carrier_stop[0]),
        .cfg_i              (cell_cfg[0]),
        .bw_i               (timebase_bw[0]),
        .mode_i             (regs_shadow[0][hoh_ctrl_pkg::SHADOW_EQ_CTRL][0]),
        .post_elem_valid_i  (post_elem_valid),
        .post_elem_beat_i   (post_elem_beat),
        .chest_ls_valid_i   (chest_ls_valid),
        .chest_ls_i         (chest_ls),
        .record_sinr_valid_i(record_sinr_valid),
        .record_sinr_i      (record_sinr),
        .record_sinr_index_i(record_sinr_index),
        .sched_drop_valid_i (sched_drop_valid),
        .sched_drop_i       (sched_drop),
        .m_axis_eq_tvalid   (m_axis_eq_tvalid),
        .m_axis_eq_tready   (m_axis_eq_tready),
        .m_axis_eq_tdata    (m_axis_eq_tdata),
        .m_axis_eq_tuser    (m_axis_eq_tuser),
        .m_axis_eq_tlast    (m_axis_eq_tlast),
        .eq_drop_o          (eq_drop)
    );
  end else begin : g_no_eq
    logic unused_eq;

    assign unused_eq = ^{m_axis_eq_tready, chest_ls_valid, chest_ls, record_sinr_valid, record_sinr,
                         record_sinr_index};
    assign m_axis_eq_tvalid = 1'b0;
    assign m_axis_eq_tdata = '0;
    assign m_axis_eq_tuser = '0;
    assign m_axis_eq_tlast = 1'b0;
    assign eq_drop = 1'b0;
  end

  // outputs no unit reads
  logic unused_outputs;
  assign unused_outputs = ^{cp_invalid_count, cp_drop_count, cp_stale_count, meas_ready, track_stale_count};

endmodule
