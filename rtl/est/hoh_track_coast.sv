module hoh_track_coast
  import hoh_pkg::*;
  import hoh_track_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = NUM_CARRIERS_MAX,
    parameter int unsigned NUM_ENTRIES = ENTRIES_PER_CARRIER_MAX,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES,
    localparam int unsigned CELL_IDX_W = $clog2(NUM_CELLS),
    localparam int unsigned ENTRY_BITS = $clog2(NUM_ENTRIES)
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CARRIERS-1:0] soft_reset_i,
    input hoh_bw_e [NUM_CARRIERS-1:0] cfg_bw_i,
    input logic [NUM_CARRIERS-1:0][INDEX_W-1:0] carrier_index_i,
    input hoh_cell_cfg_t [NUM_CELLS-1:0] cell_cfg_i,

    // loads and finished updates of the sequencer
    input logic                  load_i,
    input logic [CELL_IDX_W-1:0] load_cell_i,
    input logic                  step_done_i,
    input logic [CELL_IDX_W-1:0] step_cell_i,
    input logic [ CARRIER_W-1:0] step_carrier_i,
    input logic [     GEN_W-1:0] step_gen_i,
    input logic [    SLOT_W-1:0] step_slot_i,
    input logic [     DUE_W-1:0] step_effective_i,

    // slot without a measurement, offered to the sequencer
    output logic      coast_valid_o,
    input  logic      coast_take_i,
    output hoh_meas_t coast_o
);

  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(19);
  localparam int unsigned SUBFRAMES = 10;
  localparam int unsigned SUBFRAME_CODES = 2 ** SUBFRAME_W;

  function automatic logic [CARRIER_W-1:0] carrier_of(logic [CELL_IDX_W-1:0] cell_index);
    return CARRIER_W'(32'(cell_index) >> ENTRY_BITS);
  endfunction

  // the carrier bits are not read
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [ENTRY_W-1:0] entry_of(logic [CELL_IDX_W-1:0] cell_index);
    logic [ENTRY_W-1:0] entry;
    entry = '0;
    entry[ENTRY_BITS-1:0] = cell_index[ENTRY_BITS-1:0];
    return entry;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // per-cell next slot and the index at which it is stepped when masked
  logic [NUM_CELLS-1:0] armed_q;
  logic [NUM_CELLS-1:0] pending_q;
  logic [NUM_CELLS-1:0][GEN_W-1:0] gen_q;
  logic [NUM_CELLS-1:0][SLOT_W-1:0] slot_q;
  logic [NUM_CELLS-1:0][DUE_W-1:0] due_q;

  // walk, one cell a cycle
  logic [CELL_IDX_W-1:0] walk_q;
  logic walk1_valid_q;
  logic [CELL_IDX_W-1:0] walk1_cell_q;
  logic [DUE_W-1:0] walk1_index_q;
  logic [DUE_W-1:0] walk1_due_q;
  logic walk2_valid_q;
  logic [CELL_IDX_W-1:0] walk2_cell_q;
  logic walk2_reached_q;

  // offer register
  logic offer_valid_q;
  logic [CELL_IDX_W-1:0] offer_cell_q;
  logic [GEN_W-1:0] offer_gen_q;
  logic [SLOT_W-1:0] offer_slot_q;

  // cells touched this cycle, whose walk results in flight are void
  logic [NUM_CELLS-1:0] touched;
  logic [NUM_CELLS-1:0] offer_pick;
  logic offer_load;
  logic offer_free;

  always_comb begin
    touched = '0;
    if (load_i) touched[load_cell_i] = 1'b1;
    if (step_done_i) touched[step_cell_i] = 1'b1;
    for (int index = 0; index < NUM_CELLS; index++) begin
      if (soft_reset_i[carrier_of(CELL_IDX_W'(index))]) touched[index] = 1'b1;
    end
  end

  assign offer_free = !offer_valid_q || coast_take_i;

  always_comb begin
    offer_pick = '0;
    offer_load = 1'b0;
    for (int index = NUM_CELLS - 1; index >= 0; index--) begin
      if (pending_q[index] && !touched[index]) begin
        offer_pick = '0;
        offer_pick[index] = 1'b1;
        offer_load = offer_free;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q <= '0;
      walk1_valid_q <= 1'b0;
      walk1_cell_q <= '0;
      walk1_index_q <= '0;
      walk1_due_q <= '0;
      walk2_valid_q <= 1'b0;
      walk2_cell_q <= '0;
      walk2_reached_q <= 1'b0;
    end else begin
      logic [DUE_W-1:0] difference;
      logic [SUBFRAME_W-1:0] subframe;
      logic [SUBFRAME_CODES-1:0] downlink;
      walk_q <= (walk_q == CELL_IDX_W'(NUM_CELLS - 1)) ? '0 : walk_q + 1'b1;

      // Stage 1: a cell whose next slot is masked. Slots stop at 19, so the subframe code stops
      // at 9. The mask is widened to every code, the ones past 9 downlink, so that no index can
      // leave it and a code past 9 never coasts.
      subframe = SUBFRAME_W'(slot_q[walk_q] >> 1);
      downlink = {{(SUBFRAME_CODES - SUBFRAMES) {1'b1}}, cell_cfg_i[walk_q].dl_subframe_mask};
      walk1_valid_q <= armed_q[walk_q] && !pending_q[walk_q] && !touched[walk_q] &&
          cell_cfg_i[walk_q].gen == gen_q[walk_q] &&
          cell_cfg_i[walk_q].state inside {CELL_TRACK, CELL_LOST} && !downlink[subframe];
      walk1_cell_q <= walk_q;
      walk1_index_q <= carrier_index_i[carrier_of(walk_q)][DUE_W-1:0];
      walk1_due_q <= due_q[walk_q];

      // stage 2: index at or past the point of the slot, modulo 2^DUE_W
      difference = walk1_index_q - walk1_due_q;
      walk2_valid_q <= walk1_valid_q && !touched[walk1_cell_q];
      walk2_cell_q <= walk1_cell_q;
      walk2_reached_q <= !difference[DUE_W-1];
    end
  end

  // cell registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= '0;
      pending_q <= '0;
      gen_q <= '0;
      slot_q <= '0;
      due_q <= '0;
    end else begin
      for (int index = 0; index < NUM_CELLS; index++) begin
        if (walk2_valid_q && walk2_reached_q && walk2_cell_q == CELL_IDX_W'(index) &&
            !touched[index]) begin
          pending_q[index] <= 1'b1;
        end
        if (offer_load && offer_pick[index]) begin
          pending_q[index] <= 1'b0;
          armed_q[index]   <= 1'b0;
        end

        // an update arms its cell for the slot after it, three quarters into that slot
        if (step_done_i && step_cell_i == CELL_IDX_W'(index)) begin
          armed_q[index] <= 1'b1;
          gen_q[index]   <= step_gen_i;
          slot_q[index]  <= (step_slot_i == LAST_SLOT) ? '0 : step_slot_i + 1'b1;
          due_q[index]   <= step_effective_i + coast_lead(cfg_bw_i[step_carrier_i]);
        end

        // a loaded cell is stepped first by a measurement
        if ((load_i && load_cell_i == CELL_IDX_W'(index)) || soft_reset_i[carrier_of(
                CELL_IDX_W'(index)
            )]) begin
          armed_q[index]   <= 1'b0;
          pending_q[index] <= 1'b0;
        end
      end
    end
  end

  // offer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
      offer_cell_q  <= '0;
      offer_gen_q   <= '0;
      offer_slot_q  <= '0;
    end else begin
      if (coast_take_i) offer_valid_q <= 1'b0;
      if (offer_load) begin
        logic [CELL_IDX_W-1:0] chosen;
        chosen = '0;
        for (int index = 0; index < NUM_CELLS; index++) begin
          if (offer_pick[index]) chosen = CELL_IDX_W'(index);
        end
        offer_valid_q <= 1'b1;
        offer_cell_q  <= chosen;
        offer_gen_q   <= gen_q[chosen];
        offer_slot_q  <= slot_q[chosen];
      end
      if (offer_valid_q && !coast_take_i && touched[offer_cell_q]) offer_valid_q <= 1'b0;
    end
  end

  always_comb begin
    coast_o = '0;
    coast_o.carrier = carrier_of(offer_cell_q);
    coast_o.entry = entry_of(offer_cell_q);
    coast_o.gen = offer_gen_q;
    coast_o.slot = offer_slot_q;
  end

  assign coast_valid_o = offer_valid_q;

endmodule
