// a checker reads only the parts of the bound module's buses that its properties need
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module hoh_loop_params_chk
  import hoh_pkg::*;
  import hoh_sched_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 2,
    parameter int unsigned NUM_ENTRIES = 8,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES,
    localparam int unsigned CELL_IDX_W = $clog2(NUM_CELLS)
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic            [NUM_CARRIERS-1:0]              soft_reset_i,
    input logic            [             2:0]              cmd_state_q,
    input hoh_loop_cmd_t                                   cmd_q,
    input logic            [  CELL_IDX_W-1:0]              cmd_cell_q,
    input logic                                            cmd_initial_q,
    input logic                                            cmd_armed_q,
    input logic            [     INDEX_W-1:0]              cmd_index_q,
    input logic            [   NUM_CELLS-1:0][INDEX_W-1:0] cell_open_i,
    input logic            [   NUM_CELLS-1:0][INDEX_W-1:0] cell_made_end_i,
    input hoh_rot_params_t [   NUM_CELLS-1:0]              params_q
);

  localparam logic [2:0] STATE_PLACE = 3'd2;
  localparam logic [2:0] STATE_MULTIPLY = 3'd3;
  localparam logic [2:0] STATE_WRITE = 3'd5;

  function automatic logic earlier(logic [INDEX_W-1:0] first, logic [INDEX_W-1:0] second);
    logic [INDEX_W-1:0] distance;
    distance = first - second;
    return distance[INDEX_W-1];
  endfunction

  function automatic logic [INDEX_W-1:0] latest(logic [INDEX_W-1:0] first,
                                                logic [INDEX_W-1:0] second);
    return earlier(first, second) ? second : first;
  endfunction

  // a command acts at its own index, or when its cell is being visited, at the first index after
  // the open slot and the windows already made
  logic [INDEX_W-1:0] placed_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) placed_q <= '0;
    else if (cmd_state_q == STATE_PLACE) begin
      placed_q <= latest(latest(cmd_q.effective_index, cell_open_i[cmd_cell_q]),
                         cell_made_end_i[cmd_cell_q]);
    end
  end

  named_index_a :
  assert property (@(posedge clk) rst_n && cmd_state_q == STATE_MULTIPLY |->
      cmd_index_q == (cmd_armed_q ? placed_q : cmd_q.effective_index));

  // the written set and the set before it
  logic write_q;
  logic initial_q;
  logic [CELL_IDX_W-1:0] cell_q;
  logic [PHASE_W-1:0] word_q;
  logic [PHASE_W-1:0] offset_q;
  logic [INDEX_W-1:0] index_q;
  hoh_rot_params_t before_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= 1'b0;
      initial_q <= 1'b0;
      cell_q <= '0;
      word_q <= '0;
      offset_q <= '0;
      index_q <= '0;
      before_q <= '0;
    end else begin
      write_q <= cmd_state_q == STATE_WRITE && cmd_q.set_freq && !soft_reset_i[cmd_q.carrier];
      initial_q <= cmd_initial_q;
      cell_q <= cmd_cell_q;
      word_q <= cmd_q.freq_word;
      offset_q <= cmd_q.phase_offset;
      index_q <= cmd_index_q;
      before_q <= params_q[cmd_cell_q];
    end
  end

  hoh_rot_params_t written;
  logic [PHASE_W-1:0] phase_new;
  logic [PHASE_W-1:0] phase_before;
  assign written = params_q[cell_q];
  assign phase_new = word_q * index_q[PHASE_W-1:0] + written.offset_new;
  assign phase_before = before_q.freq_new * index_q[PHASE_W-1:0] + before_q.offset_new;

  word_at_index_a :
  assert property (@(posedge clk) rst_n && write_q |->
      written.freq_new == word_q && written.effective_index == index_q);

  first_set_a :
  assert property (@(posedge clk) rst_n && write_q && initial_q |->
      written.freq_old == word_q && written.offset_old == offset_q &&
      written.offset_new == offset_q);

  // the new word takes over at its index with the phase the old word had reached there
  phase_continues_a :
  assert property (@(posedge clk) rst_n && write_q && !initial_q |->
      written.freq_old == before_q.freq_new && written.offset_old == before_q.offset_new &&
      phase_new == phase_before);

endmodule

bind hoh_loop_params hoh_loop_params_chk #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .NUM_ENTRIES (NUM_ENTRIES)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .soft_reset_i   (soft_reset_i),
    .cmd_state_q    (3'(cmd_state_q)),
    .cmd_q          (cmd_q),
    .cmd_cell_q     (cmd_cell_q),
    .cmd_initial_q  (cmd_initial_q),
    .cmd_armed_q    (cmd_armed_q),
    .cmd_index_q    (cmd_index_q),
    .cell_open_i    (cell_open_i),
    .cell_made_end_i(cell_made_end_i),
    .params_q       (params_q)
);
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
