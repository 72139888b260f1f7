module hoh_job_entries
  import hoh_pkg::*;
  import hoh_sched_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 2,
    parameter int unsigned NUM_ENTRIES = 8,
    parameter int unsigned MOVE_W = 21,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES,
    localparam int unsigned CELL_IDX_W = $clog2(NUM_CELLS)
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic          [NUM_CARRIERS-1:0] soft_reset_i,
    input hoh_cell_cfg_t [   NUM_CELLS-1:0] cell_cfg_i,

    // frame timing from the loop command port
    input logic                  timing_valid_i,
    input logic [CELL_IDX_W-1:0] timing_cell_i,
    input logic [   INDEX_W-1:0] timing_frame_start_i,
    input logic [    FRAC_W-1:0] timing_frame_frac_i,
    input logic [   INDEX_W-1:0] timing_effective_i,

    // visit leaving the pipeline
    input  logic                  back_init_i,
    input  logic                  back_window_i,
    input  logic                  back_adjust_i,
    input  logic [CELL_IDX_W-1:0] back_cell_i,
    input  logic [     GEN_W-1:0] back_gen_i,
    input  logic [   INDEX_W-1:0] back_frame_start_i,
    input  logic [    FRAC_W-1:0] back_frame_frac_i,
    input  logic [  SYMBOL_W-1:0] back_symbol_i,
    input  logic                  back_antenna_i,
    input  logic [   INDEX_W-1:0] back_cursor_i,
    input  logic [    SPAN_W-1:0] back_step_i,
    input  logic [   INDEX_W-1:0] back_init_cursor_i,
    input  logic [   INDEX_W-1:0] back_adjust_cursor_i,
    input  logic [   INDEX_W-1:0] back_adjust_open_i,
    input  logic [   INDEX_W-1:0] back_next_open_i,
    input  logic [    SLOT_W-1:0] back_next_slot_i,
    input  logic [  SYMBOL_W-1:0] back_next_symbol_i,
    input  logic                  back_made_i,
    input  logic [   INDEX_W-1:0] back_start_i,
    input  logic [    SPAN_W-1:0] back_points_i,
    input  logic                  back_settle_i,
    input  logic                  back_flip_i,
    input  logic                  back_advance_i,
    output logic                  back_busy_o,
    output logic [CELL_IDX_W-1:0] back_cell_o,

    // state of every entry
    output logic [NUM_CELLS-1:0]               entry_loaded_o,
    output logic [NUM_CELLS-1:0]               entry_armed_o,
    output logic [NUM_CELLS-1:0]               entry_dirty_o,
    output logic [NUM_CELLS-1:0][ INDEX_W-1:0] entry_cursor_o,
    output logic [NUM_CELLS-1:0][ INDEX_W-1:0] entry_open_o,
    output logic [NUM_CELLS-1:0][ INDEX_W-1:0] entry_made_end_o,
    output logic [NUM_CELLS-1:0][  MOVE_W-1:0] entry_cursor_frame_o,
    output logic [NUM_CELLS-1:0][ INDEX_W-1:0] entry_frame_start_o,
    output logic [NUM_CELLS-1:0][  FRAC_W-1:0] entry_frame_frac_o,
    output logic [NUM_CELLS-1:0][  FRAC_W-1:0] entry_cursor_frac_o,
    output logic [NUM_CELLS-1:0][ INDEX_W-1:0] entry_effective_o,
    output logic [NUM_CELLS-1:0][  SLOT_W-1:0] entry_slot_o,
    output logic [NUM_CELLS-1:0][SYMBOL_W-1:0] entry_symbol_o,
    output logic [NUM_CELLS-1:0]               entry_antenna_o,
    output logic [NUM_CELLS-1:0]               entry_catchup_o
);

  logic [NUM_CELLS-1:0][INDEX_W-1:0] cursor_q;
  logic [NUM_CELLS-1:0][INDEX_W-1:0] open_q;
  logic [NUM_CELLS-1:0][INDEX_W-1:0] made_end_q;
  logic [NUM_CELLS-1:0][MOVE_W-1:0] cursor_frame_q;
  logic [NUM_CELLS-1:0][INDEX_W-1:0] frame_start_q;
  logic [NUM_CELLS-1:0][FRAC_W-1:0] frame_frac_q;
  logic [NUM_CELLS-1:0][FRAC_W-1:0] cursor_frac_q;
  logic [NUM_CELLS-1:0][INDEX_W-1:0] effective_q;
  logic [NUM_CELLS-1:0][SLOT_W-1:0] slot_q;
  logic [NUM_CELLS-1:0][SYMBOL_W-1:0] symbol_q;
  logic [NUM_CELLS-1:0] antenna_q;
  logic [NUM_CELLS-1:0] armed_q;
  logic [NUM_CELLS-1:0][GEN_W-1:0] armed_gen_q;
  logic [NUM_CELLS-1:0] loaded_q;
  logic [NUM_CELLS-1:0][GEN_W-1:0] loaded_gen_q;
  logic [NUM_CELLS-1:0] dirty_q;
  logic [NUM_CELLS-1:0] catchup_q;

  // write-back stage
  logic init_q;
  logic window_q;
  logic adjust_q;
  logic made_q;
  logic settle_q;
  logic flip_q;
  logic advance_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q <= 1'b0;
      window_q <= 1'b0;
      adjust_q <= 1'b0;
      made_q <= 1'b0;
      settle_q <= 1'b0;
      flip_q <= 1'b0;
      advance_q <= 1'b0;
    end else begin
      init_q <= back_init_i;
      window_q <= back_window_i;
      adjust_q <= back_adjust_i;
      made_q <= back_made_i;
      settle_q <= back_settle_i;
      flip_q <= back_flip_i;
      advance_q <= back_advance_i;
    end
  end

  logic [CELL_IDX_W-1:0] cell_q;
  logic [GEN_W-1:0] gen_q;
  logic [INDEX_W-1:0] visit_frame_start_q;
  logic [FRAC_W-1:0] visit_frame_frac_q;
  logic [SYMBOL_W-1:0] visit_symbol_q;
  logic visit_antenna_q;
  logic [INDEX_W-1:CYCLE_W] cursor_hi_q;
  logic [CYCLE_W:0] next_cursor_lo_q;
  logic [INDEX_W-1:CYCLE_W] start_hi_q;
  logic [CYCLE_W:0] made_end_lo_q;
  logic [INDEX_W-1:0] init_cursor_q;
  logic [INDEX_W-1:0] adjust_cursor_q;
  logic [INDEX_W-1:0] adjust_open_q;
  logic [INDEX_W-1:0] next_open_q;
  logic [SLOT_W-1:0] next_slot_q;
  logic [SYMBOL_W-1:0] next_symbol_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_q <= '0;
      gen_q <= '0;
      visit_frame_start_q <= '0;
      visit_frame_frac_q <= '0;
      visit_symbol_q <= '0;
      visit_antenna_q <= 1'b0;
      cursor_hi_q <= '0;
      next_cursor_lo_q <= '0;
      start_hi_q <= '0;
      made_end_lo_q <= '0;
      init_cursor_q <= '0;
      adjust_cursor_q <= '0;
      adjust_open_q <= '0;
      next_open_q <= '0;
      next_slot_q <= '0;
      next_symbol_q <= '0;
    end else if (back_init_i || back_window_i) begin
      cell_q <= back_cell_i;
      gen_q <= back_gen_i;
      visit_frame_start_q <= back_frame_start_i;
      visit_frame_frac_q <= back_frame_frac_i;
      visit_symbol_q <= back_symbol_i;
      visit_antenna_q <= back_antenna_i;
      cursor_hi_q <= back_cursor_i[INDEX_W-1:CYCLE_W];
      next_cursor_lo_q <= {1'b0, back_cursor_i[CYCLE_W-1:0]} + (CYCLE_W + 1)'(back_step_i);
      start_hi_q <= back_start_i[INDEX_W-1:CYCLE_W];
      made_end_lo_q <= {1'b0, back_start_i[CYCLE_W-1:0]} + (CYCLE_W + 1)'(back_points_i);
      init_cursor_q <= back_init_cursor_i;
      adjust_cursor_q <= back_adjust_cursor_i;
      adjust_open_q <= back_adjust_open_i;
      next_open_q <= back_next_open_i;
      next_slot_q <= back_next_slot_i;
      next_symbol_q <= back_next_symbol_i;
    end
  end

  assign back_busy_o = init_q || window_q;
  assign back_cell_o = cell_q;

  // first sample after the last window made, and the cursor of the next window
  logic [INDEX_W-1:0] made_end;
  logic [INDEX_W-1:0] next_cursor;

  assign made_end = {
    start_hi_q + (INDEX_W - CYCLE_W)'(made_end_lo_q[CYCLE_W]), made_end_lo_q[CYCLE_W-1:0]
  };
  assign next_cursor = {
    cursor_hi_q + (INDEX_W - CYCLE_W)'(next_cursor_lo_q[CYCLE_W]), next_cursor_lo_q[CYCLE_W-1:0]
  };

  // entry table
  function automatic logic [CARRIER_W-1:0] carrier_of(int unsigned cell_index);
    return CARRIER_W'(cell_index / NUM_ENTRIES);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cursor_q <= '0;
      open_q <= '0;
      made_end_q <= '0;
      cursor_frame_q <= '0;
      frame_start_q <= '0;
      frame_frac_q <= '0;
      cursor_frac_q <= '0;
      effective_q <= '0;
      slot_q <= '0;
      symbol_q <= '0;
      antenna_q <= '0;
      armed_q <= '0;
      armed_gen_q <= '0;
      loaded_q <= '0;
      loaded_gen_q <= '0;
      dirty_q <= '0;
      catchup_q <= '0;
    end else begin
      if (init_q) begin
        cursor_q[cell_q] <= init_cursor_q;
        open_q[cell_q] <= visit_frame_start_q;
        made_end_q[cell_q] <= visit_frame_start_q;
        cursor_frame_q[cell_q] <= visit_frame_start_q[MOVE_W-1:0];
        slot_q[cell_q] <= '0;
        symbol_q[cell_q] <= '0;
        antenna_q[cell_q] <= 1'b0;
        armed_q[cell_q] <= 1'b1;
        armed_gen_q[cell_q] <= gen_q;
        dirty_q[cell_q] <= 1'b0;
        catchup_q[cell_q] <= 1'b1;
        cursor_frac_q[cell_q] <= visit_frame_frac_q;
      end

      // a new timing waits for the first window at or after its effective index
      if (window_q) begin
        if (made_q) made_end_q[cell_q] <= made_end;
        if (adjust_q) begin
          cursor_q[cell_q] <= adjust_cursor_q;
          open_q[cell_q] <= adjust_open_q;
          cursor_frame_q[cell_q] <= visit_frame_start_q[MOVE_W-1:0];
          cursor_frac_q[cell_q] <= visit_frame_frac_q;
          dirty_q[cell_q] <= 1'b0;
        end else begin
          if (settle_q) catchup_q[cell_q] <= 1'b0;
          if (flip_q) antenna_q[cell_q] <= 1'b1;

          // the first window of a slot, made or passed over, closes the slot to new sets
          if ((flip_q || advance_q) && visit_symbol_q == '0 && !visit_antenna_q) begin
            open_q[cell_q] <= next_open_q;
          end
          if (advance_q) begin
            cursor_q[cell_q] <= next_cursor;
            slot_q[cell_q] <= next_slot_q;
            symbol_q[cell_q] <= next_symbol_q;
            antenna_q[cell_q] <= 1'b0;
          end
        end
      end

      // timing loads, never while the entry is in the pipeline
      if (timing_valid_i) begin
        frame_start_q[timing_cell_i] <= timing_frame_start_i;
        frame_frac_q[timing_cell_i] <= timing_frame_frac_i;
        effective_q[timing_cell_i] <= timing_effective_i;
        loaded_q[timing_cell_i] <= 1'b1;
        loaded_gen_q[timing_cell_i] <= cell_cfg_i[timing_cell_i].gen;
        dirty_q[timing_cell_i] <= armed_q[timing_cell_i] &&
            armed_gen_q[timing_cell_i] == cell_cfg_i[timing_cell_i].gen;
      end

      for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
        if (soft_reset_i[carrier_of(cell_index)]) begin
          loaded_q[cell_index] <= 1'b0;
          armed_q[cell_index]  <= 1'b0;
          dirty_q[cell_index]  <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
      entry_loaded_o[cell_index] = loaded_q[cell_index] &&
          loaded_gen_q[cell_index] == cell_cfg_i[cell_index].gen;
      entry_armed_o[cell_index] = armed_q[cell_index] &&
          armed_gen_q[cell_index] == cell_cfg_i[cell_index].gen;
    end
  end

  assign entry_dirty_o = dirty_q;
  assign entry_cursor_o = cursor_q;
  assign entry_open_o = open_q;
  assign entry_made_end_o = made_end_q;
  assign entry_cursor_frame_o = cursor_frame_q;
  assign entry_frame_start_o = frame_start_q;
  assign entry_frame_frac_o = frame_frac_q;
  assign entry_cursor_frac_o = cursor_frac_q;
  assign entry_effective_o = effective_q;
  assign entry_slot_o = slot_q;
  assign entry_symbol_o = symbol_q;
  assign entry_antenna_o = antenna_q;
  assign entry_catchup_o = catchup_q;

endmodule
