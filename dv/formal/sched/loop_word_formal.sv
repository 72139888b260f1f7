module loop_word_formal
  import hoh_pkg::*;
  import hoh_sched_pkg::*;
  import formal_operand_pkg::*;
(
    input logic       clk,
    input logic       soft_reset,
    input logic [1:0] cell_gen,
    input logic [1:0] cell_old,
    input logic [1:0] cell_armed,
    input logic [1:0] cell_moving,
    input logic [7:0] cursor_bits,
    input logic [7:0] open_bits,
    input logic [7:0] made_end_bits,
    input logic       cmd_valid,
    input logic       cmd_entry,
    input logic       cmd_gen,
    input logic       cmd_set_timing,
    input logic       cmd_set_freq,
    input logic [2:0] cmd_word_bits,
    input logic [3:0] cmd_offset_bits,
    input logic [7:0] cmd_index_bits
);

  logic past_valid_q;
  initial past_valid_q = 1'b0;
  always_ff @(posedge clk) past_valid_q <= 1'b1;

  logic rst_n;
  assign rst_n = past_valid_q;

  hoh_loop_cmd_t cmd;
  logic [1:0][GEN_W-1:0] gens;
  logic [1:0][INDEX_W-1:0] cursors;
  logic [1:0][INDEX_W-1:0] opens;
  logic [1:0][INDEX_W-1:0] made_ends;

  always_comb begin
    cmd = '0;
    cmd.entry = ENTRY_W'(cmd_entry);
    cmd.gen = GEN_W'(cmd_gen);
    cmd.set_timing = cmd_set_timing;
    cmd.set_freq = cmd_set_freq;
    cmd.freq_word = spread_word(cmd_word_bits);
    cmd.phase_offset = spread_offset(cmd_offset_bits);
    cmd.effective_index = spread_index(cmd_index_bits);
    for (int entry = 0; entry < 2; entry++) begin
      gens[entry] = GEN_W'(cell_gen[entry]);
      cursors[entry] = spread_index(cursor_bits);
      opens[entry] = spread_index(open_bits);
      made_ends[entry] = spread_index(made_end_bits);
    end
  end

  logic ready;
  logic [1:0] passed;
  logic [1:0] mark_old;
  logic timing_valid;
  logic timing_cell;
  logic [INDEX_W-1:0] timing_frame_start;
  logic [FRAC_W-1:0] timing_frame_frac;
  logic [INDEX_W-1:0] timing_effective;
  logic [1:0] hold;
  hoh_rot_params_t [1:0] params;

  hoh_loop_params #(
      .NUM_CARRIERS(1),
      .NUM_ENTRIES (2)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .soft_reset_i        (soft_reset),
      .cell_gen_i          (gens),
      .carrier_backoff_i   (SPAN_W'(0)),
      .cell_old_i          (cell_old),
      .cell_cursor_i       (cursors),
      .cell_armed_i        (cell_armed),
      .cell_moving_i       (cell_moving),
      .cell_open_i         (opens),
      .cell_made_end_i     (made_ends),
      .cell_passed_o       (passed),
      .mark_old_o          (mark_old),
      .loop_cmd_valid_i    (cmd_valid),
      .loop_cmd_ready_o    (ready),
      .loop_cmd_i          (cmd),
      .timing_valid_o      (timing_valid),
      .timing_cell_o       (timing_cell),
      .timing_frame_start_o(timing_frame_start),
      .timing_frame_frac_o (timing_frame_frac),
      .timing_effective_o  (timing_effective),
      .cell_hold_o         (hold),
      .params_o            (params)
  );

  // while a command is placed, the generator's indices of its cell stay put
  logic [7:0] open_q;
  logic [7:0] made_end_q;
  always_ff @(posedge clk) begin
    open_q <= open_bits;
    made_end_q <= made_end_bits;
  end

  always_comb begin
    if (!rst_n) assume (!cmd_valid && !soft_reset);
    if (rst_n && dut.cmd_state_q != 3'd0) begin
      assume (open_bits == open_q);
      assume (made_end_bits == made_end_q);
    end
  end

  function automatic logic earlier(logic [INDEX_W-1:0] first, logic [INDEX_W-1:0] second);
    logic [INDEX_W-1:0] distance;
    distance = first - second;
    return distance[INDEX_W-1];
  endfunction

  function automatic logic [INDEX_W-1:0] latest(logic [INDEX_W-1:0] first,
                                                logic [INDEX_W-1:0] second);
    return earlier(first, second) ? second : first;
  endfunction

  // a write and the parameter set of its cell just before it
  logic write_q;
  logic initial_q;
  logic cell_q;
  logic [PHASE_W-1:0] word_q;
  logic [PHASE_W-1:0] offset_q;
  logic [INDEX_W-1:0] index_q;
  hoh_rot_params_t before_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q <= 1'b0;
    end else begin
      write_q <= dut.cmd_state_q == 3'd5 && dut.cmd_q.set_freq && !soft_reset;
      initial_q <= dut.cmd_initial_q;
      cell_q <= dut.cmd_cell_q;
      word_q <= dut.cmd_q.freq_word;
      offset_q <= dut.cmd_q.phase_offset;
      index_q <= dut.cmd_index_q;
      before_q <= params[dut.cmd_cell_q];
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && write_q) begin
      assert (params[cell_q].freq_new == word_q);
      assert (params[cell_q].effective_index == index_q);
      if (initial_q) begin
        assert (params[cell_q].freq_old == word_q);
        assert (params[cell_q].offset_old == offset_q);
        assert (params[cell_q].offset_new == offset_q);
      end else begin
        assert (params[cell_q].freq_old == before_q.freq_new);
        assert (params[cell_q].offset_old == before_q.offset_new);
        assert (word_q * index_q[PHASE_W-1:0] + params[cell_q].offset_new ==
                before_q.freq_new * index_q[PHASE_W-1:0] + before_q.offset_new);
      end
    end

    // the named index, or the first index after the open slot and the windows made
    if (rst_n && dut.cmd_state_q == 3'd3) begin
      if (!dut.cmd_armed_q) begin
        assert (dut.cmd_index_q == dut.cmd_q.effective_index);
      end else begin
        assert (dut.cmd_index_q == latest(latest(dut.cmd_q.effective_index, spread_index(open_q)),
                                          spread_index(made_end_q)));
      end
    end
  end

endmodule
