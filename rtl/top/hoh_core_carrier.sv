module hoh_core_carrier
  import hoh_pkg::*;
#(
    parameter int unsigned REPLICA_W = 10,
    localparam int unsigned TICK_PHASE_W = 8,
    localparam int unsigned FRAME_POS_W = 19,
    localparam int unsigned COUNT_W = 32,
    localparam int unsigned ROOTS = 3,
    localparam int unsigned TAP_W = 7,
    localparam int unsigned HALF_FRAMES_W = 4,
    localparam int unsigned PEAK_COUNT_W = $clog2(PEAK_LIST_LEN + 1)
) (
    input logic clk,
    input logic rst_n,

    // carrier control
    input logic                  soft_reset_i,
    input logic                  enable_i,
    input hoh_bw_e               bw_i,
    input logic    [INDEX_W-1:0] index_preload_i,
    input logic                  pps_sync_i,
    input logic                  frontend_stop_i,

    // sample ports
    input  logic [NUM_ANTENNAS-1:0]       s_axis_tvalid_i,
    output logic [NUM_ANTENNAS-1:0]       s_axis_tready_o,
    input  logic [NUM_ANTENNAS-1:0][31:0] s_axis_tdata_i,
    input  logic [NUM_ANTENNAS-1:0]       s_axis_tuser_i,

    // time base
    output logic                                         timebase_start_o,
    output logic                                         timebase_running_o,
    output logic                                         timebase_tick_o,
    output logic    [     INDEX_W-1:0]                   timebase_index_o,
    output logic    [TICK_PHASE_W-1:0]                   timebase_phase_o,
    output logic    [ FRAME_POS_W-1:0]                   timebase_frame_pos_o,
    output logic                                         timebase_frame_wrap_o,
    output hoh_bw_e                                      timebase_bw_o,
    output logic                                         timebase_pps_o,
    output logic    [             1:0]                   timebase_pps_valid_o,
    output logic    [             1:0][     INDEX_W-1:0] timebase_pps_index_o,
    output logic    [             1:0][TICK_PHASE_W-1:0] timebase_pps_phase_o,
    output logic    [     COUNT_W-1:0]                   timebase_pps_count_o,

    // published samples and stream counters
    output logic              [NUM_ANTENNAS-1:0]              ingress_sample_valid_o,
    output logic              [NUM_ANTENNAS-1:0][INDEX_W-1:0] ingress_sample_index_o,
    output hoh_capture_word_t [NUM_ANTENNAS-1:0]              ingress_sample_word_o,
    output logic              [NUM_ANTENNAS-1:0][COUNT_W-1:0] ingress_gap_count_o,
    output logic              [NUM_ANTENNAS-1:0][COUNT_W-1:0] ingress_overrun_count_o,
    output logic              [NUM_ANTENNAS-1:0][COUNT_W-1:0] ingress_overflow_count_o,
    output logic              [NUM_ANTENNAS-1:0][COUNT_W-1:0] ingress_discard_count_o,

    // capture read ports, two lanes per stream
    input  logic              [NUM_ANTENNAS-1:0][1:0]                     capture_rd_en_i,
    input  logic              [NUM_ANTENNAS-1:0][1:0][CAPTURE_ADDR_W-1:0] capture_rd_addr_i,
    output hoh_capture_word_t [NUM_ANTENNAS-1:0][1:0]                     capture_rd_data_o,
    output logic              [NUM_ANTENNAS-1:0][1:0]                     capture_rd_valid_o,

    // search
    input  logic                                           search_enable_i,
    input  logic      [HALF_FRAMES_W-1:0]                  search_half_frames_i,
    input  logic      [     METRIC_W-1:0]                  search_threshold_i,
    input  logic                                           gen_search_replica_ready_i,
    output logic                                           search_replica_rd_en_o,
    output logic      [        TAP_W-1:0]                  search_replica_rd_addr_o,
    input  logic      [        ROOTS-1:0][2*REPLICA_W-1:0] gen_search_replica_i,
    output logic                                           search_running_o,
    output logic      [HALF_FRAMES_W-1:0]                  search_half_frames_o,
    output logic                                           search_ctrl_peaks_valid_o,
    output hoh_peak_t [PEAK_LIST_LEN-1:0]                  search_ctrl_peaks_o,
    output logic      [ PEAK_COUNT_W-1:0]                  search_ctrl_peak_count_o
);

  logic [NUM_ANTENNAS-1:0] ingress_beat;
  logic stopped;

  // antenna 1 beats never set the tick phase
  logic unused_beat;
  assign unused_beat = ingress_beat[1];

  // the decimators and the searcher restart with every carrier start
  assign stopped = frontend_stop_i;

  hoh_timebase u_timebase (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .soft_reset_i           (soft_reset_i),
      .enable_i               (enable_i),
      .bw_i                   (bw_i),
      .index_preload_i        (index_preload_i),
      .ingress_timebase_beat_i(ingress_beat[0]),
      .pps_sync_i             (pps_sync_i),
      .timebase_start_o       (timebase_start_o),
      .timebase_running_o     (timebase_running_o),
      .timebase_tick_o        (timebase_tick_o),
      .timebase_index_o       (timebase_index_o),
      .timebase_phase_o       (timebase_phase_o),
      .timebase_frame_pos_o   (timebase_frame_pos_o),
      .timebase_frame_wrap_o  (timebase_frame_wrap_o),
      .timebase_bw_o          (timebase_bw_o),
      .timebase_pps_o         (timebase_pps_o),
      .timebase_pps_valid_o   (timebase_pps_valid_o),
      .timebase_pps_index_o   (timebase_pps_index_o),
      .timebase_pps_phase_o   (timebase_pps_phase_o),
      .timebase_pps_count_o   (timebase_pps_count_o)
  );

  // streams of the carrier
  logic              [NUM_ANTENNAS-1:0]              decim_valid;
  logic              [NUM_ANTENNAS-1:0][INDEX_W-1:0] decim_index;
  hoh_capture_word_t [NUM_ANTENNAS-1:0]              decim_word;

  for (genvar antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin : g_stream
    logic              [               1:0] rd_en;
    logic              [CAPTURE_ADDR_W-1:0] rd_addr  [2];
    hoh_capture_word_t                      rd_data  [2];
    logic              [               1:0] rd_valid;

    hoh_ingress u_ingress (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .soft_reset_i            (soft_reset_i),
        .enable_i                (enable_i),
        .s_axis_tvalid_i         (s_axis_tvalid_i[antenna]),
        .s_axis_tready_o         (s_axis_tready_o[antenna]),
        .s_axis_tdata_i          (s_axis_tdata_i[antenna]),
        .s_axis_tuser_i          (s_axis_tuser_i[antenna]),
        .timebase_start_i        (timebase_start_o),
        .timebase_running_i      (timebase_running_o),
        .timebase_tick_i         (timebase_tick_o),
        .timebase_index_i        (timebase_index_o),
        .ingress_beat_o          (ingress_beat[antenna]),
        .ingress_sample_valid_o  (ingress_sample_valid_o[antenna]),
        .ingress_sample_index_o  (ingress_sample_index_o[antenna]),
        .ingress_sample_word_o   (ingress_sample_word_o[antenna]),
        .ingress_gap_count_o     (ingress_gap_count_o[antenna]),
        .ingress_overrun_count_o (ingress_overrun_count_o[antenna]),
        .ingress_overflow_count_o(ingress_overflow_count_o[antenna]),
        .ingress_discard_count_o (ingress_discard_count_o[antenna])
    );

    // packed lanes to the store's unpacked ports
    assign rd_en = capture_rd_en_i[antenna];
    for (genvar lane = 0; lane < 2; lane++) begin : g_lane
      assign rd_addr[lane] = capture_rd_addr_i[antenna][lane];
      assign capture_rd_data_o[antenna][lane] = rd_data[lane];
    end
    assign capture_rd_valid_o[antenna] = rd_valid;

    hoh_capture_ram u_capture (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .stop_i                (stopped),
        .ingress_sample_valid_i(ingress_sample_valid_o[antenna]),
        .ingress_sample_index_i(ingress_sample_index_o[antenna][CAPTURE_ADDR_W-1:0]),
        .ingress_sample_word_i (ingress_sample_word_o[antenna]),
        .rd_en_i               (rd_en),
        .rd_addr_i             (rd_addr),
        .rd_data_o             (rd_data),
        .rd_valid_o            (rd_valid)
    );

    hoh_search_decim u_decim (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .soft_reset_i          (stopped),
        .bw_i                  (timebase_bw_o),
        .ingress_sample_valid_i(ingress_sample_valid_o[antenna]),
        .ingress_sample_index_i(ingress_sample_index_o[antenna]),
        .ingress_sample_word_i (ingress_sample_word_o[antenna]),
        .decim_sample_valid_o  (decim_valid[antenna]),
        .decim_sample_index_o  (decim_index[antenna]),
        .decim_sample_word_o   (decim_word[antenna])
    );
  end

  hoh_pss_search #(
      .REPLICA_W(REPLICA_W)
  ) u_search (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .soft_reset_i              (stopped),
      .search_enable_i           (search_enable_i),
      .bw_i                      (timebase_bw_o),
      .half_frames_i             (search_half_frames_i),
      .threshold_i               (search_threshold_i),
      .gen_search_replica_ready_i(gen_search_replica_ready_i),
      .decim_sample_valid_i      (decim_valid),
      .decim_sample_index_i      (decim_index),
      .decim_sample_word_i       (decim_word),
      .search_replica_rd_en_o    (search_replica_rd_en_o),
      .search_replica_rd_addr_o  (search_replica_rd_addr_o),
      .gen_search_replica_i      (gen_search_replica_i),
      .search_running_o          (search_running_o),
      .search_half_frames_o      (search_half_frames_o),
      .search_ctrl_peaks_valid_o (search_ctrl_peaks_valid_o),
      .search_ctrl_peaks_o       (search_ctrl_peaks_o),
      .search_ctrl_peak_count_o  (search_ctrl_peak_count_o)
  );

endmodule
