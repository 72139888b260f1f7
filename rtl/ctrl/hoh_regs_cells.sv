module hoh_regs_cells
  import hoh_pkg::*;
  import hoh_ctrl_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = NUM_CARRIERS_MAX,
    parameter int unsigned NUM_ENTRIES = ENTRIES_PER_CARRIER_MAX,
    parameter bit SERVING_ENTRY = 1'b0,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES,
    localparam int unsigned ENTRY_BITS = $clog2(NUM_ENTRIES),
    localparam int unsigned CELL_IDX_W = $clog2(NUM_CELLS),
    localparam int unsigned WORD_W = AXIL_DATA_W
) (
    input logic clk,
    input logic rst_n,

    // register access, answered in the same cycle
    input  logic              acc_valid_i,
    input  logic              acc_write_i,
    input  logic [CELL_W-1:0] acc_cell_i,
    input  logic [       5:0] acc_offset_i,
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

  logic present;
  logic [CELL_IDX_W-1:0] index;
  hoh_entry_t entry;
  logic [WORD_W-1:0] rdata;
  logic known;
  logic writable;
  logic range_error;
  logic [WORD_W-1:0] status_word;
  logic [WORD_W-1:0] timing_hi_word;

  always_comb begin
    present = 32'(acc_cell_i[CELL_W-1:ENTRY_W]) < NUM_CARRIERS &&
        32'(acc_cell_i[ENTRY_W-1:0]) < NUM_ENTRIES;
    index = CELL_IDX_W'((32'(acc_cell_i[CELL_W-1:ENTRY_W]) << ENTRY_BITS) |
                        32'(acc_cell_i[ENTRY_BITS-1:0]));
    if (!present) index = 0;
    entry = table_entries_i[index];
    status_word = {
      entry.params.dl_mask,
      entry.lock,
      SERVING_ENTRY && index == '0,
      entry.params.tdd,
      entry.params.extended_cp,
      entry.params.cell_id,
      entry.gen,
      1'b0,
      entry.state
    };
    timing_hi_word = {8'd0, entry.params.frame_frac, entry.params.frame_start[INDEX_W-1:32]};

    known = present;
    writable = 1'b0;
    range_error = 1'b0;
    rdata = '0;
    case (acc_offset_i)
      6'h00:   rdata = status_word;
      6'h04:   rdata = hold_q[0];
      6'h08:   rdata = hold_q[1];
      6'h0C:   rdata = hold_q[2];
      6'h10: begin
        rdata = seed_lo_q[index];
        writable = 1'b1;
      end
      6'h14: begin
        rdata = {8'd0, seed_hi_q[index]};
        writable = 1'b1;
      end
      6'h18: begin
        rdata = seed_freq_q[index];
        writable = 1'b1;
        range_error = $signed(acc_wdata_i) < FREQ_MIN || $signed(acc_wdata_i) > FREQ_MAX;
      end
      6'h1C: begin
        rdata = {6'd0, seed_cfg_q[index]};
        writable = 1'b1;
        range_error = acc_wdata_i[8:0] > 9'd503;
      end
      6'h20: begin
        writable = 1'b1;
        range_error = acc_wdata_i[1:0] == 2'd0;
      end
      6'h24:   rdata = {25'd0, status_q[index].reason, status_q[index].op, status_q[index].result};
      default: known = 1'b0;
    endcase
  end

  logic write;
  assign write = acc_valid_i && acc_write_i && known && writable && !range_error;
  assign acc_error_o = !known || (acc_write_i && (!writable || range_error));
  assign acc_rdata_o = (acc_write_i || !known || acc_offset_i == 6'h20) ? '0 : rdata;
  assign acc_command_o = write && acc_offset_i == 6'h20;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_lo_q <= '0;
      seed_hi_q <= '0;
      seed_freq_q <= '0;
      seed_cfg_q <= '0;
      status_q <= '0;
      hold_q <= '0;
    end else begin
      if (write && acc_offset_i == 6'h10) seed_lo_q[index] <= acc_wdata_i;
      if (write && acc_offset_i == 6'h14) seed_hi_q[index] <= acc_wdata_i[23:0];
      if (write && acc_offset_i == 6'h18) seed_freq_q[index] <= acc_wdata_i;
      if (write && acc_offset_i == 6'h1C) begin
        seed_cfg_q[index] <= {acc_wdata_i[25:16], 5'd0, acc_wdata_i[10:0]};
      end
      if (acc_valid_i && !acc_write_i && known && acc_offset_i == 6'h00) begin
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
    regs_cmd_o.params.cell_id = seed_cfg_q[index][8:0];
    regs_cmd_o.params.extended_cp = seed_cfg_q[index][9];
    regs_cmd_o.params.tdd = seed_cfg_q[index][10];
    regs_cmd_o.params.dl_mask = seed_cfg_q[index][25:16];
    regs_cmd_o.params.frame_start = {seed_hi_q[index][15:0], seed_lo_q[index]};
    regs_cmd_o.params.frame_frac = seed_hi_q[index][23:16];
    regs_cmd_o.params.freq = seed_freq_q[index];
  end

endmodule
