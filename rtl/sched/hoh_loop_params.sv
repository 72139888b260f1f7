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

    input logic [NUM_CELLS-1:0][GEN_W-1:0] cell_gen_i,
    input logic [NUM_CELLS-1:0]            cell_busy_i,

    input  logic          loop_cmd_valid_i,
    output logic          loop_cmd_ready_o,
    input  hoh_loop_cmd_t loop_cmd_i,

    output logic                            timing_valid_o,
    output logic            [NUM_CELLS-1:0] cell_hold_o,
    output hoh_rot_params_t [NUM_CELLS-1:0] params_o
);

  hoh_rot_params_t [NUM_CELLS-1:0] params_q;
  logic [NUM_CELLS-1:0] params_loaded_q;
  logic [NUM_CELLS-1:0][GEN_W-1:0] params_gen_q;

  typedef enum logic [2:0] {
    CMD_IDLE     = 3'd0,
    CMD_DIFF     = 3'd1,
    CMD_MULTIPLY = 3'd2,
    CMD_SUM      = 3'd3,
    CMD_WRITE    = 3'd4
  } cmd_state_e;

  cmd_state_e cmd_state_q;
  // the timing fields of a command are taken in the cycle it is accepted
  /* verilator lint_off UNUSEDSIGNAL */
  hoh_loop_cmd_t cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CELL_IDX_W-1:0] cmd_cell_q;
  logic cmd_initial_q;
  logic [PHASE_W-1:0] cmd_freq_diff_q;
  logic [PHASE_W-1:0] cmd_low_q;
  logic [PHASE_W/2-1:0] cmd_cross_a_q;
  logic [PHASE_W/2-1:0] cmd_cross_b_q;
  logic [PHASE_W-1:0] cmd_offset_q;

  logic [CELL_IDX_W-1:0] loop_cell;
  logic loop_stale;
  logic loop_accept;

  // a stale command is taken and dropped, so the loop never waits on a freed entry
  always_comb begin
    loop_cell = CELL_IDX_W'(32'(loop_cmd_i.carrier) * NUM_ENTRIES + 32'(loop_cmd_i.entry));
    loop_stale = loop_cmd_i.gen != cell_gen_i[loop_cell];
    loop_accept = loop_cmd_valid_i && cmd_state_q == CMD_IDLE &&
        !soft_reset_i[loop_cmd_i.carrier] && (loop_stale || !cell_busy_i[loop_cell]);
    timing_valid_o = loop_accept && !loop_stale && loop_cmd_i.set_timing;
    cell_hold_o = '0;
    if (cmd_state_q != CMD_IDLE) cell_hold_o[cmd_cell_q] = 1'b1;
  end

  assign loop_cmd_ready_o = rst_n && loop_accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_state_q <= CMD_IDLE;
      cmd_q <= '0;
      cmd_cell_q <= '0;
      cmd_initial_q <= 1'b0;
      cmd_freq_diff_q <= '0;
      cmd_low_q <= '0;
      cmd_cross_a_q <= '0;
      cmd_cross_b_q <= '0;
      cmd_offset_q <= '0;
    end else begin
      case (cmd_state_q)
        CMD_IDLE: begin
          if (loop_accept && !loop_stale && loop_cmd_i.set_freq) begin
            cmd_state_q <= CMD_DIFF;
            cmd_q <= loop_cmd_i;
            cmd_cell_q <= loop_cell;
            cmd_initial_q <= !params_loaded_q[loop_cell] ||
                params_gen_q[loop_cell] != loop_cmd_i.gen;
          end
        end
        CMD_DIFF: begin
          cmd_freq_diff_q <= params_q[cmd_cell_q].freq_new - cmd_q.freq_word;
          cmd_state_q <= CMD_MULTIPLY;
        end
        CMD_MULTIPLY: begin
          cmd_low_q <= cmd_freq_diff_q[PHASE_W/2-1:0] * cmd_q.effective_index[PHASE_W/2-1:0];
          cmd_cross_a_q <= cmd_freq_diff_q[PHASE_W/2-1:0] *
              cmd_q.effective_index[PHASE_W-1:PHASE_W/2];
          cmd_cross_b_q <= cmd_freq_diff_q[PHASE_W-1:PHASE_W/2] *
              cmd_q.effective_index[PHASE_W/2-1:0];
          cmd_state_q <= CMD_SUM;
        end
        CMD_SUM: begin
          cmd_offset_q <= cmd_low_q + {cmd_cross_a_q + cmd_cross_b_q, (PHASE_W / 2)'(0)};
          cmd_state_q  <= CMD_WRITE;
        end
        default: begin
          cmd_state_q <= CMD_IDLE;
        end
      endcase
      if (soft_reset_i[cmd_q.carrier]) cmd_state_q <= CMD_IDLE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      params_q <= '0;
      params_loaded_q <= '0;
      params_gen_q <= '0;
    end else begin
      if (cmd_state_q == CMD_WRITE && !soft_reset_i[cmd_q.carrier]) begin
        params_loaded_q[cmd_cell_q] <= 1'b1;
        params_gen_q[cmd_cell_q] <= cmd_q.gen;
        if (cmd_initial_q) begin
          params_q[cmd_cell_q].freq_old <= cmd_q.freq_word;
          params_q[cmd_cell_q].offset_old <= cmd_q.phase_offset;
          params_q[cmd_cell_q].freq_new <= cmd_q.freq_word;
          params_q[cmd_cell_q].offset_new <= cmd_q.phase_offset;
          params_q[cmd_cell_q].effective_index <= cmd_q.effective_index;
        end else begin
          params_q[cmd_cell_q].freq_old <= params_q[cmd_cell_q].freq_new;
          params_q[cmd_cell_q].offset_old <= params_q[cmd_cell_q].offset_new;
          params_q[cmd_cell_q].freq_new <= cmd_q.freq_word;
          params_q[cmd_cell_q].offset_new <= params_q[cmd_cell_q].offset_new + cmd_offset_q;
          params_q[cmd_cell_q].effective_index <= cmd_q.effective_index;
        end
      end
      for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
        if (soft_reset_i[cell_index/NUM_ENTRIES]) params_loaded_q[cell_index] <= 1'b0;
      end
    end
  end

  assign params_o = params_q;

endmodule
