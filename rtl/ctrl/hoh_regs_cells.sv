module hoh_regs_cells
  import hoh_pkg::*;
  import hoh_ctrl_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = NUM_CARRIERS_MAX,
    parameter int unsigned NUM_ENTRIES = ENTRIES_PER_CARRIER_MAX,
    parameter bit SERVING_ENTRY = 1'b0,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES,
    localparam int unsigned ENTRY_BITS = $clog2(NUM_ENTRIES),
    localparam int unsigned WORD_W = AXIL_DATA_W
) (
    input logic clk,
    input logic rst_n,

    // register access, answered in the same cycle, and the cell and offset of the next access
    input  logic              acc_valid_i,
    input  logic              acc_write_i,
    input  logic [CELL_W-1:0] acc_cell_i,
    input  logic              acc_next_write_i,
    input  logic [       9:0] acc_next_aw_addr_i,
    input  logic [       9:0] acc_next_ar_addr_i,
    input  logic [WORD_W-1:0] acc_wdata_i,
    output logic              acc_error_o,
    output logic              acc_command_o,
    output logic [WORD_W-1:0] acc_rdata_o,

    // cell table
    input  hoh_entry_t      [NUM_CELLS-1:0] table_entries_i,
    input  logic                            table_cmd_done_i,
    input  logic            [   CELL_W-1:0] table_cmd_cell_i,
    input  hoh_cmd_status_t                 table_cmd_status_i,
    output hoh_fw_cmd_t                     regs_cmd_o
);

  localparam logic signed [WORD_W-1:0] FREQ_MIN = -32'sd2097152;
  localparam logic signed [WORD_W-1:0] FREQ_MAX = 32'sd2031616;

  logic [NUM_CELLS-1:0][WORD_W-1:0] seed_lo_q;
  logic [NUM_CELLS-1:0][23:0] seed_hi_q;
  logic [NUM_CELLS-1:0][WORD_W-1:0] seed_freq_q;
  logic [NUM_CELLS-1:0][25:0] seed_cfg_q;
  hoh_cmd_status_t [NUM_CELLS-1:0] status_q;
  logic [2:0][WORD_W-1:0] hold_q;

  // cell and register of the access, decoded one-hot from the next access
  typedef struct packed {
    logic status;
    logic timing_lo;
    logic timing_hi;
    logic freq;
    logic seed_lo;
    logic seed_hi;
    logic seed_freq;
    logic seed_cfg;
    logic command;
    logic command_status;
  } cell_select_t;

  function automatic cell_select_t select_of(logic [5:0] offset);
    cell_select_t select;
    select = '0;
    case (offset)
      6'h00:   select.status = 1'b1;
      6'h04:   select.timing_lo = 1'b1;
      6'h08:   select.timing_hi = 1'b1;
      6'h0C:   select.freq = 1'b1;
      6'h10:   select.seed_lo = 1'b1;
      6'h14:   select.seed_hi = 1'b1;
      6'h18:   select.seed_freq = 1'b1;
      6'h1C:   select.seed_cfg = 1'b1;
      6'h20:   select.command = 1'b1;
      6'h24:   select.command_status = 1'b1;
      default: ;
    endcase
    return select;
  endfunction

  // a cell number that names no present cell selects no cell and no register
  function automatic logic [NUM_CELLS-1:0] cell_of(logic [CELL_W-1:0] number);
    logic [NUM_CELLS-1:0] selected;
    selected = '0;
    for (int index = 0; index < NUM_CELLS; index++) begin
      selected[index] = number == CELL_W'(((index >> ENTRY_BITS) << ENTRY_W) |
                                      (index & (NUM_ENTRIES - 1)));
    end
    return selected;
  endfunction

  function automatic cell_select_t select_at(logic [9:0] addr);
    return |cell_of(addr[9:6]) ? select_of(addr[5:0]) : '0;
  endfunction

  cell_select_t select_q;
  logic [NUM_CELLS-1:0] cell_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_q <= '0;
      cell_q   <= '0;
    end else if (acc_next_write_i) begin
      cell_q   <= cell_of(acc_next_aw_addr_i[9:6]);
      select_q <= select_at(acc_next_aw_addr_i);
    end else begin
      cell_q   <= cell_of(acc_next_ar_addr_i[9:6]);
      select_q <= select_at(acc_next_ar_addr_i);
    end
  end

  // entry and seeds of the selected cell, zero for none
  hoh_entry_t entry;
  logic [WORD_W-1:0] seed_lo;
  logic [23:0] seed_hi;
  logic [WORD_W-1:0] seed_freq;
  logic [25:0] seed_cfg;
  hoh_cmd_status_t command_status;

  always_comb begin
    entry = '0;
    seed_lo = '0;
    seed_hi = '0;
    seed_freq = '0;
    seed_cfg = '0;
    command_status = '0;
    for (int index = 0; index < NUM_CELLS; index++) begin
      if (cell_q[index]) begin
        entry |= table_entries_i[index];
        seed_lo |= seed_lo_q[index];
        seed_hi |= seed_hi_q[index];
        seed_freq |= seed_freq_q[index];
        seed_cfg |= seed_cfg_q[index];
        command_status |= status_q[index];
      end
    end
  end

  logic known;
  logic writable;
  logic range_error;
  logic [WORD_W-1:0] rdata;
  logic [WORD_W-1:0] status_word;
  logic [WORD_W-1:0] timing_hi_word;

  always_comb begin
    status_word = {
      entry.params.dl_mask,
      entry.lock,
      SERVING_ENTRY && cell_q[0],
      entry.params.tdd,
      entry.params.extended_cp,
      entry.params.cell_id,
      entry.gen,
      1'b0,
      entry.state
    };
    timing_hi_word = {8'd0, entry.params.frame_frac, entry.params.frame_start[INDEX_W-1:32]};

    // an OR of the selected words, zero for an unknown offset or cell
    rdata = '0;
    if (select_q.status) rdata |= status_word;
    if (select_q.timing_lo) rdata |= hold_q[0];
    if (select_q.timing_hi) rdata |= hold_q[1];
    if (select_q.freq) rdata |= hold_q[2];
    if (select_q.seed_lo) rdata |= seed_lo;
    if (select_q.seed_hi) rdata |= {8'd0, seed_hi};
    if (select_q.seed_freq) rdata |= seed_freq;
    if (select_q.seed_cfg) rdata |= {6'd0, seed_cfg};
    if (select_q.command_status) begin
      rdata |= {25'd0, command_status.reason, command_status.op, command_status.result};
    end

    known = |select_q;
    writable = select_q.seed_lo || select_q.seed_hi || select_q.seed_freq || select_q.seed_cfg ||
        select_q.command;
    range_error = (select_q.seed_freq &&
                   ($signed(acc_wdata_i) < FREQ_MIN || $signed(acc_wdata_i) > FREQ_MAX)) ||
        (select_q.seed_cfg && acc_wdata_i[8:0] > 9'd503) ||
        (select_q.command && acc_wdata_i[1:0] == 2'd0);
  end

  logic write;
  assign write = acc_valid_i && acc_write_i && known && writable && !range_error;
  assign acc_error_o = !known || (acc_write_i && (!writable || range_error));
  assign acc_rdata_o = rdata;
  assign acc_command_o = write && select_q.command;

  // The SEED_CFG value is formed outside the write loop, because Verilator 5.052 drops some
  // upper bits of a concatenation written there to several cells.
  logic [25:0] seed_cfg_value;
  assign seed_cfg_value = {acc_wdata_i[25:16], 5'd0, acc_wdata_i[10:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_lo_q <= '0;
      seed_hi_q <= '0;
      seed_freq_q <= '0;
      seed_cfg_q <= '0;
      status_q <= '0;
      hold_q <= '0;
    end else begin
      for (int index = 0; index < NUM_CELLS; index++) begin
        if (write && cell_q[index]) begin
          if (select_q.seed_lo) seed_lo_q[index] <= acc_wdata_i;
          if (select_q.seed_hi) seed_hi_q[index] <= acc_wdata_i[23:0];
          if (select_q.seed_freq) seed_freq_q[index] <= acc_wdata_i;
          if (select_q.seed_cfg) seed_cfg_q[index] <= seed_cfg_value;
        end
      end
      if (acc_valid_i && !acc_write_i && known && select_q.status) begin
        hold_q[0] <= entry.params.frame_start[31:0];
        hold_q[1] <= timing_hi_word;
        hold_q[2] <= entry.params.freq;
      end
      if (table_cmd_done_i) begin
        for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
          if (CELL_W'(((cell_index >> ENTRY_BITS) << ENTRY_W) | (cell_index & (NUM_ENTRIES - 1)))
              == table_cmd_cell_i) begin
            status_q[cell_index] <= table_cmd_status_i;
          end
        end
      end
    end
  end

  logic unused;
  assign unused = ^{entry.root, entry.ifo, entry.params.frame_frac, entry.params.frame_start};

  // command with the seed values of its cell
  always_comb begin
    regs_cmd_o = '0;
    regs_cmd_o.target = acc_cell_i;
    regs_cmd_o.op = hoh_cmd_op_e'(acc_wdata_i[1:0]);
    regs_cmd_o.gen = acc_wdata_i[7:4];
    regs_cmd_o.params.cell_id = seed_cfg[8:0];
    regs_cmd_o.params.extended_cp = seed_cfg[9];
    regs_cmd_o.params.tdd = seed_cfg[10];
    regs_cmd_o.params.dl_mask = seed_cfg[25:16];
    regs_cmd_o.params.frame_start = {seed_hi[15:0], seed_lo};
    regs_cmd_o.params.frame_frac = seed_hi[23:16];
    regs_cmd_o.params.freq = seed_freq;
  end

endmodule
