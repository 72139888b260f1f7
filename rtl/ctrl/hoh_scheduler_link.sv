module hoh_scheduler_link
  import hoh_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = NUM_CARRIERS_MAX,
    parameter int unsigned NUM_ENTRIES = ENTRIES_PER_CARRIER_MAX,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES,
    localparam int unsigned SPAN_W = hoh_sched_pkg::SPAN_W
) (
    input logic clk,
    input logic rst_n,

    // carrier and cell configuration
    input  hoh_bw_e         [NUM_CARRIERS-1:0]             timebase_bw_i,
    input  logic            [NUM_CARRIERS-1:0][       7:0] regs_backoff_i,
    input  hoh_cell_state_e [   NUM_CELLS-1:0]             cell_state_i,
    input  logic            [   NUM_CELLS-1:0]             cell_serving_i,
    output logic            [NUM_CARRIERS-1:0][SPAN_W-1:0] carrier_backoff_o,
    output logic            [   NUM_CELLS-1:0]             sched_serving_o,

    // deadline drops by carrier
    input  logic                    sched_drop_valid_i,
    input  logic [   CARRIER_W-1:0] sched_drop_carrier_i,
    output logic [NUM_CARRIERS-1:0] sched_carrier_drop_o,

    // loop commands
    input  logic          ctrl_cmd_valid_i,
    output logic          ctrl_cmd_ready_o,
    input  hoh_loop_cmd_t ctrl_cmd_i,
    input  logic          track_cmd_valid_i,
    output logic          track_cmd_ready_o,
    input  hoh_loop_cmd_t track_cmd_i,
    output logic          loop_cmd_valid_o,
    input  logic          loop_cmd_ready_i,
    output hoh_loop_cmd_t loop_cmd_o
);

  // effective backoff, at most half the shortest normal prefix
  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_carrier
    logic [7:0] limit;

    assign limit = hoh_ctrl_pkg::backoff_limit(timebase_bw_i[carrier]);
    assign carrier_backoff_o[carrier] = SPAN_W'(
        (regs_backoff_i[carrier] < limit) ? regs_backoff_i[carrier] : limit);

    assign sched_carrier_drop_o[carrier] = sched_drop_valid_i &&
        sched_drop_carrier_i == CARRIER_W'(carrier);
  end

  // A serving cell out of TRACK gets its reference windows only, because the equalizer takes no
  // elements from it.
  for (genvar number = 0; number < NUM_CELLS; number++) begin : g_cell
    assign sched_serving_o[number] = cell_serving_i[number] && cell_state_i[number] == CELL_TRACK;
  end

  // Loop commands from the cell control and the loops share the scheduler's port. The turn
  // passes to the other source after a refused offer, so a command held back for one cell never
  // blocks the other source.
  logic cmd_turn_track_q;
  logic cmd_from_track;

  assign cmd_from_track = track_cmd_valid_i && (cmd_turn_track_q || !ctrl_cmd_valid_i);
  assign loop_cmd_valid_o = ctrl_cmd_valid_i || track_cmd_valid_i;
  assign loop_cmd_o = cmd_from_track ? track_cmd_i : ctrl_cmd_i;
  assign track_cmd_ready_o = cmd_from_track && loop_cmd_ready_i;
  assign ctrl_cmd_ready_o = !cmd_from_track && ctrl_cmd_valid_i && loop_cmd_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cmd_turn_track_q <= 1'b0;
    else if (ctrl_cmd_valid_i && track_cmd_valid_i && !loop_cmd_ready_i)
      cmd_turn_track_q <= !cmd_from_track;
  end

endmodule
