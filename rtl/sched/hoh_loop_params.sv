module hoh_loop_params
  import hoh_pkg::*;
  import hoh_sched_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 2,
    parameter int unsigned NUM_ENTRIES = 8,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES,
    localparam int unsigned CELL_IDX_W = $clog2(NUM_CELLS)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [NUM_CARRIERS-1:0] soft_reset_i,

    input logic [   NUM_CELLS-1:0][  GEN_W-1:0] cell_gen_i,
    input logic [NUM_CARRIERS-1:0][ SPAN_W-1:0] carrier_backoff_i,

    // windows of a cell that read samples before its switch index, and the generator's cursors
    input  logic [NUM_CELLS-1:0]              cell_old_i,
    input  logic [NUM_CELLS-1:0][INDEX_W-1:0] cell_cursor_i,
    input  logic [NUM_CELLS-1:0]              cell_armed_i,
    input  logic [NUM_CELLS-1:0]              cell_moving_i,
    input  logic [NUM_CELLS-1:0][INDEX_W-1:0] cell_open_i,
    input  logic [NUM_CELLS-1:0][INDEX_W-1:0] cell_made_end_i,
    output logic [NUM_CELLS-1:0]              cell_passed_o,
    output logic [NUM_CELLS-1:0]              mark_old_o,

    input  logic          loop_cmd_valid_i,
    output logic          loop_cmd_ready_o,
    input  hoh_loop_cmd_t loop_cmd_i,

    output logic                            timing_valid_o,
    output logic            [CELL_IDX_W-1:0] timing_cell_o,
    output logic            [   INDEX_W-1:0] timing_frame_start_o,
    output logic            [    FRAC_W-1:0] timing_frame_frac_o,
    output logic            [   INDEX_W-1:0] timing_effective_o,
    output logic            [NUM_CELLS-1:0] cell_hold_o,
    output hoh_rot_params_t [NUM_CELLS-1:0] params_o
);

  hoh_rot_params_t [NUM_CELLS-1:0] params_q;
  logic [NUM_CELLS-1:0] params_loaded_q;
  logic [NUM_CELLS-1:0][GEN_W-1:0] params_gen_q;

  typedef enum logic [2:0] {
    CMD_IDLE     = 3'd0,
    CMD_DIFF     = 3'd1,
    CMD_PLACE    = 3'd2,
    CMD_MULTIPLY = 3'd3,
    CMD_SUM      = 3'd4,
    CMD_WRITE    = 3'd5,
    CMD_SETTLE   = 3'd6,
    CMD_PASSED   = 3'd7
  } cmd_state_e;

  cmd_state_e cmd_state_q;
  /* verilator lint_off UNUSEDSIGNAL */
  hoh_loop_cmd_t cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CELL_IDX_W-1:0] cmd_cell_q;
  logic cmd_initial_q;
  logic cmd_armed_q;
  logic [CYCLE_W:0] cmd_place_lo_q;
  logic [CYCLE_W:0] cmd_end_lo_q;
  logic [CYCLE_W:0] cmd_open_end_lo_q;
  logic [INDEX_W-1:0] cmd_index_q;
  logic [PHASE_W-1:0] cmd_freq_diff_q;
  logic [PHASE_W*3/4-1:0] cmd_low_a_q;
  logic [PHASE_W*3/4-1:0] cmd_low_b_q;
  logic [PHASE_W/2-1:0] cmd_cross_a_q;
  logic [PHASE_W/2-1:0] cmd_cross_b_q;
  logic [PHASE_W-1:0] cmd_offset_q;

  logic [CELL_IDX_W-1:0] loop_cell;
  logic loop_stale;
  logic loop_accept;

  // cursor past the switch index, in two halves
  localparam int unsigned HALF_W = INDEX_W / 2;

  logic [NUM_CELLS-1:0][HALF_W+1:0] passed_low_q;
  logic [NUM_CELLS-1:0][HALF_W-1:0] passed_high_q;
  logic [NUM_CELLS-1:0] passed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_low_q <= '0;
      passed_high_q <= '0;
      passed_q <= '0;
    end else begin
      for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
        logic [INDEX_W-1:0] cursor;
        logic [INDEX_W-1:0] switch_index;
        logic [HALF_W-1:0] high;
        cursor = cell_cursor_i[cell_index];
        switch_index = params_q[cell_index].effective_index;
        passed_low_q[cell_index] <= {2'b00, cursor[HALF_W-1:0]} -
            {2'b00, switch_index[HALF_W-1:0]} -
            (HALF_W + 2)'(carrier_backoff_i[cell_index/NUM_ENTRIES]);
        passed_high_q[cell_index] <= cursor[INDEX_W-1:HALF_W] - switch_index[INDEX_W-1:HALF_W];
        high = passed_high_q[cell_index] +
            {{(HALF_W - 2) {passed_low_q[cell_index][HALF_W+1]}}, passed_low_q[cell_index][HALF_W+1:HALF_W]};
        passed_q[cell_index] <= !params_loaded_q[cell_index] || !cell_armed_i[cell_index] ||
            (!cell_moving_i[cell_index] && !high[HALF_W-1]);
      end
    end
  end

  assign cell_passed_o = passed_q;

  // A command waits until the generator will make no more windows before the cell's switch index
  // and no window of the cell that reads samples before it is left, because the command
  // overwrites the set those samples need. A stale command is taken and dropped, so the loop
  // never waits on a freed entry.
  always_comb begin
    loop_cell = CELL_IDX_W'(32'(loop_cmd_i.carrier) * NUM_ENTRIES + 32'(loop_cmd_i.entry));
    loop_stale = loop_cmd_i.gen != cell_gen_i[loop_cell];
    loop_accept = loop_cmd_valid_i && cmd_state_q == CMD_IDLE &&
        !soft_reset_i[loop_cmd_i.carrier] &&
        (loop_stale || (!cell_old_i[loop_cell] && passed_q[loop_cell]));
    cell_hold_o = '0;
    mark_old_o = '0;
    if (cmd_state_q != CMD_IDLE) begin
      cell_hold_o[cmd_cell_q] = 1'b1;
      mark_old_o[cmd_cell_q]  = 1'b1;
    end
    if (loop_accept && !loop_stale && loop_cmd_i.set_freq) mark_old_o[loop_cell] = 1'b1;
  end

  assign loop_cmd_ready_o = rst_n && loop_accept;

  // timing is handed to the generator with the index chosen for it
  always_comb begin
    timing_valid_o = cmd_state_q == CMD_WRITE && cmd_q.set_timing && !soft_reset_i[cmd_q.carrier];
    timing_cell_o = cmd_cell_q;
    timing_frame_start_o = cmd_q.frame_start;
    timing_frame_frac_o = cmd_q.frame_frac;
    timing_effective_o = cmd_index_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_state_q <= CMD_IDLE;
      cmd_q <= '0;
      cmd_cell_q <= '0;
      cmd_initial_q <= 1'b0;
      cmd_armed_q <= 1'b0;
      cmd_place_lo_q <= '0;
      cmd_end_lo_q <= '0;
      cmd_open_end_lo_q <= '0;
      cmd_index_q <= '0;
      cmd_freq_diff_q <= '0;
      cmd_low_a_q <= '0;
      cmd_low_b_q <= '0;
      cmd_cross_a_q <= '0;
      cmd_cross_b_q <= '0;
      cmd_offset_q <= '0;
    end else begin
      case (cmd_state_q)
        CMD_IDLE: begin
          if (loop_accept && !loop_stale) begin
            cmd_state_q <= CMD_DIFF;
            cmd_q <= loop_cmd_i;
            cmd_cell_q <= loop_cell;
            cmd_initial_q <= !params_loaded_q[loop_cell] ||
                params_gen_q[loop_cell] != loop_cmd_i.gen;
            cmd_armed_q <= cell_armed_i[loop_cell];
          end
        end
        CMD_DIFF: begin
          cmd_freq_diff_q <= params_q[cmd_cell_q].freq_new - cmd_q.freq_word;
          cmd_place_lo_q <= {1'b0, cmd_q.effective_index[CYCLE_W-1:0]} -
              {1'b0, cell_open_i[cmd_cell_q][CYCLE_W-1:0]};
          cmd_end_lo_q <= {1'b0, cmd_q.effective_index[CYCLE_W-1:0]} -
              {1'b0, cell_made_end_i[cmd_cell_q][CYCLE_W-1:0]};
          cmd_open_end_lo_q <= {1'b0, cell_open_i[cmd_cell_q][CYCLE_W-1:0]} -
              {1'b0, cell_made_end_i[cmd_cell_q][CYCLE_W-1:0]};
          cmd_state_q <= CMD_PLACE;
        end

        // A command whose index lies in a slot the generator has begun acts from the first slot
        // it has not begun, so that every window of a slot is made and rotated with one set, and
        // never before the end of the last window made, which a backward timing step can leave
        // past the open slot's start. The cell's visits are held from acceptance to the write,
        // so neither index can move meanwhile.
        CMD_PLACE: begin
          logic [INDEX_W-CYCLE_W-1:0] place_hi;
          logic [INDEX_W-CYCLE_W-1:0] end_hi;
          logic [INDEX_W-CYCLE_W-1:0] open_end_hi;
          logic [INDEX_W-1:0] open;
          logic [INDEX_W-1:0] made_end;
          open = cell_open_i[cmd_cell_q];
          made_end = cell_made_end_i[cmd_cell_q];
          place_hi = cmd_q.effective_index[INDEX_W-1:CYCLE_W] - open[INDEX_W-1:CYCLE_W] -
              (INDEX_W - CYCLE_W)'(cmd_place_lo_q[CYCLE_W]);
          end_hi = cmd_q.effective_index[INDEX_W-1:CYCLE_W] - made_end[INDEX_W-1:CYCLE_W] -
              (INDEX_W - CYCLE_W)'(cmd_end_lo_q[CYCLE_W]);
          open_end_hi = open[INDEX_W-1:CYCLE_W] - made_end[INDEX_W-1:CYCLE_W] -
              (INDEX_W - CYCLE_W)'(cmd_open_end_lo_q[CYCLE_W]);
          if (!cmd_armed_q) cmd_index_q <= cmd_q.effective_index;
          else if (place_hi[INDEX_W-CYCLE_W-1]) begin
            cmd_index_q <= open_end_hi[INDEX_W-CYCLE_W-1] ? made_end : open;
          end else begin
            cmd_index_q <= end_hi[INDEX_W-CYCLE_W-1] ? made_end : cmd_q.effective_index;
          end
          cmd_state_q <= CMD_MULTIPLY;
        end
        CMD_MULTIPLY: begin
          // the low product in two byte partials, because a full 16 x 16 product behind the
          // index register's fanout misses the clock
          cmd_low_a_q <= cmd_freq_diff_q[PHASE_W/2-1:0] * cmd_index_q[PHASE_W/4-1:0];
          cmd_low_b_q <= cmd_freq_diff_q[PHASE_W/2-1:0] * cmd_index_q[PHASE_W/2-1:PHASE_W/4];
          cmd_cross_a_q <= cmd_freq_diff_q[PHASE_W/2-1:0] * cmd_index_q[PHASE_W-1:PHASE_W/2];
          cmd_cross_b_q <= cmd_freq_diff_q[PHASE_W-1:PHASE_W/2] * cmd_index_q[PHASE_W/2-1:0];
          cmd_state_q <= CMD_SUM;
        end
        CMD_SUM: begin
          cmd_offset_q <= PHASE_W'(cmd_low_a_q) + {cmd_low_b_q, (PHASE_W / 4)'(0)} +
              {cmd_cross_a_q + cmd_cross_b_q, (PHASE_W / 2)'(0)};
          cmd_state_q  <= CMD_WRITE;
        end
        // the cursor comparison takes two cycles to see the new switch index
        CMD_WRITE: cmd_state_q <= CMD_SETTLE;
        CMD_SETTLE: cmd_state_q <= CMD_PASSED;
        default: begin
          cmd_state_q <= CMD_IDLE;
        end
      endcase
      if (cmd_state_q != CMD_IDLE && soft_reset_i[cmd_q.carrier]) cmd_state_q <= CMD_IDLE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      params_q <= '0;
      params_loaded_q <= '0;
      params_gen_q <= '0;
    end else begin
      if (cmd_state_q == CMD_WRITE && cmd_q.set_freq && !soft_reset_i[cmd_q.carrier]) begin
        params_loaded_q[cmd_cell_q] <= 1'b1;
        params_gen_q[cmd_cell_q] <= cmd_q.gen;
        if (cmd_initial_q) begin
          params_q[cmd_cell_q].freq_old <= cmd_q.freq_word;
          params_q[cmd_cell_q].offset_old <= cmd_q.phase_offset;
          params_q[cmd_cell_q].freq_new <= cmd_q.freq_word;
          params_q[cmd_cell_q].offset_new <= cmd_q.phase_offset;
          params_q[cmd_cell_q].effective_index <= cmd_index_q;
          params_q[cmd_cell_q].set_old <= cmd_q.param_set;
          params_q[cmd_cell_q].set_new <= cmd_q.param_set;
        end else begin
          params_q[cmd_cell_q].freq_old <= params_q[cmd_cell_q].freq_new;
          params_q[cmd_cell_q].offset_old <= params_q[cmd_cell_q].offset_new;
          params_q[cmd_cell_q].freq_new <= cmd_q.freq_word;
          params_q[cmd_cell_q].offset_new <= params_q[cmd_cell_q].offset_new + cmd_offset_q;
          params_q[cmd_cell_q].effective_index <= cmd_index_q;
          params_q[cmd_cell_q].set_old <= params_q[cmd_cell_q].set_new;
          params_q[cmd_cell_q].set_new <= cmd_q.param_set;
        end
      end
      for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
        if (soft_reset_i[cell_index/NUM_ENTRIES]) params_loaded_q[cell_index] <= 1'b0;
      end
    end
  end

  assign params_o = params_q;

endmodule
