module hoh_ofdmrx_core
  import hoh_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = NUM_CARRIERS_MAX,
    parameter int unsigned ENTRIES_PER_CARRIER = ENTRIES_PER_CARRIER_MAX,
    parameter bit RECEIVER = 1'b0,
    localparam int unsigned NUM_STREAMS = NUM_ANTENNAS * NUM_CARRIERS,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * ENTRIES_PER_CARRIER
) (
    input  logic clk,
    input  logic rst_n,
    input  logic pps_i,
    output logic irq_o,

    // sample ports, stream = 2 x carrier + antenna
    input  logic [NUM_STREAMS-1:0]       s_axis_tvalid_i,
    output logic [NUM_STREAMS-1:0]       s_axis_tready_o,
    input  logic [NUM_STREAMS-1:0][31:0] s_axis_tdata_i,
    input  logic [NUM_STREAMS-1:0]       s_axis_tuser_i,

    // axi4-lite slave
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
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
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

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
    input  logic [             1:0] m_axi_bresp,

    // equalized elements, receiver only
    output logic         m_axis_eq_tvalid,
    input  logic         m_axis_eq_tready,
    output logic [127:0] m_axis_eq_tdata,
    output logic [  1:0] m_axis_eq_tuser,
    output logic         m_axis_eq_tlast
);

  localparam int unsigned REPLICA_W = 10;
  localparam int unsigned ROOTS = 3;
  localparam int unsigned REPLICA_TAP_W = 7;
  localparam int unsigned TICK_PHASE_W = 8;
  localparam int unsigned FRAME_POS_W = 19;
  localparam int unsigned COUNT_W = hoh_ctrl_pkg::COUNT_W;
  localparam int unsigned PEAK_COUNT_W = $clog2(PEAK_LIST_LEN + 1);
  localparam int unsigned FFT_SOURCES = 3;
  localparam int unsigned FFT_FROM_READER = 0;
  localparam int unsigned FFT_FROM_CHEST = 1;
  localparam int unsigned FFT_FROM_PSSGEN = 2;

  // reset and pps synchronizers
  logic core_rst_n;
  logic pps_sync;

  hoh_reset_sync u_reset_sync (
      .clk          (clk),
      .rst_n_async_i(rst_n),
      .rst_n_o      (core_rst_n)
  );

  hoh_sync_2ff u_pps_sync (
      .clk  (clk),
      .rst_n(core_rst_n),
      .d_i  (pps_i),
      .q_o  (pps_sync)
  );

  // cycle time for deadlines and release times
  logic [CYCLE_W-1:0] now_q;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) now_q <= '0;
    else now_q <= now_q + 1'b1;
  end

  // register block outputs
  localparam int unsigned SHADOWS = hoh_ctrl_pkg::SHADOWS;

  logic [NUM_CARRIERS-1:0] regs_enable;
  logic [NUM_CARRIERS-1:0] regs_soft_reset;
  logic [NUM_CARRIERS-1:0] regs_active;
  hoh_bw_e [NUM_CARRIERS-1:0] regs_bw;
  logic [NUM_CARRIERS-1:0][INDEX_W-1:0] regs_preload;
  logic [NUM_CARRIERS-1:0][SHADOWS-1:0][AXIL_DATA_W-1:0] regs_shadow;
  logic [hoh_cp_pkg::RHO_W-1:0] regs_cp_rho;
  logic [15:0] regs_cp_prefix_bias;

  // active shadow fields
  logic [NUM_CARRIERS-1:0] regs_search_enable;
  logic [NUM_CARRIERS-1:0][3:0] regs_half_frames;
  logic [NUM_CARRIERS-1:0][METRIC_W-1:0] regs_detect_threshold;
  logic [NUM_CARRIERS-1:0][3:0] regs_cp_symbols;
  logic [NUM_CARRIERS-1:0][7:0] regs_backoff;
  logic [NUM_CARRIERS-1:0][31:0] regs_dll_acq;
  logic [NUM_CARRIERS-1:0][31:0] regs_dll_trk;
  logic [NUM_CARRIERS-1:0][31:0] regs_fll_acq;
  logic [NUM_CARRIERS-1:0][31:0] regs_fll_trk;
  logic [NUM_CARRIERS-1:0][15:0] regs_lock_windows;
  logic [NUM_CARRIERS-1:0][31:0] regs_lock_errors;
  logic [NUM_CARRIERS-1:0][15:0] regs_lock_sinr;
  logic [NUM_CARRIERS-1:0][15:0] regs_firstpath_cfg;
  logic [NUM_CARRIERS-1:0][7:0] regs_noise_cfg;

  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_shadow
    localparam int unsigned SEARCH = hoh_ctrl_pkg::SHADOW_SEARCH_CFG;

    assign regs_search_enable[carrier] = regs_shadow[carrier][SEARCH][0];
    assign regs_half_frames[carrier] = regs_shadow[carrier][SEARCH][7:4];
    assign regs_detect_threshold[carrier] =
        regs_shadow[carrier][hoh_ctrl_pkg::SHADOW_DETECT_THRESHOLD][METRIC_W-1:0];
    assign regs_cp_symbols[carrier] = regs_shadow[carrier][hoh_ctrl_pkg::SHADOW_CONFIRM_CFG][7:4];
    assign regs_backoff[carrier] = regs_shadow[carrier][hoh_ctrl_pkg::SHADOW_BACKOFF][7:0];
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

  // Units behind the front end treat a disabled carrier like one in soft reset, because both
  // free its entries, jobs, reservations and results.
  logic [NUM_CARRIERS-1:0] carrier_active;
  logic [NUM_CARRIERS-1:0] carrier_stop;

  assign carrier_active = regs_active;
  assign carrier_stop   = ~carrier_active;

  // cell table view
  hoh_cell_cfg_t [NUM_CELLS-1:0] cell_cfg;
  logic [NUM_CELLS-1:0][GEN_W-1:0] entry_gen;

  for (genvar number = 0; number < NUM_CELLS; number++) begin : g_entry_gen
    assign entry_gen[number] = cell_cfg[number].gen;
  end

  // per carrier front end and search
  logic [NUM_CARRIERS-1:0] timebase_start;
  logic [NUM_CARRIERS-1:0] timebase_running;
  logic [NUM_CARRIERS-1:0] timebase_tick;
  logic [NUM_CARRIERS-1:0][INDEX_W-1:0] timebase_index;
  logic [NUM_CARRIERS-1:0][TICK_PHASE_W-1:0] timebase_phase;
  logic [NUM_CARRIERS-1:0][FRAME_POS_W-1:0] timebase_frame_pos;
  logic [NUM_CARRIERS-1:0] timebase_frame_wrap;
  hoh_bw_e [NUM_CARRIERS-1:0] timebase_bw;
  logic [NUM_CARRIERS-1:0] timebase_pps;
  logic [NUM_CARRIERS-1:0][1:0] timebase_pps_valid;
  logic [NUM_CARRIERS-1:0][1:0][INDEX_W-1:0] timebase_pps_index;
  logic [NUM_CARRIERS-1:0][1:0][TICK_PHASE_W-1:0] timebase_pps_phase;
  logic [NUM_CARRIERS-1:0][COUNT_W-1:0] timebase_pps_count;

  logic [NUM_STREAMS-1:0] ingress_sample_valid;
  logic [NUM_STREAMS-1:0][INDEX_W-1:0] ingress_sample_index;
  hoh_capture_word_t [NUM_STREAMS-1:0] ingress_sample_word;
  logic [NUM_STREAMS-1:0][COUNT_W-1:0] ingress_gap_count;
  logic [NUM_STREAMS-1:0][COUNT_W-1:0] ingress_overrun_count;
  logic [NUM_STREAMS-1:0][COUNT_W-1:0] ingress_overflow_count;
  logic [NUM_STREAMS-1:0][COUNT_W-1:0] ingress_discard_count;

  logic [NUM_STREAMS-1:0][1:0] capture_rd_en;
  logic [NUM_STREAMS-1:0][1:0][CAPTURE_ADDR_W-1:0] capture_rd_addr;
  hoh_capture_word_t [NUM_STREAMS-1:0][1:0] capture_rd_data;
  logic [NUM_STREAMS-1:0][1:0] capture_rd_valid;

  logic gen_search_replica_ready;
  logic [NUM_CARRIERS-1:0] search_replica_rd_en;
  logic [NUM_CARRIERS-1:0][REPLICA_TAP_W-1:0] search_replica_rd_addr;
  logic [NUM_CARRIERS-1:0][ROOTS-1:0][2*REPLICA_W-1:0] gen_search_replica;
  logic [NUM_CARRIERS-1:0] search_running;
  logic [NUM_CARRIERS-1:0][3:0] search_half_frames_done;
  logic [NUM_CARRIERS-1:0] search_ctrl_peaks_valid;
  hoh_peak_t [NUM_CARRIERS-1:0][PEAK_LIST_LEN-1:0] search_ctrl_peaks;
  logic [NUM_CARRIERS-1:0][PEAK_COUNT_W-1:0] search_ctrl_peak_count;

  // last published index per carrier, the scheduler's view of the capture store
  logic [NUM_CARRIERS-1:0][INDEX_W-1:0] carrier_index_q;

  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_carrier
    localparam int unsigned FIRST = NUM_ANTENNAS * carrier;

    hoh_core_carrier #(
        .REPLICA_W(REPLICA_W)
    ) u_carrier (
        .clk                       (clk),
        .rst_n                     (core_rst_n),
        .soft_reset_i              (regs_soft_reset[carrier]),
        .enable_i                  (regs_enable[carrier]),
        .bw_i                      (regs_bw[carrier]),
        .index_preload_i           (regs_preload[carrier]),
        .pps_sync_i                (pps_sync),
        .s_axis_tvalid_i           (s_axis_tvalid_i[FIRST+:NUM_ANTENNAS]),
        .s_axis_tready_o           (s_axis_tready_o[FIRST+:NUM_ANTENNAS]),
        .s_axis_tdata_i            (s_axis_tdata_i[FIRST+:NUM_ANTENNAS]),
        .s_axis_tuser_i            (s_axis_tuser_i[FIRST+:NUM_ANTENNAS]),
        .timebase_start_o          (timebase_start[carrier]),
        .timebase_running_o        (timebase_running[carrier]),
        .timebase_tick_o           (timebase_tick[carrier]),
        .timebase_index_o          (timebase_index[carrier]),
        .timebase_phase_o          (timebase_phase[carrier]),
        .timebase_frame_pos_o      (timebase_frame_pos[carrier]),
        .timebase_frame_wrap_o     (timebase_frame_wrap[carrier]),
        .timebase_bw_o             (timebase_bw[carrier]),
        .timebase_pps_o            (timebase_pps[carrier]),
        .timebase_pps_valid_o      (timebase_pps_valid[carrier]),
        .timebase_pps_index_o      (timebase_pps_index[carrier]),
        .timebase_pps_phase_o      (timebase_pps_phase[carrier]),
        .timebase_pps_count_o      (timebase_pps_count[carrier]),
        .ingress_sample_valid_o    (ingress_sample_valid[FIRST+:NUM_ANTENNAS]),
        .ingress_sample_index_o    (ingress_sample_index[FIRST+:NUM_ANTENNAS]),
        .ingress_sample_word_o     (ingress_sample_word[FIRST+:NUM_ANTENNAS]),
        .ingress_gap_count_o       (ingress_gap_count[FIRST+:NUM_ANTENNAS]),
        .ingress_overrun_count_o   (ingress_overrun_count[FIRST+:NUM_ANTENNAS]),
        .ingress_overflow_count_o  (ingress_overflow_count[FIRST+:NUM_ANTENNAS]),
        .ingress_discard_count_o   (ingress_discard_count[FIRST+:NUM_ANTENNAS]),
        .capture_rd_en_i           (capture_rd_en[FIRST+:NUM_ANTENNAS]),
        .capture_rd_addr_i         (capture_rd_addr[FIRST+:NUM_ANTENNAS]),
        .capture_rd_data_o         (capture_rd_data[FIRST+:NUM_ANTENNAS]),
        .capture_rd_valid_o        (capture_rd_valid[FIRST+:NUM_ANTENNAS]),
        .search_enable_i           (regs_search_enable[carrier]),
        .search_half_frames_i      (regs_half_frames[carrier]),
        .search_threshold_i        (regs_detect_threshold[carrier]),
        .gen_search_replica_ready_i(gen_search_replica_ready),
        .search_replica_rd_en_o    (search_replica_rd_en[carrier]),
        .search_replica_rd_addr_o  (search_replica_rd_addr[carrier]),
        .gen_search_replica_i      (gen_search_replica[carrier]),
        .search_running_o          (search_running[carrier]),
        .search_half_frames_o      (search_half_frames_done[carrier]),
        .search_ctrl_peaks_valid_o (search_ctrl_peaks_valid[carrier]),
        .search_ctrl_peaks_o       (search_ctrl_peaks[carrier]),
        .search_ctrl_peak_count_o  (search_ctrl_peak_count[carrier])
    );

    always_ff @(posedge clk or negedge core_rst_n) begin
      if (!core_rst_n) carrier_index_q[carrier] <= '0;
      else if (carrier_stop[carrier]) carrier_index_q[carrier] <= '0;
      else if (ingress_sample_valid[FIRST]) carrier_index_q[carrier] <= ingress_sample_index[FIRST];
    end
  end

  // scheduler
  logic ctrl_job_valid;
  logic ctrl_job_ready;
  hoh_job_t ctrl_job;
  logic [QUEUE_SLOT_W-1:0] ctrl_confirm_room;
  logic chest_job_valid;
  logic chest_job_ready;
  hoh_job_t chest_job;
  logic pssgen_job_valid;
  logic pssgen_job_ready;
  hoh_job_t pssgen_job;
  logic chest_ready;

  logic sched_reader_start;
  hoh_job_t sched_reader_job;
  hoh_sched_pkg::hoh_rot_params_t sched_reader_params;
  logic sched_chest_start;
  hoh_job_t sched_chest_job;
  logic sched_pssgen_start;
  hoh_job_t sched_pssgen_job;

  logic chest_grid_release_valid;
  logic [GRID_W-1:0] chest_grid_release_grid;
  hoh_sched_pkg::hoh_owner_t chest_grid_release_owner;
  logic chest_pdp_release_valid;
  logic [PDP_W-1:0] chest_pdp_release_pdp;
  hoh_sched_pkg::hoh_owner_t chest_pdp_release_owner;

  logic loop_cmd_valid;
  logic loop_cmd_ready;
  hoh_loop_cmd_t loop_cmd;

  logic sched_drop_valid;
  hoh_sched_pkg::hoh_drop_t sched_drop;
  logic sched_irq_drop;
  logic [QUEUE_SLOT_W:0] sched_queue_depth;
  logic [NUM_CARRIERS-1:0][CYCLE_W-1:0] sched_drop_count;
  logic [7:0][CYCLE_W-1:0] sched_start_count;
  logic sched_fft_busy;
  logic [NUM_GRIDS-1:0] sched_grid_busy;
  logic [NUM_PDP-1:0] sched_pdp_busy;

  // effective backoff, at most half the shortest normal prefix
  logic [NUM_CARRIERS-1:0][hoh_sched_pkg::SPAN_W-1:0] carrier_backoff;

  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_backoff
    logic [7:0] limit;
    assign limit = hoh_ctrl_pkg::backoff_limit(timebase_bw[carrier]);
    assign carrier_backoff[carrier] = hoh_sched_pkg::SPAN_W'(
        (regs_backoff[carrier] < limit) ? regs_backoff[carrier] : limit);
  end

  // The correlator and the replica generator take a start in any cycle the scheduler offers one.
  // The scheduler sees only the soft reset bits. Jobs of a disabled carrier leave the queue as
  // stale once the cell table advances their generation.
  hoh_window_sched #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ENTRIES (ENTRIES_PER_CARRIER)
  ) u_sched (
      .clk                       (clk),
      .rst_n                     (core_rst_n),
      .soft_reset_i              (regs_soft_reset),
      .cell_cfg_i                (cell_cfg),
      .carrier_bw_i              (timebase_bw),
      .carrier_backoff_i         (carrier_backoff),
      .carrier_index_i           (carrier_index_q),
      .ctrl_job_valid_i          (ctrl_job_valid),
      .ctrl_job_ready_o          (ctrl_job_ready),
      .ctrl_job_i                (ctrl_job),
      .ctrl_confirm_room_o       (ctrl_confirm_room),
      .chest_job_valid_i         (chest_job_valid),
      .chest_job_ready_o         (chest_job_ready),
      .chest_job_i               (chest_job),
      .pssgen_job_valid_i        (pssgen_job_valid),
      .pssgen_job_ready_o        (pssgen_job_ready),
      .pssgen_job_i              (pssgen_job),
      .cp_ready_i                (1'b1),
      .chest_ready_i             (chest_ready),
      .pssgen_ready_i            (1'b1),
      .sched_reader_start_o      (sched_reader_start),
      .sched_reader_job_o        (sched_reader_job),
      .sched_reader_params_o     (sched_reader_params),
      .sched_chest_start_o       (sched_chest_start),
      .sched_chest_job_o         (sched_chest_job),
      .sched_pssgen_start_o      (sched_pssgen_start),
      .sched_pssgen_job_o        (sched_pssgen_job),
      .chest_grid_release_valid_i(chest_grid_release_valid),
      .chest_grid_release_grid_i (chest_grid_release_grid),
      .chest_grid_release_owner_i(chest_grid_release_owner),
      .chest_pdp_release_valid_i (chest_pdp_release_valid),
      .chest_pdp_release_pdp_i   (chest_pdp_release_pdp),
      .chest_pdp_release_owner_i (chest_pdp_release_owner),
      .loop_cmd_valid_i          (loop_cmd_valid),
      .loop_cmd_ready_o          (loop_cmd_ready),
      .loop_cmd_i                (loop_cmd),
      .sched_drop_valid_o        (sched_drop_valid),
      .sched_drop_o              (sched_drop),
      .sched_irq_drop_o          (sched_irq_drop),
      .queue_depth_o             (sched_queue_depth),
      .drop_count_o              (sched_drop_count),
      .start_count_o             (sched_start_count),
      .fft_busy_o                (sched_fft_busy),
      .grid_busy_o               (sched_grid_busy),
      .pdp_busy_o                (sched_pdp_busy)
  );

  // capture reads, rotation and fft input
  logic [FFT_SOURCES-1:0] fft_src_valid;
  hoh_fft_in_t [FFT_SOURCES-1:0] fft_src_beat;
  logic cp_pair_valid;
  hoh_cp_pair_t cp_pair;
  logic reader_busy;

  hoh_window_reader #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_reader (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .start_valid_i     (sched_reader_start),
      .start_job_i       (sched_reader_job),
      .start_params_i    (sched_reader_params),
      .capture_rd_en_o   (capture_rd_en),
      .capture_rd_addr_o (capture_rd_addr),
      .capture_rd_data_i (capture_rd_data),
      .capture_rd_valid_i(capture_rd_valid),
      .fft_in_valid_o    (fft_src_valid[FFT_FROM_READER]),
      .fft_in_o          (fft_src_beat[FFT_FROM_READER]),
      .cp_pair_valid_o   (cp_pair_valid),
      .cp_pair_o         (cp_pair),
      .busy_o            (reader_busy)
  );

  logic fft_in_valid;
  hoh_fft_in_t fft_in;

  hoh_fft_in_mux #(
      .NUM_SOURCES(FFT_SOURCES)
  ) u_fft_in_mux (
      .clk        (clk),
      .rst_n      (core_rst_n),
      .in_valid_i (fft_src_valid),
      .in_beat_i  (fft_src_beat),
      .out_valid_o(fft_in_valid),
      .out_beat_o (fft_in)
  );

  // shared fft and post-fft correction
  logic fft_out_valid;
  hoh_fft_out_t fft_out;
  logic fft_busy;
  logic [CYCLE_W-1:0] fft_busy_cycles;

  hoh_fft u_fft (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .fft_in_valid_i   (fft_in_valid),
      .fft_in_i         (fft_in),
      .fft_out_valid_o  (fft_out_valid),
      .fft_out_o        (fft_out),
      .fft_busy_o       (fft_busy),
      .fft_busy_clear_i (1'b0),
      .fft_busy_cycles_o(fft_busy_cycles)
  );

  logic post_elem_valid;
  hoh_elem_beat_t post_elem_beat;

  hoh_post_fft #(
      .NUM_CELLS(NUM_CELLS)
  ) u_post (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .fft_post_valid_i (fft_out_valid),
      .fft_post_beat_i  (fft_out),
      .cell_cfg_i       (cell_cfg),
      .post_elem_valid_o(post_elem_valid),
      .post_elem_beat_o (post_elem_beat)
  );

  // pss replicas
  hoh_pss_gen #(
      .READERS  (NUM_CARRIERS),
      .REPLICA_W(REPLICA_W)
  ) u_pss_gen (
      .clk                       (clk),
      .rst_n                     (core_rst_n),
      .sched_now_i               (now_q),
      .gen_sched_job_valid_o     (pssgen_job_valid),
      .gen_sched_job_ready_i     (pssgen_job_ready),
      .gen_sched_job_o           (pssgen_job),
      .sched_gen_start_i         (sched_pssgen_start),
      .sched_gen_job_i           (sched_pssgen_job),
      .gen_fft_valid_o           (fft_src_valid[FFT_FROM_PSSGEN]),
      .gen_fft_in_o              (fft_src_beat[FFT_FROM_PSSGEN]),
      .post_elem_valid_i         (post_elem_valid),
      .post_elem_beat_i          (post_elem_beat),
      .search_replica_rd_en_i    (search_replica_rd_en),
      .search_replica_rd_addr_i  (search_replica_rd_addr),
      .gen_search_replica_o      (gen_search_replica),
      .gen_search_replica_ready_o(gen_search_replica_ready)
  );

  // cp correlator
  logic cp_result_valid;
  hoh_cp_result_t cp_result;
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
      .cfg_symbols_i     (regs_cp_symbols),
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
  logic load_valid;
  logic load_ready;
  logic [CARRIER_W-1:0] load_carrier;
  logic [ENTRY_W-1:0] load_entry;
  logic [GEN_W-1:0] load_gen;
  logic [INDEX_W-1:0] load_frame_start;
  logic [FRAC_W-1:0] load_frame_frac;
  logic signed [FREQ_W-1:0] load_freq;
  logic signed [IFO_W-1:0] load_ifo;
  logic [PHASE_W-1:0] load_freq_word;
  hoh_lock_e load_lock;
  logic meas_valid;
  logic meas_ready;
  hoh_meas_t meas;
  logic track_cmd_valid;
  logic track_cmd_ready;
  hoh_loop_cmd_t track_cmd;

  logic track_valid;
  logic [CARRIER_W-1:0] track_carrier;
  logic [ENTRY_W-1:0] track_entry;
  logic [GEN_W-1:0] track_gen;
  logic [SLOT_W-1:0] track_slot;
  logic [INDEX_W-1:0] track_frame_start;
  logic [FRAC_W-1:0] track_frame_frac;
  logic signed [FREQ_W-1:0] track_freq_offset;
  logic [PHASE_W-1:0] track_freq_word;
  hoh_lock_e track_lock;
  logic track_timing_valid;
  logic track_freq_valid;
  logic signed [hoh_track_pkg::ERROR_W-1:0] track_timing_error;
  logic signed [hoh_track_pkg::ERROR_W-1:0] track_freq_error;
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
      .track_stale_count_o (track_stale_count)
  );

  // between the control units and the rest of the core
  logic chest_dma_snap_valid;
  logic chest_dma_snap_ready;
  logic [AXI_DATA_W-1:0] chest_dma_snap_data;
  logic sss_busy;

  // channel estimator
  logic regs_pilot_wr_valid;
  logic regs_pilot_rd_valid;
  logic [$clog2(NUM_CELLS)-1:0] regs_pilot_cell;
  logic [hoh_chan_pkg::PILOT_ADDR_W-1:0] regs_pilot_addr;
  logic [31:0] regs_pilot_wr_data;
  logic chest_pilot_rd_valid;
  logic [31:0] chest_pilot_rd_data;
  logic regs_snap_request;
  logic [$clog2(NUM_CELLS)-1:0] regs_snap_cell;
  logic chest_snap_last;
  logic chest_snap_cancel;
  logic snap_capture_valid;
  logic [CARRIER_W-1:0] snap_capture_carrier;
  logic [ENTRY_W-1:0] snap_capture_entry;
  logic [GEN_W-1:0] snap_capture_gen;
  logic [SLOT_W-1:0] snap_capture_slot;
  logic regs_snap_cancel;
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
      .carrier_bw_i                (timebase_bw),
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
      .chest_fft_valid_o           (fft_src_valid[FFT_FROM_CHEST]),
      .chest_fft_o                 (fft_src_beat[FFT_FROM_CHEST]),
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
  logic eq_drop;

  if (RECEIVER) begin : g_eq
    hoh_equalizer #(
        .SERVING_ENTRY('0)
    ) u_equalizer (
        .clk               (clk),
        .rst_n             (core_rst_n),
        .soft_reset_i      (carrier_stop[0]),
        .cfg_i             (cell_cfg[0]),
        .bw_i              (timebase_bw[0]),
        .mode_i            (regs_shadow[0][hoh_ctrl_pkg::SHADOW_EQ_CTRL][0]),
        .post_elem_valid_i (post_elem_valid),
        .post_elem_beat_i  (post_elem_beat),
        .chest_ls_valid_i  (chest_ls_valid),
        .chest_ls_i        (chest_ls),
        .chest_meas_valid_i(meas_valid),
        .chest_meas_i      (meas),
        .sched_drop_valid_i(sched_drop_valid),
        .sched_drop_i      (sched_drop),
        .m_axis_eq_tvalid  (m_axis_eq_tvalid),
        .m_axis_eq_tready  (m_axis_eq_tready),
        .m_axis_eq_tdata   (m_axis_eq_tdata),
        .m_axis_eq_tuser   (m_axis_eq_tuser),
        .m_axis_eq_tlast   (m_axis_eq_tlast),
        .eq_drop_o         (eq_drop)
    );
  end else begin : g_no_eq
    logic unused_eq;

    assign unused_eq = ^{m_axis_eq_tready, chest_ls_valid, chest_ls};
    assign m_axis_eq_tvalid = 1'b0;
    assign m_axis_eq_tdata = '0;
    assign m_axis_eq_tuser = '0;
    assign m_axis_eq_tlast = 1'b0;
    assign eq_drop = 1'b0;
  end

  // Loop commands from the cell control and the loops share the scheduler's port. The turn
  // passes to the other source after a refused offer, so a command held back for one cell never
  // blocks the other source.
  logic ctrl_cmd_valid;
  logic ctrl_cmd_ready;
  hoh_loop_cmd_t ctrl_cmd;
  logic cmd_turn_track_q;
  logic cmd_from_track;

  assign cmd_from_track = track_cmd_valid && (cmd_turn_track_q || !ctrl_cmd_valid);
  assign loop_cmd_valid = ctrl_cmd_valid || track_cmd_valid;
  assign loop_cmd = cmd_from_track ? track_cmd : ctrl_cmd;
  assign track_cmd_ready = cmd_from_track && loop_cmd_ready;
  assign ctrl_cmd_ready = !cmd_from_track && ctrl_cmd_valid && loop_cmd_ready;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) cmd_turn_track_q <= 1'b0;
    else if (ctrl_cmd_valid && track_cmd_valid && !loop_cmd_ready)
      cmd_turn_track_q <= !cmd_from_track;
  end

  hoh_core_control #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .ENTRIES_PER_CARRIER(ENTRIES_PER_CARRIER),
      .RECEIVER(RECEIVER)
  ) u_control (
      .clk(clk),
      .core_rst_n(core_rst_n),
      .carrier_active(carrier_active),
      .carrier_stop(carrier_stop),
      .cell_cfg(cell_cfg),
      .chest_dma_snap_data(chest_dma_snap_data),
      .chest_dma_snap_ready(chest_dma_snap_ready),
      .chest_dma_snap_valid(chest_dma_snap_valid),
      .chest_pilot_rd_data(chest_pilot_rd_data),
      .chest_pilot_rd_valid(chest_pilot_rd_valid),
      .chest_snap_cancel(chest_snap_cancel),
      .cp_result(cp_result),
      .cp_result_valid(cp_result_valid),
      .ctrl_cmd(ctrl_cmd),
      .ctrl_cmd_ready(ctrl_cmd_ready),
      .ctrl_cmd_valid(ctrl_cmd_valid),
      .ctrl_confirm_room(ctrl_confirm_room),
      .ctrl_job(ctrl_job),
      .ctrl_job_ready(ctrl_job_ready),
      .ctrl_job_valid(ctrl_job_valid),
      .entry_gen(entry_gen),
      .eq_drop(eq_drop),
      .fft_busy(fft_busy),
      .gen_search_replica_ready(gen_search_replica_ready),
      .ingress_discard_count(ingress_discard_count),
      .ingress_gap_count(ingress_gap_count),
      .ingress_overflow_count(ingress_overflow_count),
      .ingress_overrun_count(ingress_overrun_count),
      .irq_o(irq_o),
      .load_carrier(load_carrier),
      .load_entry(load_entry),
      .load_frame_frac(load_frame_frac),
      .load_frame_start(load_frame_start),
      .load_freq(load_freq),
      .load_freq_word(load_freq_word),
      .load_gen(load_gen),
      .load_ifo(load_ifo),
      .load_lock(load_lock),
      .load_ready(load_ready),
      .load_valid(load_valid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awid(m_axi_awid),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_awready(m_axi_awready),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_bid(m_axi_bid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wready(m_axi_wready),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wvalid(m_axi_wvalid),
      .meas(meas),
      .meas_valid(meas_valid),
      .post_elem_beat(post_elem_beat),
      .post_elem_valid(post_elem_valid),
      .regs_active(regs_active),
      .regs_bw(regs_bw),
      .regs_cp_prefix_bias(regs_cp_prefix_bias),
      .regs_cp_rho(regs_cp_rho),
      .regs_enable(regs_enable),
      .regs_pilot_addr(regs_pilot_addr),
      .regs_pilot_cell(regs_pilot_cell),
      .regs_pilot_rd_valid(regs_pilot_rd_valid),
      .regs_pilot_wr_data(regs_pilot_wr_data),
      .regs_pilot_wr_valid(regs_pilot_wr_valid),
      .regs_preload(regs_preload),
      .regs_shadow(regs_shadow),
      .regs_snap_cancel(regs_snap_cancel),
      .regs_snap_cell(regs_snap_cell),
      .regs_snap_request(regs_snap_request),
      .regs_soft_reset(regs_soft_reset),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arready(s_axil_arready),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_awready(s_axil_awready),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rready(s_axil_rready),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wready(s_axil_wready),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .sched_drop(sched_drop),
      .sched_drop_valid(sched_drop_valid),
      .sched_irq_drop(sched_irq_drop),
      .search_ctrl_peak_count(search_ctrl_peak_count),
      .search_ctrl_peaks(search_ctrl_peaks),
      .search_ctrl_peaks_valid(search_ctrl_peaks_valid),
      .search_half_frames_done(search_half_frames_done),
      .search_running(search_running),
      .snap_capture_carrier(snap_capture_carrier),
      .snap_capture_entry(snap_capture_entry),
      .snap_capture_gen(snap_capture_gen),
      .snap_capture_slot(snap_capture_slot),
      .snap_capture_valid(snap_capture_valid),
      .sss_busy(sss_busy),
      .timebase_bw(timebase_bw),
      .timebase_frame_wrap(timebase_frame_wrap),
      .timebase_index(timebase_index),
      .timebase_pps(timebase_pps),
      .timebase_pps_count(timebase_pps_count),
      .timebase_pps_index(timebase_pps_index),
      .timebase_pps_phase(timebase_pps_phase),
      .timebase_pps_valid(timebase_pps_valid),
      .timebase_running(timebase_running),
      .timebase_start(timebase_start),
      .timebase_tick(timebase_tick),
      .track_carrier(track_carrier),
      .track_entry(track_entry),
      .track_frame_frac(track_frame_frac),
      .track_frame_start(track_frame_start),
      .track_freq_error(track_freq_error),
      .track_freq_offset(track_freq_offset),
      .track_freq_valid(track_freq_valid),
      .track_freq_word(track_freq_word),
      .track_gen(track_gen),
      .track_lock(track_lock),
      .track_slot(track_slot),
      .track_timing_error(track_timing_error),
      .track_timing_valid(track_timing_valid),
      .track_valid(track_valid)
  );

  // outputs no unit reads
  logic unused_outputs;
  assign unused_outputs = ^{
    timebase_phase,
    timebase_frame_pos,
    ingress_sample_word,
    sched_queue_depth,
    sched_drop_count,
    sched_start_count,
    sched_fft_busy,
    sched_grid_busy,
    sched_pdp_busy,
    reader_busy,
    fft_busy_cycles,
    cp_invalid_count,
    cp_drop_count,
    cp_stale_count,
    meas_ready,
    track_stale_count,
    chest_snap_last,
    sss_busy
  };

endmodule
