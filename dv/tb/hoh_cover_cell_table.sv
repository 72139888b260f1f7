// Cell-table transitions, firmware commands in every state and the rows of the interface
// manual's table of cell-table meetings. A command meets a hardware transition when it waits in
// the cycle in which the transition enters the pipeline.
module hoh_cover_cell_table
  import hoh_pkg::*;
  import hoh_ctrl_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 2,
    parameter int unsigned NUM_ENTRIES = 8,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES,
    localparam int unsigned CELL_IDX_W = $clog2(NUM_CELLS),
    localparam int unsigned ENTRY_BITS = $clog2(NUM_ENTRIES)
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             command_valid,
    input logic                             command_ready,
    input hoh_fw_cmd_t                      command,
    input logic                             confirm_valid,
    input logic                             confirm_ready,
    input hoh_hw_req_t                      confirm,
    input logic            [ NUM_CELLS-1:0] internal_request,
    input logic            [CELL_IDX_W-1:0] internal_cell,
    input hoh_hw_op_e                       internal_op,
    input logic                             op_valid,
    input logic                             op_firmware,
    input hoh_cmd_op_e                      op_command,
    input hoh_cell_state_e                  op_state,
    input hoh_cmd_status_t                  op_status,
    input hoh_entry_t      [ NUM_CELLS-1:0] entries
);

  localparam string TRANSITIONS[10] = '{
      "free_to_confirm",
      "confirm_to_free",
      "confirm_to_pending",
      "pending_to_free",
      "pending_to_track",
      "free_to_pending",
      "track_to_lost",
      "lost_to_track",
      "track_to_free",
      "lost_to_free"
  };
  localparam string COMMANDS[3] = '{"seed", "table_ready", "drop"};
  localparam string STATES[5] = '{"free", "confirm", "pending", "track", "lost"};

  function automatic string state_name(hoh_cell_state_e state);
    case (state)
      CELL_FREE: return "free";
      CELL_CONFIRM: return "confirm";
      CELL_PENDING: return "pending";
      CELL_TRACK: return "track";
      CELL_LOST: return "lost";
      default: return "other";
    endcase
  endfunction

  localparam string ROWS[11] = '{
      "meet_drop_confirm_pass",
      "meet_drop_confirm_fail",
      "meet_drop_pending_timeout",
      "meet_drop_track_lost",
      "meet_seed_confirm_take",
      "seed_not_free",
      "meet_seed_identity_other_entry",
      "table_ready_not_pending",
      "meet_table_ready_pending_timeout",
      "command_carrier_stopped",
      "hardware_ops_one_cycle"
  };

  initial begin
    foreach (ROWS[row]) hoh_cover_pkg::declare(ROWS[row]);
    foreach (TRANSITIONS[index]) hoh_cover_pkg::declare({"cell_", TRANSITIONS[index]});
    foreach (COMMANDS[command]) begin
      foreach (STATES[state])
      hoh_cover_pkg::declare({"command_", COMMANDS[command], "_in_", STATES[state]});
    end
  end

  covergroup command_cg with function sample (hoh_cmd_op_e command, hoh_cell_state_e state);
    command_cp: coverpoint command {bins command[] = {OP_SEED, OP_TABLE_READY, OP_DROP};}
    state_cp: coverpoint state {
      bins state[] = {CELL_FREE, CELL_CONFIRM, CELL_PENDING, CELL_TRACK, CELL_LOST};
    }
    command_cross: cross command_cp, state_cp;
  endgroup

  command_cg command_cover = new();

  // transitions, the entries walked only in a cycle in which some state changes
  hoh_cell_state_e [NUM_CELLS-1:0] state_now;
  hoh_cell_state_e [NUM_CELLS-1:0] state_q;

  for (genvar index = 0; index < NUM_CELLS; index++) begin : g_state
    assign state_now[index] = entries[index].state;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < int'(NUM_CELLS); index++) state_q[index] <= CELL_FREE;
    end else if (state_now != state_q) begin
      for (int index = 0; index < int'(NUM_CELLS); index++) begin
        state_q[index] <= state_now[index];
        if (state_now[index] != state_q[index]) begin
          hoh_cover_pkg::hit(
              {"cell_", state_name(state_q[index]), "_to_", state_name(state_now[index])});
        end
      end
    end
  end

  // firmware commands in every state
  always @(posedge clk) begin
    if (rst_n && op_valid && op_firmware && op_command != OP_NONE) begin
      hoh_cover_pkg::hit({"command_", COMMANDS[int'(op_command)-1], "_in_", state_name(op_state)});
      command_cover.sample(op_command, op_state);
    end
  end

  // the transition entering the pipeline this cycle
  logic hardware_valid;
  hoh_hw_op_e hardware_op;
  logic [CELL_W-1:0] hardware_target;
  logic command_waits;

  always_comb begin
    hardware_valid = |internal_request || (confirm_valid && confirm_ready);
    hardware_op = |internal_request ? internal_op : confirm.op;
    hardware_target = |internal_request ?
        CELL_W'(((int'(internal_cell) >> ENTRY_BITS) << ENTRY_W) |
                (int'(internal_cell) & (NUM_ENTRIES - 1))) : confirm.target;
    command_waits = command_valid && !command_ready && hardware_valid;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (command_waits && command.target == hardware_target) begin
        case ({
          command.op, hardware_op
        })
          {OP_DROP, HW_PASS} : hoh_cover_pkg::hit("meet_drop_confirm_pass");
          {OP_DROP, HW_FAIL} : hoh_cover_pkg::hit("meet_drop_confirm_fail");
          {OP_DROP, HW_TIMEOUT} : hoh_cover_pkg::hit("meet_drop_pending_timeout");
          {OP_DROP, HW_LOST} : hoh_cover_pkg::hit("meet_drop_track_lost");
          {OP_SEED, HW_TAKE} : hoh_cover_pkg::hit("meet_seed_confirm_take");
          {OP_TABLE_READY, HW_TIMEOUT} : hoh_cover_pkg::hit("meet_table_ready_pending_timeout");
          default: ;
        endcase
      end
      if (command_valid && command.op == OP_SEED && confirm_valid && confirm.op == HW_PASS &&
          command.target != confirm.target &&
          command.target[CELL_W-1-:CARRIER_W] == confirm.target[CELL_W-1-:CARRIER_W] &&
          command.params.cell_id == confirm.params.cell_id) begin
        hoh_cover_pkg::hit("meet_seed_identity_other_entry");
      end
      if (op_valid && op_firmware && op_status.reason == REASON_STATE) begin
        if (op_status.op == OP_SEED) hoh_cover_pkg::hit("seed_not_free");
        if (op_status.op == OP_TABLE_READY) hoh_cover_pkg::hit("table_ready_not_pending");
      end
      if (op_valid && op_firmware && op_status.reason == REASON_STOPPED)
        hoh_cover_pkg::hit("command_carrier_stopped");
      if ($countones(internal_request) > 1 || (|internal_request && confirm_valid)) begin
        hoh_cover_pkg::hit("hardware_ops_one_cycle");
      end
    end
  end

  final hoh_cover_pkg::print_once();

endmodule

bind hoh_cell_table hoh_cover_cell_table #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .NUM_ENTRIES (NUM_ENTRIES)
) cover_meetings (
    .clk             (clk),
    .rst_n           (rst_n),
    .command_valid   (regs_cmd_valid_i),
    .command_ready   (table_cmd_ready_o),
    .command         (regs_cmd_i),
    .confirm_valid   (confirm_hw_valid_i),
    .confirm_ready   (table_hw_ready_o),
    .confirm         (confirm_hw_i),
    .internal_request(internal_req),
    .internal_cell   (internal_cell),
    .internal_op     (internal_op),
    .op_valid        (op_q.valid),
    .op_firmware     (op_q.firmware),
    .op_command      (op_q.fw.op),
    .op_state        (op_entry_now.state),
    .op_status       (fw_status),
    .entries         (table_entries_o)
);
