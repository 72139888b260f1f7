module hoh_measure_link
  import hoh_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = NUM_CARRIERS_MAX,
    parameter int unsigned NUM_ENTRIES = ENTRIES_PER_CARRIER_MAX,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES,
    localparam int unsigned CELL_IDX_W = $clog2(NUM_CELLS)
) (
    input logic clk,
    input logic rst_n,

    // record stream
    input logic                        asm_rec_valid_i,
    input logic                        asm_rec_snapshot_i,
    input logic        [CARRIER_W-1:0] asm_rec_carrier_i,
    input logic        [  ENTRY_W-1:0] asm_rec_entry_i,
    input logic                        asm_rec_no_meas_i,
    input logic signed [     DB_W-1:0] asm_rec_sinr_i,
    input logic        [  INDEX_W-1:0] asm_rec_last_index_i,

    // serving cell sinr and its last index, for the equalizer
    output logic                      record_sinr_valid_o,
    output logic signed [   DB_W-1:0] record_sinr_o,
    output logic        [INDEX_W-1:0] record_sinr_index_o,

    // sss smoothing of the requested carrier
    input  logic [NUM_CARRIERS-1:0] regs_sss_smooth_i,
    input  logic [   CARRIER_W-1:0] sss_req_carrier_i,
    output logic                    sss_smooth_o,

    // pilot table access and snapshot requests
    input  logic                  regs_pilot_en_i,
    input  logic                  regs_pilot_we_i,
    input  logic [    CELL_W-1:0] regs_pilot_cell_i,
    output logic                  regs_pilot_wr_valid_o,
    output logic                  regs_pilot_rd_valid_o,
    output logic [CELL_IDX_W-1:0] regs_pilot_cell_o,
    input  logic [    CELL_W-1:0] regs_snap_cell_i,
    output logic [CELL_IDX_W-1:0] regs_snap_cell_o,
    input  logic                  dma_snap_cancel_i,
    input  logic                  chest_snap_cancel_i,
    output logic                  snap_cancel_o
);

  // the serving cell is entry 0 of carrier 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_sinr_valid_o <= 1'b0;
      record_sinr_o <= '0;
      record_sinr_index_o <= '0;
    end else begin
      record_sinr_valid_o <= asm_rec_valid_i && !asm_rec_snapshot_i && asm_rec_carrier_i == '0 &&
          asm_rec_entry_i == '0 && !asm_rec_no_meas_i;
      record_sinr_o <= asm_rec_sinr_i;
      record_sinr_index_o <= asm_rec_last_index_i;
    end
  end

  assign sss_smooth_o = regs_sss_smooth_i[sss_req_carrier_i];

  // register cell numbers (8 x carrier + entry) to table indices
  function automatic logic [CELL_IDX_W-1:0] cell_index(logic [CELL_W-1:0] number);
    return CELL_IDX_W'(32'(number[CELL_W-1:ENTRY_W]) * NUM_ENTRIES + 32'(number[ENTRY_W-1:0]));
  endfunction

  assign regs_pilot_wr_valid_o = regs_pilot_en_i && regs_pilot_we_i;
  assign regs_pilot_rd_valid_o = regs_pilot_en_i && !regs_pilot_we_i;
  assign regs_pilot_cell_o = cell_index(regs_pilot_cell_i);
  assign regs_snap_cell_o = cell_index(regs_snap_cell_i);

  // either the dma or the estimator may end a snapshot
  assign snap_cancel_o = dma_snap_cancel_i || chest_snap_cancel_i;

endmodule
