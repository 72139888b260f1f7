module hoh_track_queue
  import hoh_pkg::*;
  import hoh_track_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = NUM_CARRIERS_MAX,
    parameter int unsigned NUM_ENTRIES = ENTRIES_PER_CARRIER_MAX,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES,
    localparam int unsigned CELL_IDX_W = $clog2(NUM_CELLS)
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic [            NUM_CARRIERS-1:0]            soft_reset_i,
    input logic [NUM_CARRIERS*NUM_ENTRIES-1:0][GEN_W-1:0] entry_gen_i,

    input  logic                        load_valid_i,
    output logic                        load_ready_o,
    input  logic        [CARRIER_W-1:0] load_carrier_i,
    input  logic        [  ENTRY_W-1:0] load_entry_i,
    input  logic        [    GEN_W-1:0] load_gen_i,
    input  logic        [  INDEX_W-1:0] load_frame_start_i,
    input  logic        [   FRAC_W-1:0] load_frame_frac_i,
    input  logic signed [   FREQ_W-1:0] load_freq_i,
    input  logic signed [    IFO_W-1:0] load_ifo_i,
    input  logic        [  PHASE_W-1:0] load_freq_word_i,
    input  hoh_lock_e                   load_lock_i,

    input  logic      meas_valid_i,
    output logic      meas_ready_o,
    input  hoh_meas_t meas_i,

    input  logic      coast_valid_i,
    output logic      coast_take_o,
    input  hoh_meas_t coast_i,

    output logic          loop_cmd_valid_o,
    input  logic          loop_cmd_ready_i,
    output hoh_loop_cmd_t loop_cmd_o,

    // sequencer side
    input  logic                              sequence_idle_i,
    input  logic                              sequence_push_i,
    input  logic             [CELL_IDX_W-1:0] sequence_cell_i,
    input  hoh_loop_cmd_t                     sequence_cmd_i,
    input  hoh_track_state_t                  sequence_state_i,
    output logic                              cmd_ready_o,
    output logic                              head_valid_o,
    output logic                              head_take_o,
    output hoh_meas_t                         head_o,
    output logic                              head_coast_o,
    output logic             [CELL_IDX_W-1:0] head_cell_o,
    output logic                              head_stale_o,
    output logic                              state_read_o,
    output hoh_track_state_t                  state_o
);

  localparam int unsigned STATE_W = $bits(hoh_track_state_t);
  localparam int unsigned MEAS_W = $bits(hoh_meas_t);
  localparam int unsigned CMD_W = $bits(hoh_loop_cmd_t);
  localparam int unsigned MEAS_DEPTH = NUM_CELLS;
  localparam int unsigned CMD_DEPTH = 4;

  function automatic logic [CELL_IDX_W-1:0] cell_of(logic [CARRIER_W-1:0] carrier,
                                                    logic [ENTRY_W-1:0] entry);
    return CELL_IDX_W'(carrier) * CELL_IDX_W'(NUM_ENTRIES) + CELL_IDX_W'(entry);
  endfunction

  // the queue levels are not needed
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(MEAS_DEPTH+1)-1:0] meas_level;
  logic [$clog2(CMD_DEPTH+1)-1:0] cmd_level;
  // verilator lint_on UNUSEDSIGNAL

  // Measurement queue, one place a cell. A cell's next measurement comes at least one slot less
  // the record latency later, and the loop serves every cell in a small part of that, so no more
  // can wait (the path checker asserts it). The estimator has no ready to wait on.
  logic [MEAS_W-1:0] meas_out_data;
  logic meas_out_valid;

  hoh_fifo #(
      .WIDTH(MEAS_W),
      .DEPTH(MEAS_DEPTH)
  ) u_meas_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_i    (1'b0),
      .in_valid_i (meas_valid_i),
      .in_ready_o (meas_ready_o),
      .in_data_i  (meas_i),
      .out_valid_o(meas_out_valid),
      .out_ready_i(head_take_o && !coast_valid_i),
      .out_data_o (meas_out_data),
      .level_o    (meas_level)
  );

  // A masked slot goes ahead of the queue. A measurement of the same cell can only be of a later
  // slot, and arrives about a slot after it.
  assign head_valid_o = coast_valid_i || meas_out_valid;
  assign head_coast_o = coast_valid_i;
  assign head_o = coast_valid_i ? coast_i : hoh_meas_t'(meas_out_data);
  assign coast_take_o = head_take_o && coast_valid_i;

  // command queue
  logic cmd_push;
  hoh_loop_cmd_t cmd_push_data;
  logic [CMD_W-1:0] cmd_out_data;

  hoh_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_i    (1'b0),
      .in_valid_i (cmd_push),
      .in_ready_o (cmd_ready_o),
      .in_data_i  (cmd_push_data),
      .out_valid_o(loop_cmd_valid_o),
      .out_ready_i(loop_cmd_ready_i),
      .out_data_o (cmd_out_data),
      .level_o    (cmd_level)
  );

  assign loop_cmd_o = hoh_loop_cmd_t'(cmd_out_data);

  // state register file
  logic state_wr_en;
  logic [CELL_IDX_W-1:0] state_wr_addr;
  hoh_track_state_t state_wr_data;
  logic [STATE_W-1:0] state_rd_data;

  hoh_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(STATE_W)
  ) u_state (
      .clk      (clk),
      .wr_en_i  (state_wr_en),
      .wr_addr_i(state_wr_addr),
      .wr_data_i(state_wr_data),
      .rd_en_i  (state_read_o),
      .rd_addr_i(head_cell_o),
      .rd_data_o(state_rd_data)
  );

  assign state_o = hoh_track_state_t'(state_rd_data);

  // A load is written to the state memory and the command queue one cycle after it is taken,
  // from registers, because the load request fans out to every write-data bit.
  logic load_take;
  logic load_pending_q;
  logic [CELL_IDX_W-1:0] load_cell_q;
  hoh_track_state_t load_state_q;
  hoh_loop_cmd_t load_cmd_q;
  logic [NUM_CELLS-1:0] active_q;
  logic [NUM_CELLS-1:0][GEN_W-1:0] loaded_gen_q;

  // head measurement checks
  assign head_cell_o = cell_of(head_o.carrier, head_o.entry);
  assign head_stale_o = !active_q[head_cell_o] || loaded_gen_q[head_cell_o] != head_o.gen ||
      entry_gen_i[head_cell_o] != head_o.gen || soft_reset_i[head_o.carrier];
  assign load_ready_o = rst_n && sequence_idle_i && cmd_ready_o && !load_pending_q;
  assign load_take = load_valid_i && load_ready_o;
  assign head_take_o = sequence_idle_i && !load_valid_i && !load_pending_q && head_valid_o;
  assign state_read_o = head_take_o && !head_stale_o;

  // command and state writes
  always_comb begin
    cmd_push = sequence_push_i;
    cmd_push_data = sequence_cmd_i;
    state_wr_en = sequence_push_i && cmd_ready_o;
    state_wr_addr = sequence_cell_i;
    state_wr_data = sequence_state_i;
    if (load_pending_q) begin
      cmd_push = 1'b1;
      cmd_push_data = load_cmd_q;
      state_wr_en = 1'b1;
      state_wr_addr = load_cell_q;
      state_wr_data = load_state_q;
    end
  end

  // load registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_pending_q <= 1'b0;
      load_cell_q <= '0;
      load_state_q <= '0;
      load_cmd_q <= '0;
    end else begin
      load_pending_q <= load_take;
      if (load_take) begin
        hoh_track_state_t state;
        hoh_loop_cmd_t command;
        state = '0;
        state.timing = {load_frame_start_i, load_frame_frac_i, (TIMING_FRAC_W - FRAC_W)'(0)};
        state.freq = OFFSET_W'(load_freq_i) <<< (OFFSET_FRAC_W - 16);
        state.freq_word = load_freq_word_i;
        state.ifo = load_ifo_i;
        state.lock = load_lock_i;
        command = '0;
        command.carrier = load_carrier_i;
        command.entry = load_entry_i;
        command.gen = load_gen_i;
        command.set_timing = 1'b1;
        command.set_freq = 1'b1;
        command.frame_start = load_frame_start_i;
        command.frame_frac = load_frame_frac_i;
        command.freq_word = load_freq_word_i;
        command.effective_index = load_frame_start_i;
        load_cell_q  <= cell_of(load_carrier_i, load_entry_i);
        load_state_q <= state;
        load_cmd_q   <= command;
      end
    end
  end

  // loaded cells
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
      loaded_gen_q <= '0;
    end else begin
      for (int index = 0; index < NUM_CELLS; index++) begin
        if (soft_reset_i[index/NUM_ENTRIES]) active_q[index] <= 1'b0;
      end
      if (load_take && !soft_reset_i[load_carrier_i]) begin
        active_q[cell_of(load_carrier_i, load_entry_i)] <= 1'b1;
        loaded_gen_q[cell_of(load_carrier_i, load_entry_i)] <= load_gen_i;
      end
    end
  end

endmodule
