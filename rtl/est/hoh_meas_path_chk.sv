// verilator lint_off UNUSEDSIGNAL
module hoh_meas_path_chk
  import hoh_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = NUM_CARRIERS_MAX,
    parameter int unsigned NUM_ENTRIES  = ENTRIES_PER_CARRIER_MAX
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             meas_valid_i,
    input logic                                             meas_ready_o,
    input hoh_meas_t                                        meas_i,
    input logic                                             meas_pop,
    input hoh_meas_t                                        meas_head,
    input logic                                             serving,
    input logic      [$clog2(NUM_CARRIERS*NUM_ENTRIES)-1:0] serving_cell
);

  localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES;
  localparam int unsigned CELL_IDX_W = $clog2(NUM_CELLS);

  function automatic logic [CELL_IDX_W-1:0] cell_of(hoh_meas_t meas);
    return CELL_IDX_W'(meas.carrier) * CELL_IDX_W'(NUM_ENTRIES) + CELL_IDX_W'(meas.entry);
  endfunction

  // measurements of each cell in the queue
  logic [NUM_CELLS-1:0] queued_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= '0;
    end else begin
      if (meas_pop) queued_q[cell_of(meas_head)] <= 1'b0;
      if (meas_valid_i && meas_ready_o) queued_q[cell_of(meas_i)] <= 1'b1;
    end
  end

  // The queue has one place a cell, so a measurement that finds none of its own cell waiting or
  // in the sequencer can never be refused.
  a_one_measurement_a_cell :
  assert property (@(posedge clk) rst_n && meas_valid_i |-> !queued_q[cell_of(
      meas_i
  )] && !(serving && serving_cell == cell_of(
      meas_i
  )));

endmodule
// verilator lint_on UNUSEDSIGNAL

bind hoh_track_loop hoh_meas_path_chk #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .NUM_ENTRIES (NUM_ENTRIES)
) u_hoh_meas_path_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .meas_valid_i(meas_valid_i),
    .meas_ready_o(meas_ready_o),
    .meas_i      (meas_i),
    .meas_pop    (meas_out_valid && meas_out_ready),
    .meas_head   (meas_head),
    .serving     (step_q != ST_IDLE),
    .serving_cell(cell_q)
);
