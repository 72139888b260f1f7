module hoh_core_windows
  import hoh_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = NUM_CARRIERS_MAX,
    parameter int unsigned ENTRIES_PER_CARRIER = ENTRIES_PER_CARRIER_MAX,
    parameter int unsigned REPLICA_W = 10,
    localparam int unsigned NUM_STREAMS = NUM_ANTENNAS * NUM_CARRIERS,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * ENTRIES_PER_CARRIER,
    localparam int unsigned ROOTS = 3,
    localparam int unsigned REPLICA_TAP_W = 7
) (
    input logic clk,
    input logic core_rst_n,
    input logic [CYCLE_W-1:0] now_q,

    input logic [NUM_CARRIERS-1:0] regs_soft_reset,
    input logic [NUM_CARRIERS-1:0][hoh_sched_pkg::SPAN_W-1:0] carrier_backoff,
    input hoh_cell_cfg_t [NUM_CELLS-1:0] sched_cell_cfg,
    input hoh_bw_e [NUM_CARRIERS-1:0] timebase_bw,
    input logic [NUM_CARRIERS-1:0][INDEX_W-1:0] carrier_index_q,
    input logic [NUM_CARRIERS-1:0][WRAPS_W-1:0] carrier_wraps_q,

    // job sources
    input logic ctrl_job_valid,
    output logic ctrl_job_ready,
    input hoh_job_t ctrl_job,
    output logic [QUEUE_SLOT_W-1:0] ctrl_confirm_room,
    input logic chest_job_valid,
    output logic chest_job_ready,
    input hoh_job_t chest_job,
    input logic chest_ready,

    // job starts, releases, loop commands and drops
    output logic sched_chest_start,
    output hoh_job_t sched_chest_job,
    input logic chest_grid_release_valid,
    input logic [GRID_W-1:0] chest_grid_release_grid,
    input hoh_sched_pkg::hoh_owner_t chest_grid_release_owner,
    input logic chest_pdp_release_valid,
    input logic [PDP_W-1:0] chest_pdp_release_pdp,
    input hoh_sched_pkg::hoh_owner_t chest_pdp_release_owner,
    input logic loop_cmd_valid,
    output logic loop_cmd_ready,
    input hoh_loop_cmd_t loop_cmd,
    output logic sched_drop_valid,
    output hoh_sched_pkg::hoh_drop_t sched_drop,
    output logic sched_irq_drop,

    // capture reads and what they feed
    output logic [NUM_STREAMS-1:0][1:0] capture_rd_en,
    output logic [NUM_STREAMS-1:0][1:0][CAPTURE_ADDR_W-1:0] capture_rd_addr,
    input hoh_capture_word_t [NUM_STREAMS-1:0][1:0] capture_rd_data,
    input logic [NUM_STREAMS-1:0][1:0] capture_rd_valid,
    output logic cp_pair_valid,
    output hoh_cp_pair_t cp_pair,

    // transforms of the estimator, elements out and the search replicas
    input logic chest_fft_valid,
    input hoh_fft_in_t chest_fft,
    output logic post_elem_valid,
    output hoh_elem_beat_t post_elem_beat,
    output logic fft_busy,
    input logic [NUM_CARRIERS-1:0] search_replica_rd_en,
    input logic [NUM_CARRIERS-1:0][REPLICA_TAP_W-1:0] search_replica_rd_addr,
    output logic [NUM_CARRIERS-1:0][ROOTS-1:0][2*REPLICA_W-1:0] gen_search_replica,
    output logic gen_search_replica_ready
);

  localparam int unsigned FFT_SOURCES = 3;
  localparam int unsigned FFT_FROM_READER = 0;
  localparam int unsigned FFT_FROM_CHEST = 1;
  localparam int unsigned FFT_FROM_PSSGEN = 2;


  logic pssgen_job_valid;
  logic pssgen_job_ready;
  hoh_job_t pssgen_job;
  logic sched_pssgen_start;
  hoh_job_t sched_pssgen_job;
  logic sched_reader_start;
  hoh_job_t sched_reader_job;
  hoh_sched_pkg::hoh_rot_params_t sched_reader_params;
  logic [QUEUE_SLOT_W:0] sched_queue_depth;
  logic [NUM_CARRIERS-1:0][CYCLE_W-1:0] sched_drop_count;
  logic [7:0][CYCLE_W-1:0] sched_start_count;
  logic sched_fft_busy;
  logic [NUM_GRIDS-1:0] sched_grid_busy;
  logic [NUM_PDP-1:0] sched_pdp_busy;
  logic reader_busy;
  logic [FFT_SOURCES-1:0] fft_src_valid;
  hoh_fft_in_t [FFT_SOURCES-1:0] fft_src_beat;

  assign fft_src_valid[FFT_FROM_CHEST] = chest_fft_valid;
  assign fft_src_beat[FFT_FROM_CHEST]  = chest_fft;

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
      .cell_cfg_i                (sched_cell_cfg),
      .carrier_bw_i              (timebase_bw),
      .carrier_backoff_i         (carrier_backoff),
      .carrier_index_i           (carrier_index_q),
      .carrier_wraps_i           (carrier_wraps_q),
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

  // capture reads and rotation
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


  hoh_post_fft u_post (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .fft_post_valid_i (fft_out_valid),
      .fft_post_beat_i  (fft_out),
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

  // outputs no unit reads
  logic unused_outputs;
  assign unused_outputs = ^{
    sched_queue_depth,
    sched_drop_count,
    sched_start_count,
    sched_fft_busy,
    sched_grid_busy,
    sched_pdp_busy,
    reader_busy,
    fft_busy_cycles
  };

endmodule
