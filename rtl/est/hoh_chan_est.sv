module hoh_chan_est
  import hoh_pkg::*;
  import hoh_sched_pkg::hoh_owner_t;
  import hoh_sched_pkg::hoh_drop_t;
  import hoh_chan_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 2,
    parameter int unsigned NUM_ENTRIES = 8,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES,
    localparam int unsigned CELL_IDX_W = $clog2(NUM_CELLS)
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CARRIERS-1:0] soft_reset_i,

    // cell_index table and carrier configuration
    input hoh_cell_cfg_t [   NUM_CELLS-1:0]              cell_cfg_i,
    input logic          [NUM_CARRIERS-1:0][INDEX_W-1:0] carrier_index_i,
    input logic          [NUM_CARRIERS-1:0]              carrier_tick_i,
    input logic          [NUM_CARRIERS-1:0][       15:0] carrier_firstpath_cfg_i,
    input logic          [NUM_CARRIERS-1:0][        7:0] carrier_noise_cfg_i,

    // elements from the post-fft unit
    input logic           post_elem_valid_i,
    input hoh_elem_beat_t post_elem_beat_i,

    // pilot tables and snapshot requests from the register block
    input  logic                    regs_pilot_wr_valid_i,
    input  logic                    regs_pilot_rd_valid_i,
    input  logic [  CELL_IDX_W-1:0] regs_pilot_cell_i,
    input  logic [PILOT_ADDR_W-1:0] regs_pilot_addr_i,
    input  logic [            31:0] regs_pilot_wr_data_i,
    output logic                    regs_pilot_rd_valid_o,
    output logic [            31:0] regs_pilot_rd_data_o,
    input  logic                    regs_snap_request_i,
    input  logic [  CELL_IDX_W-1:0] regs_snap_cell_i,
    input  logic                    regs_snap_cancel_i,

    // scheduler
    input  logic                    sched_drop_valid_i,
    input  hoh_drop_t               sched_drop_i,
    output logic                    chest_job_valid_o,
    input  logic                    chest_job_ready_i,
    output hoh_job_t                chest_job_o,
    input  logic                    sched_chest_start_i,
    input  hoh_job_t                sched_chest_job_i,
    output logic                    chest_ready_o,
    output logic                    chest_grid_release_valid_o,
    output logic       [GRID_W-1:0] chest_grid_release_grid_o,
    output hoh_owner_t              chest_grid_release_owner_o,
    output logic                    chest_pdp_release_valid_o,
    output logic       [ PDP_W-1:0] chest_pdp_release_pdp_o,
    output hoh_owner_t              chest_pdp_release_owner_o,

    // fft input
    output logic        chest_fft_valid_o,
    output hoh_fft_in_t chest_fft_o,

    // measurements to the loops and the cell_index control
    output logic      chest_meas_valid_o,
    output hoh_meas_t chest_meas_o,

    // least-squares pilots, for the receiver's equalizer
    output logic         chest_ls_valid_o,
    output hoh_chan_ls_t chest_ls_o,

    // snapshot capture to the record assembler
    output logic                 chest_snap_capture_valid_o,
    output logic [CARRIER_W-1:0] chest_snap_capture_carrier_o,
    output logic [  ENTRY_W-1:0] chest_snap_capture_entry_o,
    output logic [    GEN_W-1:0] chest_snap_capture_gen_o,
    output logic [   SLOT_W-1:0] chest_snap_capture_slot_o,

    // snapshot words to the report dma
    output logic        chest_snap_valid_o,
    input  logic        chest_snap_ready_i,
    output logic [63:0] chest_snap_data_o,
    output logic        chest_snap_last_o,
    output logic        chest_snap_cancel_o
);

  // cycle count, the scheduler's time base
  logic [CYCLE_W-1:0] now_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now_q <= '0;
    else now_q <= now_q + 1'b1;
  end

  hoh_chan_thresholds_t [NUM_CARRIERS-1:0] thresholds;

  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      thresholds[carrier].peak_fraction   = carrier_firstpath_cfg_i[carrier][7:0];
      thresholds[carrier].noise_multiple  = carrier_firstpath_cfg_i[carrier][15:8];
      thresholds[carrier].spread_multiple = carrier_noise_cfg_i[carrier];
    end
  end

  // ls estimates
  logic                         ls_valid;
  hoh_chan_ls_t                 ls;
  logic         [NUM_CELLS-1:0] ls_table_read;

  hoh_chan_ls #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ENTRIES (NUM_ENTRIES)
  ) u_ls (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cell_cfg_i           (cell_cfg_i),
      .post_elem_valid_i    (post_elem_valid_i),
      .post_elem_beat_i     (post_elem_beat_i),
      .regs_pilot_wr_valid_i(regs_pilot_wr_valid_i),
      .regs_pilot_rd_valid_i(regs_pilot_rd_valid_i),
      .regs_pilot_cell_i    (regs_pilot_cell_i),
      .regs_pilot_addr_i    (regs_pilot_addr_i),
      .regs_pilot_wr_data_i (regs_pilot_wr_data_i),
      .regs_pilot_rd_valid_o(regs_pilot_rd_valid_o),
      .regs_pilot_rd_data_o (regs_pilot_rd_data_o),
      .ls_valid_o           (ls_valid),
      .ls_o                 (ls),
      .ls_table_read_o      (ls_table_read)
  );

  assign chest_ls_valid_o = ls_valid;
  assign chest_ls_o = ls;

  // previous-symbol store and frequency statistic
  logic              [1:0] item_valid;
  hoh_chan_item_t          item;
  logic                    summary_valid;
  hoh_chan_summary_t       summary;
  logic                    store_overflow;

  hoh_chan_store #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ENTRIES (NUM_ENTRIES)
  ) u_store (
      .clk                  (clk),
      .rst_n                (rst_n),
      .soft_reset_i         (soft_reset_i),
      .cell_cfg_i           (cell_cfg_i),
      .ls_valid_i           (ls_valid),
      .ls_i                 (ls),
      .sched_drop_valid_i   (sched_drop_valid_i),
      .sched_drop_i         (sched_drop_i),
      .store_item_valid_o   (item_valid),
      .store_item_o         (item),
      .store_summary_valid_o(summary_valid),
      .store_summary_o      (summary),
      .store_overflow_o     (store_overflow)
  );

  // staging grids, cir jobs and the staging reader
  logic                  grid_cir_valid;
  logic      [PDP_W-1:0] grid_cir_pdp;
  logic      [      1:0] grid_cir_index;
  hoh_xexp_t             grid_cir_exponent;
  logic                  grid_overflow;

  hoh_chan_grid #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ENTRIES (NUM_ENTRIES)
  ) u_grid (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .soft_reset_i              (soft_reset_i),
      .cell_cfg_i                (cell_cfg_i),
      .carrier_index_i           (carrier_index_i),
      .carrier_tick_i            (carrier_tick_i),
      .now_i                     (now_q),
      .store_item_valid_i        (item_valid),
      .store_item_i              (item),
      .store_summary_valid_i     (summary_valid),
      .store_summary_i           (summary),
      .chest_job_valid_o         (chest_job_valid_o),
      .chest_job_ready_i         (chest_job_ready_i),
      .chest_job_o               (chest_job_o),
      .sched_chest_start_i       (sched_chest_start_i),
      .sched_chest_job_i         (sched_chest_job_i),
      .chest_ready_o             (chest_ready_o),
      .chest_fft_valid_o         (chest_fft_valid_o),
      .chest_fft_o               (chest_fft_o),
      .grid_cir_valid_o          (grid_cir_valid),
      .grid_cir_pdp_o            (grid_cir_pdp),
      .grid_cir_index_o          (grid_cir_index),
      .grid_cir_exponent_o       (grid_cir_exponent),
      .chest_grid_release_valid_o(chest_grid_release_valid_o),
      .chest_grid_release_grid_o (chest_grid_release_grid_o),
      .chest_grid_release_owner_o(chest_grid_release_owner_o),
      .grid_overflow_o           (grid_overflow)
  );

  // power delay profiles
  logic                                                 pdp_clear_valid;
  logic               [      PDP_W-1:0]                 pdp_clear_pdp;
  logic                                                 pdp_done_valid;
  hoh_chan_cir_done_t                                   pdp_done;
  logic                                                 path_read_valid;
  logic               [      PDP_W-1:0]                 path_read_pdp;
  logic               [BANK_ADDR_W-1:0]                 path_read_address;
  logic               [            1:0][PDP_WORD_W-1:0] pdp_read_data;
  hoh_xexp_t          [    NUM_PDP-1:0]                 pdp_exponent;
  logic               [    NUM_PDP-1:0][           2:0] pdp_count;

  hoh_chan_pdp #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ENTRIES (NUM_ENTRIES)
  ) u_pdp (
      .clk                (clk),
      .rst_n              (rst_n),
      .soft_reset_i       (soft_reset_i),
      .cell_cfg_i         (cell_cfg_i),
      .post_elem_valid_i  (post_elem_valid_i),
      .post_elem_beat_i   (post_elem_beat_i),
      .grid_cir_valid_i   (grid_cir_valid),
      .grid_cir_pdp_i     (grid_cir_pdp),
      .grid_cir_index_i   (grid_cir_index),
      .grid_cir_exponent_i(grid_cir_exponent),
      .pdp_clear_valid_i  (pdp_clear_valid),
      .pdp_clear_pdp_i    (pdp_clear_pdp),
      .pdp_clear_owner_i  (chest_pdp_release_owner_o),
      .pdp_done_valid_o   (pdp_done_valid),
      .pdp_done_o         (pdp_done),
      .path_read_valid_i  (path_read_valid),
      .path_read_pdp_i    (path_read_pdp),
      .path_read_address_i(path_read_address),
      .pdp_read_data_o    (pdp_read_data),
      .pdp_exponent_o     (pdp_exponent),
      .pdp_count_o        (pdp_count)
  );

  // cell_index and slot bookkeeping
  logic           slot_valid;
  logic           slot_ready;
  hoh_chan_slot_t slot;
  logic           slot_overflow;
  logic           slot_overwrite;

  hoh_chan_slot #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ENTRIES (NUM_ENTRIES)
  ) u_slot (
      .clk                  (clk),
      .rst_n                (rst_n),
      .soft_reset_i         (soft_reset_i),
      .cell_cfg_i           (cell_cfg_i),
      .store_summary_valid_i(summary_valid),
      .store_summary_i      (summary),
      .pdp_done_valid_i     (pdp_done_valid),
      .pdp_done_i           (pdp_done),
      .sched_drop_valid_i   (sched_drop_valid_i),
      .sched_drop_i         (sched_drop_i),
      .slot_valid_o         (slot_valid),
      .slot_ready_i         (slot_ready),
      .slot_o               (slot),
      .slot_overflow_o      (slot_overflow),
      .slot_overwrite_o     (slot_overwrite)
  );

  // first path, delay spread, levels and angle
  logic                  unused_first_valid;
  logic                  unused_first_found;
  logic signed [TAP_W:0] path_first_tap;

  hoh_chan_path #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ENTRIES (NUM_ENTRIES)
  ) u_path (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .soft_reset_i             (soft_reset_i),
      .cell_cfg_i               (cell_cfg_i),
      .carrier_thresholds_i     (thresholds),
      .slot_valid_i             (slot_valid),
      .slot_ready_o             (slot_ready),
      .slot_i                   (slot),
      .path_read_valid_o        (path_read_valid),
      .path_read_pdp_o          (path_read_pdp),
      .path_read_address_o      (path_read_address),
      .pdp_read_data_i          (pdp_read_data),
      .pdp_exponent_i           (pdp_exponent),
      .pdp_clear_valid_o        (pdp_clear_valid),
      .pdp_clear_pdp_o          (pdp_clear_pdp),
      .chest_pdp_release_valid_o(chest_pdp_release_valid_o),
      .chest_pdp_release_pdp_o  (chest_pdp_release_pdp_o),
      .chest_pdp_release_owner_o(chest_pdp_release_owner_o),
      .chest_meas_valid_o       (chest_meas_valid_o),
      .chest_meas_o             (chest_meas_o),
      .path_first_valid_o       (unused_first_valid),
      .path_first_found_o       (unused_first_found),
      .path_first_tap_o         (path_first_tap)
  );

  // snapshot
  hoh_chan_snap #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ENTRIES (NUM_ENTRIES)
  ) u_snap (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .soft_reset_i                (soft_reset_i),
      .cell_cfg_i                  (cell_cfg_i),
      .regs_snap_request_i         (regs_snap_request_i),
      .regs_snap_cell_i            (regs_snap_cell_i),
      .regs_snap_cancel_i          (regs_snap_cancel_i),
      .post_elem_valid_i           (post_elem_valid_i),
      .post_elem_beat_i            (post_elem_beat_i),
      .grid_cir_valid_i            (grid_cir_valid),
      .grid_cir_pdp_i              (grid_cir_pdp),
      .grid_cir_index_i            (grid_cir_index),
      .grid_cir_exponent_i         (grid_cir_exponent),
      .chest_meas_valid_i          (chest_meas_valid_o),
      .chest_meas_i                (chest_meas_o),
      .path_first_tap_i            (path_first_tap),
      .chest_snap_capture_valid_o  (chest_snap_capture_valid_o),
      .chest_snap_capture_carrier_o(chest_snap_capture_carrier_o),
      .chest_snap_capture_entry_o  (chest_snap_capture_entry_o),
      .chest_snap_capture_gen_o    (chest_snap_capture_gen_o),
      .chest_snap_capture_slot_o   (chest_snap_capture_slot_o),
      .chest_snap_valid_o          (chest_snap_valid_o),
      .chest_snap_ready_i          (chest_snap_ready_i),
      .chest_snap_data_o           (chest_snap_data_o),
      .chest_snap_last_o           (chest_snap_last_o),
      .chest_snap_cancel_o         (chest_snap_cancel_o)
  );

endmodule
