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

  hoh_cycle_count u_cycle_count (
      .clk  (clk),
      .rst_n(core_rst_n),
      .now_o(now_q)
  );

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
  logic [NUM_CARRIERS-1:0][7:0] regs_backoff;

  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_shadow
    localparam int unsigned SEARCH = hoh_ctrl_pkg::SHADOW_SEARCH_CFG;

    assign regs_search_enable[carrier] = regs_shadow[carrier][SEARCH][0];
    assign regs_half_frames[carrier] = regs_shadow[carrier][SEARCH][7:4];
    assign regs_detect_threshold[carrier] =
        regs_shadow[carrier][hoh_ctrl_pkg::SHADOW_DETECT_THRESHOLD][METRIC_W-1:0];
    assign regs_backoff[carrier] = regs_shadow[carrier][hoh_ctrl_pkg::SHADOW_BACKOFF][7:0];
  end

  // carrier run state
  logic [NUM_CARRIERS-1:0] carrier_active;
  logic [NUM_CARRIERS-1:0] carrier_stop;
  logic [NUM_CARRIERS-1:0] frontend_stop;

  assign carrier_active = regs_active;

  // cell table view
  hoh_cell_cfg_t [NUM_CELLS-1:0] cell_cfg;
  logic [NUM_CELLS-1:0][GEN_W-1:0] entry_gen;

  // the scheduler's view differs only in the serving flag, which its link clears outside TRACK
  hoh_cell_state_e [NUM_CELLS-1:0] cell_state;
  logic [NUM_CELLS-1:0] cell_serving;
  logic [NUM_CELLS-1:0] sched_serving;
  hoh_cell_cfg_t [NUM_CELLS-1:0] sched_cell_cfg;

  for (genvar number = 0; number < NUM_CELLS; number++) begin : g_cell_view
    assign entry_gen[number] = cell_cfg[number].gen;
    assign cell_state[number] = cell_cfg[number].state;
    assign cell_serving[number] = cell_cfg[number].serving;
    assign sched_cell_cfg[number] = '{
            state: cell_cfg[number].state,
            gen: cell_cfg[number].gen,
            cell_id: cell_cfg[number].cell_id,
            serving: sched_serving[number],
            extended_cp: cell_cfg[number].extended_cp,
            tdd: cell_cfg[number].tdd,
            dl_subframe_mask: cell_cfg[number].dl_subframe_mask,
            ifo: cell_cfg[number].ifo
        };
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
  logic [NUM_CARRIERS-1:0][WRAPS_W-1:0] carrier_wraps_q;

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
        .frontend_stop_i           (frontend_stop[carrier]),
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

    hoh_carrier_state u_state (
        .clk                   (clk),
        .rst_n                 (core_rst_n),
        .regs_active_i         (regs_active[carrier]),
        .regs_soft_reset_i     (regs_soft_reset[carrier]),
        .timebase_running_i    (timebase_running[carrier]),
        .ingress_sample_valid_i(ingress_sample_valid[FIRST]),
        .ingress_sample_index_i(ingress_sample_index[FIRST]),
        .carrier_stop_o        (carrier_stop[carrier]),
        .frontend_stop_o       (frontend_stop[carrier]),
        .carrier_index_o       (carrier_index_q[carrier]),
        .carrier_wraps_o       (carrier_wraps_q[carrier])
    );
  end

  // scheduler, capture reads, fft, post-fft correction and replicas
  logic ctrl_job_valid;
  logic ctrl_job_ready;
  hoh_job_t ctrl_job;
  logic [QUEUE_SLOT_W-1:0] ctrl_confirm_room;
  logic chest_job_valid;
  logic chest_job_ready;
  hoh_job_t chest_job;
  logic chest_ready;
  logic sched_chest_start;
  hoh_job_t sched_chest_job;
  logic chest_grid_release_valid;
  logic [GRID_W-1:0] chest_grid_release_grid;
  hoh_sched_pkg::hoh_owner_t chest_grid_release_owner;
  logic chest_pdp_release_valid;
  logic [PDP_W-1:0] chest_pdp_release_pdp;
  hoh_sched_pkg::hoh_owner_t chest_pdp_release_owner;
  logic loop_cmd_valid;
  logic loop_cmd_ready;
  hoh_loop_cmd_t loop_cmd;
  logic [NUM_CARRIERS-1:0][hoh_sched_pkg::SPAN_W-1:0] carrier_backoff;
  logic [NUM_CARRIERS-1:0] sched_carrier_drop;
  logic sched_drop_valid;
  hoh_sched_pkg::hoh_drop_t sched_drop;
  logic sched_irq_drop;
  logic cp_pair_valid;
  hoh_cp_pair_t cp_pair;
  logic chest_fft_valid;
  hoh_fft_in_t chest_fft;
  logic post_elem_valid;
  hoh_elem_beat_t post_elem_beat;
  logic fft_busy;

  hoh_core_windows #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .ENTRIES_PER_CARRIER(ENTRIES_PER_CARRIER),
      .REPLICA_W(REPLICA_W)
  ) u_windows (
      .clk(clk),
      .core_rst_n(core_rst_n),
      .now_q(now_q),
      .regs_soft_reset(regs_soft_reset),
      .carrier_backoff(carrier_backoff),
      .sched_cell_cfg(sched_cell_cfg),
      .timebase_bw(timebase_bw),
      .carrier_index_q(carrier_index_q),
      .carrier_wraps_q(carrier_wraps_q),
      .ctrl_job_valid(ctrl_job_valid),
      .ctrl_job_ready(ctrl_job_ready),
      .ctrl_job(ctrl_job),
      .ctrl_confirm_room(ctrl_confirm_room),
      .chest_job_valid(chest_job_valid),
      .chest_job_ready(chest_job_ready),
      .chest_job(chest_job),
      .chest_ready(chest_ready),
      .sched_chest_start(sched_chest_start),
      .sched_chest_job(sched_chest_job),
      .chest_grid_release_valid(chest_grid_release_valid),
      .chest_grid_release_grid(chest_grid_release_grid),
      .chest_grid_release_owner(chest_grid_release_owner),
      .chest_pdp_release_valid(chest_pdp_release_valid),
      .chest_pdp_release_pdp(chest_pdp_release_pdp),
      .chest_pdp_release_owner(chest_pdp_release_owner),
      .loop_cmd_valid(loop_cmd_valid),
      .loop_cmd_ready(loop_cmd_ready),
      .loop_cmd(loop_cmd),
      .sched_drop_valid(sched_drop_valid),
      .sched_drop(sched_drop),
      .sched_irq_drop(sched_irq_drop),
      .capture_rd_en(capture_rd_en),
      .capture_rd_addr(capture_rd_addr),
      .capture_rd_data(capture_rd_data),
      .capture_rd_valid(capture_rd_valid),
      .cp_pair_valid(cp_pair_valid),
      .cp_pair(cp_pair),
      .chest_fft_valid(chest_fft_valid),
      .chest_fft(chest_fft),
      .post_elem_valid(post_elem_valid),
      .post_elem_beat(post_elem_beat),
      .fft_busy(fft_busy),
      .search_replica_rd_en(search_replica_rd_en),
      .search_replica_rd_addr(search_replica_rd_addr),
      .gen_search_replica(gen_search_replica),
      .gen_search_replica_ready(gen_search_replica_ready)
  );

  // cell control side of the measurement units
  logic cp_result_valid;
  hoh_cp_result_t cp_result;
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
  hoh_meas_t meas;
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
  logic track_earlier_set;
  logic ctrl_cmd_valid;
  logic ctrl_cmd_ready;
  hoh_loop_cmd_t ctrl_cmd;
  logic track_cmd_valid;
  logic track_cmd_ready;
  hoh_loop_cmd_t track_cmd;

  // registers and snapshot dma
  logic regs_pilot_wr_valid;
  logic regs_pilot_rd_valid;
  logic [$clog2(NUM_CELLS)-1:0] regs_pilot_cell;
  logic [hoh_chan_pkg::PILOT_ADDR_W-1:0] regs_pilot_addr;
  logic [31:0] regs_pilot_wr_data;
  logic chest_pilot_rd_valid;
  logic [31:0] chest_pilot_rd_data;
  logic regs_snap_request;
  logic [$clog2(NUM_CELLS)-1:0] regs_snap_cell;
  logic regs_snap_cancel;
  logic snap_capture_valid;
  logic [CARRIER_W-1:0] snap_capture_carrier;
  logic [ENTRY_W-1:0] snap_capture_entry;
  logic [GEN_W-1:0] snap_capture_gen;
  logic [SLOT_W-1:0] snap_capture_slot;
  logic chest_dma_snap_valid;
  logic chest_dma_snap_ready;
  logic [AXI_DATA_W-1:0] chest_dma_snap_data;
  logic chest_snap_last;
  logic chest_snap_cancel;
  logic sss_busy;
  logic eq_drop;
  logic record_sinr_valid;
  logic signed [DB_W-1:0] record_sinr;
  logic [INDEX_W-1:0] record_sinr_index;

  // cp correlator, tracking loops, channel estimator and equalizer
  hoh_core_measure #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .ENTRIES_PER_CARRIER(ENTRIES_PER_CARRIER),
      .RECEIVER(RECEIVER)
  ) u_measure (
      .clk(clk),
      .core_rst_n(core_rst_n),
      .carrier_stop(carrier_stop),
      .cell_cfg(cell_cfg),
      .entry_gen(entry_gen),
      .timebase_bw(timebase_bw),
      .timebase_index(timebase_index),
      .timebase_tick(timebase_tick),
      .regs_shadow(regs_shadow),
      .regs_cp_rho(regs_cp_rho),
      .regs_cp_prefix_bias(regs_cp_prefix_bias),
      .cp_pair_valid(cp_pair_valid),
      .cp_pair(cp_pair),
      .post_elem_valid(post_elem_valid),
      .post_elem_beat(post_elem_beat),
      .cp_result_valid(cp_result_valid),
      .cp_result(cp_result),
      .load_valid(load_valid),
      .load_ready(load_ready),
      .load_carrier(load_carrier),
      .load_entry(load_entry),
      .load_gen(load_gen),
      .load_frame_start(load_frame_start),
      .load_frame_frac(load_frame_frac),
      .load_freq(load_freq),
      .load_ifo(load_ifo),
      .load_freq_word(load_freq_word),
      .load_lock(load_lock),
      .meas_valid(meas_valid),
      .meas(meas),
      .track_valid(track_valid),
      .track_carrier(track_carrier),
      .track_entry(track_entry),
      .track_gen(track_gen),
      .track_slot(track_slot),
      .track_frame_start(track_frame_start),
      .track_frame_frac(track_frame_frac),
      .track_freq_offset(track_freq_offset),
      .track_freq_word(track_freq_word),
      .track_lock(track_lock),
      .track_timing_valid(track_timing_valid),
      .track_freq_valid(track_freq_valid),
      .track_timing_error(track_timing_error),
      .track_freq_error(track_freq_error),
      .track_earlier_set(track_earlier_set),
      .record_sinr_valid(record_sinr_valid),
      .record_sinr(record_sinr),
      .record_sinr_index(record_sinr_index),
      .track_cmd_valid(track_cmd_valid),
      .track_cmd_ready(track_cmd_ready),
      .track_cmd(track_cmd),
      .regs_pilot_wr_valid(regs_pilot_wr_valid),
      .regs_pilot_rd_valid(regs_pilot_rd_valid),
      .regs_pilot_cell(regs_pilot_cell),
      .regs_pilot_addr(regs_pilot_addr),
      .regs_pilot_wr_data(regs_pilot_wr_data),
      .chest_pilot_rd_valid(chest_pilot_rd_valid),
      .chest_pilot_rd_data(chest_pilot_rd_data),
      .regs_snap_request(regs_snap_request),
      .regs_snap_cell(regs_snap_cell),
      .regs_snap_cancel(regs_snap_cancel),
      .snap_capture_valid(snap_capture_valid),
      .snap_capture_carrier(snap_capture_carrier),
      .snap_capture_entry(snap_capture_entry),
      .snap_capture_gen(snap_capture_gen),
      .snap_capture_slot(snap_capture_slot),
      .chest_dma_snap_valid(chest_dma_snap_valid),
      .chest_dma_snap_ready(chest_dma_snap_ready),
      .chest_dma_snap_data(chest_dma_snap_data),
      .chest_snap_last(chest_snap_last),
      .chest_snap_cancel(chest_snap_cancel),
      .sched_drop_valid(sched_drop_valid),
      .sched_drop(sched_drop),
      .chest_job_valid(chest_job_valid),
      .chest_job_ready(chest_job_ready),
      .chest_job(chest_job),
      .sched_chest_start(sched_chest_start),
      .sched_chest_job(sched_chest_job),
      .chest_ready(chest_ready),
      .chest_grid_release_valid(chest_grid_release_valid),
      .chest_grid_release_grid(chest_grid_release_grid),
      .chest_grid_release_owner(chest_grid_release_owner),
      .chest_pdp_release_valid(chest_pdp_release_valid),
      .chest_pdp_release_pdp(chest_pdp_release_pdp),
      .chest_pdp_release_owner(chest_pdp_release_owner),
      .chest_fft_valid(chest_fft_valid),
      .chest_fft(chest_fft),
      .m_axis_eq_tvalid(m_axis_eq_tvalid),
      .m_axis_eq_tready(m_axis_eq_tready),
      .m_axis_eq_tdata(m_axis_eq_tdata),
      .m_axis_eq_tuser(m_axis_eq_tuser),
      .m_axis_eq_tlast(m_axis_eq_tlast),
      .eq_drop(eq_drop)
  );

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
      .record_sinr_valid(record_sinr_valid),
      .record_sinr(record_sinr),
      .record_sinr_index(record_sinr_index),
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
      .sched_carrier_drop(sched_carrier_drop),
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
      .track_earlier_set(track_earlier_set),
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

  // scheduler's backoff, cell view, drops by carrier and loop commands
  hoh_scheduler_link #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ENTRIES (ENTRIES_PER_CARRIER)
  ) u_scheduler_link (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .timebase_bw_i       (timebase_bw),
      .regs_backoff_i      (regs_backoff),
      .cell_state_i        (cell_state),
      .cell_serving_i      (cell_serving),
      .carrier_backoff_o   (carrier_backoff),
      .sched_serving_o     (sched_serving),
      .sched_drop_valid_i  (sched_drop_valid),
      .sched_drop_carrier_i(sched_drop.carrier),
      .sched_carrier_drop_o(sched_carrier_drop),
      .ctrl_cmd_valid_i    (ctrl_cmd_valid),
      .ctrl_cmd_ready_o    (ctrl_cmd_ready),
      .ctrl_cmd_i          (ctrl_cmd),
      .track_cmd_valid_i   (track_cmd_valid),
      .track_cmd_ready_o   (track_cmd_ready),
      .track_cmd_i         (track_cmd),
      .loop_cmd_valid_o    (loop_cmd_valid),
      .loop_cmd_ready_i    (loop_cmd_ready),
      .loop_cmd_o          (loop_cmd)
  );

  // outputs no unit reads
  logic unused_outputs;
  assign unused_outputs = ^{
    timebase_phase,
    timebase_frame_pos,
    ingress_sample_word,
    chest_snap_last,
    sss_busy
  };

endmodule
