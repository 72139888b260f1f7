module hoh_cell_table
  import hoh_pkg::*;
  import hoh_ctrl_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = NUM_CARRIERS_MAX,
    parameter int unsigned NUM_ENTRIES = ENTRIES_PER_CARRIER_MAX,
    parameter bit SERVING_ENTRY = 1'b0,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES,
    localparam int unsigned CELL_IDX_W = $clog2(NUM_CELLS),
    localparam int unsigned ENTRY_BITS = $clog2(NUM_ENTRIES)
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [NUM_CARRIERS-1:0]                carrier_active_i,
    input logic [NUM_CARRIERS-1:0]                timebase_frame_wrap_i,
    input logic [NUM_CARRIERS-1:0][TIMEOUT_W-1:0] regs_pending_timeout_i,

    // firmware commands
    input  logic                         regs_cmd_valid_i,
    output logic                         table_cmd_ready_o,
    input  hoh_fw_cmd_t                  regs_cmd_i,
    output logic                         table_cmd_done_o,
    output logic            [CELL_W-1:0] table_cmd_cell_o,
    output hoh_cmd_status_t              table_cmd_status_o,

    // hardware transitions from the confirmation sequence
    input  logic                     confirm_hw_valid_i,
    output logic                     table_hw_ready_o,
    input  hoh_hw_req_t              confirm_hw_i,
    output logic                     table_hw_done_o,
    output logic                     table_hw_ok_o,
    output logic        [CELL_W-1:0] table_hw_cell_o,

    // loop results
    input logic                        track_valid_i,
    input logic        [CARRIER_W-1:0] track_carrier_i,
    input logic        [  ENTRY_W-1:0] track_entry_i,
    input logic        [    GEN_W-1:0] track_gen_i,
    input logic        [  INDEX_W-1:0] track_frame_start_i,
    input logic        [   FRAC_W-1:0] track_frame_frac_i,
    input logic signed [   FREQ_W-1:0] track_freq_offset_i,
    input hoh_lock_e                   track_lock_i,

    // initial load of a tracked entry into the loops
    output logic [ NUM_CELLS-1:0] table_load_req_o,
    input  logic                  load_done_i,
    input  logic [CELL_IDX_W-1:0] load_done_cell_i,

    // table and events
    output hoh_entry_t [   NUM_CELLS-1:0] table_entries_o,
    output logic       [   NUM_CELLS-1:0] table_freed_o,
    output logic                          table_irq_pending_o,
    output logic                          table_irq_lost_o,
    output logic                          table_irq_timeout_o,
    output logic       [NUM_CARRIERS-1:0] table_confirm_start_o,
    output logic       [NUM_CARRIERS-1:0] table_confirm_reject_o,
    output logic       [NUM_CARRIERS-1:0] table_pending_timeout_o,
    output logic       [NUM_CARRIERS-1:0] table_command_reject_o,
    output logic                          table_apply_valid_o,
    output logic       [      CELL_W-1:0] table_apply_cell_o
);

  function automatic int unsigned cell_index(logic [CARRIER_W-1:0] carrier,
                                             logic [ENTRY_W-1:0] entry);
    return (int'(carrier) << ENTRY_BITS) | int'(entry[ENTRY_BITS-1:0]);
  endfunction

  function automatic int unsigned carrier_of(int unsigned index);
    return index >> ENTRY_BITS;
  endfunction

  function automatic logic [CELL_W-1:0] cell_number(int unsigned index);
    return CELL_W'((carrier_of(index) << ENTRY_W) | (index & (NUM_ENTRIES - 1)));
  endfunction

  // identity modulo 3 from alternating bit sums, to avoid a divide
  function automatic logic [1:0] root_of(logic [CELL_ID_W-1:0] cell_id);
    logic [3:0] even;
    logic [3:0] odd;
    logic [5:0] folded;
    even = '0;
    odd  = '0;
    for (int bit_index = 0; bit_index < CELL_ID_W; bit_index += 2) even += 4'(cell_id[bit_index]);
    for (int bit_index = 1; bit_index < CELL_ID_W; bit_index += 2) odd += 4'(cell_id[bit_index]);
    folded = 6'(even) + 6'd12 - 6'(odd);
    for (int step = 0; step < 7; step++) if (folded >= 6'd3) folded -= 6'd3;
    return folded[1:0];
  endfunction

  hoh_entry_t [NUM_CELLS-1:0] entry_q;
  logic [NUM_CELLS-1:0][TIMEOUT_W-1:0] frames_q;
  logic [NUM_CELLS-1:0] timeout_req_q;
  logic [NUM_CELLS-1:0] lost_req_q;
  logic [NUM_CELLS-1:0] regain_req_q;
  logic [NUM_CELLS-1:0] load_req_q;
  logic [NUM_CARRIERS-1:0] active_q;

  // one operation per cycle: internal requests, then confirmation, then firmware
  typedef struct packed {
    logic        valid;
    logic        firmware;
    hoh_hw_op_e  hw_op;
    hoh_fw_cmd_t fw;
    hoh_hw_req_t hw;
  } op_t;

  op_t op_q;
  logic [NUM_CELLS-1:0] internal_req;
  logic internal_any;
  logic [CELL_IDX_W-1:0] internal_cell;
  hoh_hw_op_e internal_op;

  always_comb begin
    internal_req  = timeout_req_q | lost_req_q | regain_req_q;
    internal_any  = |internal_req;
    internal_cell = '0;
    internal_op   = HW_NONE;
    for (int index = NUM_CELLS - 1; index >= 0; index--) begin
      if (internal_req[index]) begin
        internal_cell = CELL_IDX_W'(index);
        internal_op   = timeout_req_q[index] ? HW_TIMEOUT : lost_req_q[index] ? HW_LOST : HW_REGAIN;
      end
    end
  end

  assign table_hw_ready_o  = rst_n && !internal_any;
  assign table_cmd_ready_o = rst_n && !internal_any && !confirm_hw_valid_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_q <= '0;
    end else begin
      op_q.valid <= internal_any || confirm_hw_valid_i || regs_cmd_valid_i;
      op_q.firmware <= !internal_any && !confirm_hw_valid_i;
      op_q.fw <= regs_cmd_i;
      if (internal_any) begin
        op_q.hw_op <= internal_op;
        op_q.hw.op <= internal_op;
        op_q.hw.target <= cell_number(int'(internal_cell));
        op_q.hw.gen <= entry_q[internal_cell].gen;
        op_q.hw.params <= '0;
      end else begin
        op_q.hw_op <= confirm_hw_i.op;
        op_q.hw <= confirm_hw_i;
      end
    end
  end

  // operation applied against the live table
  logic [CELL_W-1:0] op_cell;
  logic [CARRIER_W-1:0] op_carrier;
  logic [ENTRY_W-1:0] op_entry;
  logic [CELL_IDX_W-1:0] op_index;
  hoh_entry_t op_entry_now;
  logic op_active;
  logic op_gen_match;
  logic [CELL_ID_W-1:0] op_identity;
  logic identity_held;
  hoh_cmd_status_t fw_status;
  logic hw_ok;
  hoh_entry_t op_entry_next;
  logic op_free;
  logic op_irq_pending;
  logic op_irq_lost;
  logic op_irq_timeout;
  logic op_confirm_start;
  logic op_confirm_reject;
  logic op_timeout;
  logic op_load;

  assign op_cell = op_q.firmware ? op_q.fw.target : op_q.hw.target;
  assign op_carrier = op_cell[CELL_W-1-:CARRIER_W];
  assign op_entry = op_cell[ENTRY_W-1:0];

  always_comb begin
    op_index = CELL_IDX_W'(cell_index(op_carrier, op_entry));
    op_entry_now = entry_q[op_index];
    op_active = active_q[op_carrier] && carrier_active_i[op_carrier];
    op_gen_match = op_entry_now.gen == (op_q.firmware ? op_q.fw.gen : op_q.hw.gen);
    op_identity = op_q.firmware ? op_q.fw.params.cell_id : op_q.hw.params.cell_id;
    identity_held = 1'b0;
    for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
      if (entry != int'(op_entry) && !(entry_q[cell_index(
              op_carrier, ENTRY_W'(entry)
          )].state inside {CELL_FREE, CELL_CONFIRM}) && entry_q[cell_index(
              op_carrier, ENTRY_W'(entry)
          )].params.cell_id == op_identity) begin
        identity_held = 1'b1;
      end
    end

    fw_status = '{result: RESULT_ACCEPTED, op: op_q.fw.op, reason: REASON_NONE};
    hw_ok = 1'b0;
    op_entry_next = op_entry_now;
    op_free = 1'b0;
    op_irq_pending = 1'b0;
    op_irq_lost = 1'b0;
    op_irq_timeout = 1'b0;
    op_confirm_start = 1'b0;
    op_confirm_reject = 1'b0;
    op_timeout = 1'b0;
    op_load = 1'b0;

    if (op_q.firmware) begin
      if (!op_active) begin
        fw_status.reason = REASON_STOPPED;
      end else if (!op_gen_match) begin
        fw_status.reason = REASON_GENERATION;
      end else begin
        case (op_q.fw.op)
          OP_SEED: begin
            if (op_entry_now.state != CELL_FREE) begin
              fw_status.reason = REASON_STATE;
            end else if (identity_held) begin
              fw_status.reason = REASON_IDENTITY;
            end else begin
              op_entry_next.state = CELL_PENDING;
              op_entry_next.params = op_q.fw.params;
              op_entry_next.root = root_of(op_q.fw.params.cell_id);
              op_entry_next.ifo = freq_ifo(op_q.fw.params.freq);
              op_entry_next.lock = LOCK_ACQUIRING;
            end
          end
          OP_TABLE_READY: begin
            if (op_entry_now.state != CELL_PENDING) begin
              fw_status.reason = REASON_STATE;
            end else begin
              op_entry_next.state = CELL_TRACK;
              op_entry_next.lock = LOCK_ACQUIRING;
              op_load = 1'b1;
            end
          end
          OP_DROP: begin
            if (op_entry_now.state == CELL_FREE) begin
              fw_status.reason = REASON_STATE;
            end else begin
              op_free = 1'b1;
            end
          end
          default: fw_status.reason = REASON_STATE;
        endcase
      end
      if (fw_status.reason != REASON_NONE) fw_status.result = RESULT_REJECTED;
    end else if (op_gen_match) begin
      case (op_q.hw_op)
        HW_TAKE: begin
          if (op_entry_now.state == CELL_FREE && op_active &&
              !(SERVING_ENTRY && op_entry == '0)) begin
            hw_ok = 1'b1;
            op_entry_next.state = CELL_CONFIRM;
            op_entry_next.params = '0;
            op_entry_next.root = op_q.hw.params.cell_id[1:0];
            op_entry_next.lock = LOCK_ACQUIRING;
            op_confirm_start = 1'b1;
          end
        end
        HW_PASS: begin
          if (op_entry_now.state == CELL_CONFIRM && identity_held) begin
            op_free = 1'b1;
            op_confirm_reject = 1'b1;
          end else if (op_entry_now.state == CELL_CONFIRM) begin
            hw_ok = 1'b1;
            op_entry_next.state = CELL_PENDING;
            op_entry_next.params = op_q.hw.params;
            op_entry_next.ifo = freq_ifo(op_q.hw.params.freq);
            op_irq_pending = 1'b1;
          end
        end
        HW_FAIL: begin
          if (op_entry_now.state == CELL_CONFIRM) begin
            hw_ok = 1'b1;
            op_free = 1'b1;
            op_confirm_reject = 1'b1;
          end
        end
        HW_TIMEOUT: begin
          if (op_entry_now.state == CELL_PENDING) begin
            hw_ok = 1'b1;
            op_free = 1'b1;
            op_irq_timeout = 1'b1;
            op_timeout = 1'b1;
          end
        end
        HW_LOST: begin
          if (op_entry_now.state == CELL_TRACK) begin
            hw_ok = 1'b1;
            op_entry_next.state = CELL_LOST;
            op_entry_next.lock = LOCK_LOST;
            op_irq_lost = 1'b1;
          end
        end
        HW_REGAIN: begin
          if (op_entry_now.state == CELL_LOST) begin
            hw_ok = 1'b1;
            op_entry_next.state = CELL_TRACK;
            op_entry_next.lock = LOCK_LOCKED;
          end
        end
        default: hw_ok = 1'b0;
      endcase
    end

    if (op_free) begin
      op_entry_next.state = CELL_FREE;
      op_entry_next.gen   = op_entry_now.gen + 1'b1;
      op_entry_next.lock  = LOCK_ACQUIRING;
    end
  end

  logic apply;
  assign apply = op_q.valid && (op_q.firmware ? fw_status.result == RESULT_ACCEPTED : 1'b1);

  // table state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < NUM_CELLS; index++) begin
        entry_q[index] <= '0;
      end
      frames_q <= '0;
      timeout_req_q <= '0;
      lost_req_q <= '0;
      regain_req_q <= '0;
      load_req_q <= '0;
      active_q <= '0;
    end else begin
      active_q <= carrier_active_i;

      if (apply) begin
        entry_q[op_index] <= op_entry_next;
        if (op_entry_next.state != op_entry_now.state) frames_q[op_index] <= '0;
        if (op_load) load_req_q[op_index] <= 1'b1;
        if (op_free) load_req_q[op_index] <= 1'b0;
      end
      // an internal request leaves its bit when it enters the pipeline
      if (internal_any) begin
        if (internal_op == HW_TIMEOUT) timeout_req_q[internal_cell] <= 1'b0;
        if (internal_op == HW_LOST) lost_req_q[internal_cell] <= 1'b0;
        if (internal_op == HW_REGAIN) regain_req_q[internal_cell] <= 1'b0;
      end

      // pending timeout in frame wraps
      for (int index = 0; index < NUM_CELLS; index++) begin
        if (timebase_frame_wrap_i[carrier_of(
                index
            )] && entry_q[index].state == CELL_PENDING &&
                !(apply && op_index == CELL_IDX_W'(index)) && !timeout_req_q[index]) begin
          frames_q[index] <= frames_q[index] + 1'b1;
          if (frames_q[index] + 1'b1 >= regs_pending_timeout_i[carrier_of(index)]) begin
            timeout_req_q[index] <= 1'b1;
          end
        end
      end

      // lock state and timing from the loops
      if (track_valid_i) begin
        for (int index = 0; index < NUM_CELLS; index++) begin
          if (index == cell_index(
                  track_carrier_i, track_entry_i
              ) && track_gen_i == entry_q[index].gen && entry_q[index].state inside {
                  CELL_TRACK, CELL_LOST} && !(apply && op_index == CELL_IDX_W'(index))) begin
            entry_q[index].params.frame_start <= track_frame_start_i;
            entry_q[index].params.frame_frac <= track_frame_frac_i;
            entry_q[index].params.freq <= track_freq_offset_i;
            entry_q[index].lock <= (entry_q[index].state == CELL_LOST &&
                                    track_lock_i != LOCK_LOCKED) ? LOCK_LOST : track_lock_i;
            if (entry_q[index].state == CELL_TRACK && track_lock_i == LOCK_LOST) begin
              lost_req_q[index] <= 1'b1;
            end
            if (entry_q[index].state == CELL_LOST && track_lock_i == LOCK_LOCKED) begin
              regain_req_q[index] <= 1'b1;
            end
          end
        end
      end

      if (load_done_i) load_req_q[load_done_cell_i] <= 1'b0;

      // a carrier that stops frees all its entries once
      for (int index = 0; index < NUM_CELLS; index++) begin
        if (active_q[carrier_of(index)] && !carrier_active_i[carrier_of(index)]) begin
          entry_q[index].state <= CELL_FREE;
          entry_q[index].gen <= (apply && op_index == CELL_IDX_W'(index)) ? op_entry_next.gen + 1'b1 :
              entry_q[index].gen + 1'b1;
          entry_q[index].lock <= LOCK_ACQUIRING;
          frames_q[index] <= '0;
          timeout_req_q[index] <= 1'b0;
          lost_req_q[index] <= 1'b0;
          regain_req_q[index] <= 1'b0;
          load_req_q[index] <= 1'b0;
        end
      end
    end
  end

  assign table_load_req_o = load_req_q;

  // results and events, one cycle after the operation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_cmd_done_o <= 1'b0;
      table_cmd_cell_o <= '0;
      table_cmd_status_o <= '0;
      table_hw_done_o <= 1'b0;
      table_hw_ok_o <= 1'b0;
      table_hw_cell_o <= '0;
      table_freed_o <= '0;
      table_irq_pending_o <= 1'b0;
      table_irq_lost_o <= 1'b0;
      table_irq_timeout_o <= 1'b0;
      table_confirm_start_o <= '0;
      table_confirm_reject_o <= '0;
      table_pending_timeout_o <= '0;
      table_command_reject_o <= '0;
      table_apply_valid_o <= 1'b0;
      table_apply_cell_o <= '0;
    end else begin
      table_cmd_done_o <= op_q.valid && op_q.firmware;
      table_cmd_cell_o <= op_cell;
      table_cmd_status_o <= fw_status;
      table_hw_done_o <= op_q.valid && !op_q.firmware && op_q.hw_op inside {HW_TAKE, HW_PASS,
                                                                               HW_FAIL};
      table_hw_ok_o <= hw_ok;
      table_hw_cell_o <= op_cell;
      table_apply_valid_o <= op_q.valid;
      table_apply_cell_o <= op_cell;
      for (int index = 0; index < NUM_CELLS; index++) begin
        table_freed_o[index] <= (apply && op_free && op_index == CELL_IDX_W'(index)) ||
            (active_q[carrier_of(index)] && !carrier_active_i[carrier_of(index)]);
      end
      table_irq_pending_o <= apply && op_irq_pending;
      table_irq_lost_o <= apply && op_irq_lost;
      table_irq_timeout_o <= apply && op_irq_timeout;
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        table_confirm_start_o[carrier] <= apply && op_confirm_start && op_carrier == CARRIER_W'(carrier);
        table_confirm_reject_o[carrier] <= apply && op_confirm_reject &&
            op_carrier == CARRIER_W'(carrier);
        table_pending_timeout_o[carrier] <= apply && op_timeout && op_carrier == CARRIER_W'(carrier);
        table_command_reject_o[carrier] <= op_q.valid && op_q.firmware &&
            fw_status.result == RESULT_REJECTED && op_carrier == CARRIER_W'(carrier);
      end
    end
  end

  assign table_entries_o = entry_q;

endmodule
