module hoh_regs_carrier
  import hoh_pkg::*;
  import hoh_ctrl_pkg::*;
#(
    parameter bit RECEIVER = 1'b0,
    localparam int unsigned WORD_W = AXIL_DATA_W
) (
    input logic clk,
    input logic rst_n,

    // register access, answered in the same cycle, and the offset of the next access
    input  logic              acc_valid_i,
    input  logic              acc_write_i,
    input  logic              acc_next_write_i,
    input  logic [      11:0] acc_next_aw_offset_i,
    input  logic [      11:0] acc_next_ar_offset_i,
    input  logic [WORD_W-1:0] acc_wdata_i,
    output logic              acc_error_o,
    output logic [WORD_W-1:0] acc_rdata_o,

    // carrier state
    input logic                            soft_reset_i,
    input logic                            enable_i,
    input logic                            timebase_start_i,
    input logic                            timebase_running_i,
    input logic                            timebase_frame_wrap_i,
    input logic [INDEX_W-1:0]              timebase_index_i,
    input logic [        1:0]              timebase_pps_valid_i,
    input logic [        1:0][INDEX_W-1:0] timebase_pps_index_i,
    input logic [        1:0][        7:0] timebase_pps_phase_i,
    input logic [       31:0]              timebase_pps_count_i,
    input logic                            search_running_i,
    input logic [        3:0]              search_half_frames_i,
    input logic [        3:0]              table_confirming_i,

    // counters
    input logic [NUM_ANTENNAS-1:0][3:0][COUNT_W-1:0] ingress_counts_i,
    input logic                                      sched_deadline_drop_i,
    input logic                                      table_confirm_start_i,
    input logic                                      table_confirm_reject_i,
    input logic                                      table_pending_timeout_i,
    input logic                                      table_command_reject_i,
    input logic                                      eq_drop_i,

    // settings
    output hoh_bw_e                           regs_bw_o,
    output logic    [INDEX_W-1:0]             regs_preload_o,
    output logic    [SHADOWS-1:0][WORD_W-1:0] regs_active_o,
    output logic                              regs_sss_smooth_o
);

  localparam int unsigned COUNTERS = 7;
  localparam logic [WORD_W-1:0] SATURATED = '1;

  // register of the access, decoded one-hot from the offset of the next access
  typedef struct packed {
    logic [SHADOWS-1:0] shadow;
    logic bw;
    logic preload_lo;
    logic preload_hi;
    logic status;
    logic index_lo;
    logic index_hi;
    logic frames;
    logic sss_cfg;
    logic pps_count;
    logic [6:0] pps_group;
    logic eq_drops;
    logic [4:0] counter;
    logic [NUM_ANTENNAS-1:0][3:0] ingress;
  } carrier_select_t;

  function automatic carrier_select_t select_of(logic [11:0] offset);
    carrier_select_t select;
    select = '0;
    case (offset)
      12'h000: select.bw = 1'b1;
      12'h004: select.preload_lo = 1'b1;
      12'h008: select.preload_hi = 1'b1;
      12'h00C: select.status = 1'b1;
      12'h010: select.index_lo = 1'b1;
      12'h014: select.index_hi = 1'b1;
      12'h018: select.frames = 1'b1;
      12'h020: select.shadow[SHADOW_SEARCH_CFG] = 1'b1;
      12'h024: select.shadow[SHADOW_DETECT_THRESHOLD] = 1'b1;
      12'h028: select.shadow[SHADOW_CONFIRM_CFG] = 1'b1;
      12'h02C: select.shadow[SHADOW_SSS_THRESHOLD] = 1'b1;
      12'h030: select.shadow[SHADOW_BACKOFF] = 1'b1;
      12'h034: select.shadow[SHADOW_DL_MASK] = 1'b1;
      12'h038: select.sss_cfg = 1'b1;
      12'h040: select.shadow[SHADOW_DLL_ACQ] = 1'b1;
      12'h044: select.shadow[SHADOW_DLL_TRK] = 1'b1;
      12'h048: select.shadow[SHADOW_FLL_ACQ] = 1'b1;
      12'h04C: select.shadow[SHADOW_FLL_TRK] = 1'b1;
      12'h050: select.shadow[SHADOW_LOCK_WINDOWS] = 1'b1;
      12'h054: select.shadow[SHADOW_LOCK_ERRORS] = 1'b1;
      12'h058: select.shadow[SHADOW_LOCK_SINR] = 1'b1;
      12'h060: select.shadow[SHADOW_FIRSTPATH_CFG] = 1'b1;
      12'h064: select.shadow[SHADOW_NOISE_CFG] = 1'b1;
      12'h080: select.pps_count = 1'b1;
      12'h084: select.pps_group[0] = 1'b1;
      12'h088: select.pps_group[1] = 1'b1;
      12'h08C: select.pps_group[2] = 1'b1;
      12'h090: select.pps_group[3] = 1'b1;
      12'h094: select.pps_group[4] = 1'b1;
      12'h098: select.pps_group[5] = 1'b1;
      12'h09C: select.pps_group[6] = 1'b1;
      12'h0C0: select.shadow[SHADOW_EQ_CTRL] = RECEIVER;
      12'h0C4: select.eq_drops = RECEIVER;
      12'h140: select.counter[0] = 1'b1;
      12'h144: select.counter[1] = 1'b1;
      12'h148: select.counter[2] = 1'b1;
      12'h14C: select.counter[3] = 1'b1;
      12'h150: select.counter[4] = 1'b1;
      default: begin
        if (offset[11:8] == 4'h1 && offset[7:6] == 2'd0 && offset[5:4] < 2'(NUM_ANTENNAS)) begin
          select.ingress[offset[4]][offset[3:2]] = 1'b1;
        end
      end
    endcase
    return select;
  endfunction

  localparam logic [SHADOWS-1:0][WORD_W-1:0] SHADOW_RESET = {
    32'h0000_0000,
    32'h0000_0020,
    32'h0000_4020,
    32'h0000_0000,
    32'h0083_0010,
    32'h0000_2814,
    32'h0100_1000,
    32'h0800_4000,
    32'h0080_1000,
    32'h0800_4000,
    32'h0000_0021,
    32'h0000_0000,
    32'h0000_0200,
    32'h1400_0082,
    32'h0000_1D80,
    32'h0000_0021
  };

  localparam logic [SHADOWS-1:0][WORD_W-1:0] SHADOW_MASK = {
    32'h0000_0001,
    32'h0000_00FF,
    32'h0000_FFFF,
    32'h0000_FFFF,
    32'hFFFF_FFFF,
    32'h0000_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'h0000_03FF,
    32'h0000_00FF,
    32'h0000_FFFF,
    32'hFF33_00F3,
    32'h00FF_FFFF,
    32'h0000_00F1
  };

  // field ranges of the shadowed registers, which read only the fields they limit
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic shadow_in_range(logic [3:0] index, logic [WORD_W-1:0] value);
    case (index)
      4'd0: return value[7:4] >= 4'd2 && value[7:4] <= 4'd8;
      4'd2:
      return value[1:0] != 2'd0 && value[1:0] != 2'd3 && value[7:4] != 4'd0 &&
          value[7:4] <= 4'd14 && value[17:16] != 2'd3 && value[21:20] != 2'd3 &&
          value[31:24] != 8'd0;
      4'd10: return value[7:0] != 8'd0 && value[15:8] != 8'd0;
      default: return 1'b1;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [SHADOWS-1:0][WORD_W-1:0] written_q;
  logic [SHADOWS-1:0][WORD_W-1:0] active_q;
  logic smooth_written_q;
  logic smooth_active_q;
  logic [2:0] bw_q;
  logic [INDEX_W-1:0] preload_q;
  logic [COUNTERS-1:0][COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] frames_q;
  logic [15:0] index_hold_q;
  logic [6:0][WORD_W-1:0] pps_hold_q;

  carrier_select_t select_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) select_q <= '0;
    else if (acc_next_write_i) select_q <= select_of(acc_next_aw_offset_i);
    else select_q <= select_of(acc_next_ar_offset_i);
  end

  logic shadow_valid;
  logic write;
  logic read;
  logic known;
  logic [WORD_W-1:0] rdata;
  logic range_error;
  logic [COUNTERS-1:0] count_event;

  assign shadow_valid = |select_q.shadow;
  assign write = acc_valid_i && acc_write_i;
  assign read = acc_valid_i && !acc_write_i;
  assign known = |select_q;

  // an OR of the selected words, zero for an unknown offset
  always_comb begin
    rdata = '0;
    for (int shadow = 0; shadow < SHADOWS; shadow++) begin
      if (select_q.shadow[shadow]) rdata |= written_q[shadow];
    end
    if (select_q.bw) rdata |= {29'd0, bw_q};
    if (select_q.preload_lo) rdata |= preload_q[31:0];
    if (select_q.preload_hi) rdata |= {16'd0, preload_q[INDEX_W-1:32]};
    if (select_q.status) begin
      rdata |= {
        20'd0,
        table_confirming_i,
        search_half_frames_i,
        1'b0,
        search_running_i,
        timebase_running_i,
        enable_i && !soft_reset_i
      };
    end
    if (select_q.index_lo) rdata |= timebase_index_i[31:0];
    if (select_q.index_hi) rdata |= {16'd0, index_hold_q};
    if (select_q.frames) rdata |= frames_q;
    if (select_q.sss_cfg) rdata |= {31'd0, smooth_written_q};
    if (select_q.pps_count) rdata |= timebase_pps_count_i;
    for (int word = 0; word < 7; word++) begin
      if (select_q.pps_group[word]) rdata |= pps_hold_q[word];
    end
    if (select_q.eq_drops) rdata |= count_q[6];
    for (int counter = 0; counter < 5; counter++) begin
      if (select_q.counter[counter]) rdata |= count_q[counter];
    end
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      for (int counter = 0; counter < 4; counter++) begin
        if (select_q.ingress[antenna][counter]) rdata |= ingress_counts_i[antenna][counter];
      end
    end
  end

  always_comb begin
    range_error = select_q.bw && acc_wdata_i[2:0] > 3'd5;
    for (int shadow = 0; shadow < SHADOWS; shadow++) begin
      if (select_q.shadow[shadow] && !shadow_in_range(
              4'(shadow), acc_wdata_i & SHADOW_MASK[shadow]
          )) begin
        range_error = 1'b1;
      end
    end
  end

  // writes to read-only registers and out of range values are refused
  logic writable;
  assign writable = shadow_valid || select_q.bw || select_q.preload_lo || select_q.preload_hi ||
      select_q.sss_cfg;
  assign acc_error_o = !known || (acc_write_i && (!writable || range_error));
  assign acc_rdata_o = rdata;

  logic accept;
  assign accept = write && known && writable && !range_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bw_q <= '0;
      preload_q <= '0;
      written_q <= SHADOW_RESET;
      active_q <= SHADOW_RESET;
      smooth_written_q <= 1'b1;
      smooth_active_q <= 1'b1;
    end else begin
      if (accept && select_q.bw) bw_q <= acc_wdata_i[2:0];
      if (accept && select_q.preload_lo) preload_q[31:0] <= acc_wdata_i;
      if (accept && select_q.preload_hi) preload_q[INDEX_W-1:32] <= acc_wdata_i[15:0];
      for (int shadow = 0; shadow < SHADOWS; shadow++) begin
        if (accept && select_q.shadow[shadow]) begin
          written_q[shadow] <= acc_wdata_i & SHADOW_MASK[shadow];
        end
      end
      if (accept && select_q.sss_cfg) smooth_written_q <= acc_wdata_i[0];

      // a write in the wrap cycle is not taken by that wrap
      if (!timebase_running_i || timebase_frame_wrap_i) begin
        active_q <= written_q;
        smooth_active_q <= smooth_written_q;
      end
    end
  end

  // group holds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_hold_q <= '0;
      pps_hold_q   <= '0;
    end else begin
      if (read && select_q.index_lo) index_hold_q <= timebase_index_i[INDEX_W-1:32];
      if (read && select_q.pps_count) begin
        pps_hold_q[0] <= timebase_pps_index_i[0][31:0];
        pps_hold_q[1] <= {16'd0, timebase_pps_index_i[0][INDEX_W-1:32]};
        pps_hold_q[2] <= {24'd0, timebase_pps_phase_i[0]};
        pps_hold_q[3] <= timebase_pps_valid_i[1] ? timebase_pps_count_i - 1'b1 : '0;
        pps_hold_q[4] <= timebase_pps_index_i[1][31:0];
        pps_hold_q[5] <= {16'd0, timebase_pps_index_i[1][INDEX_W-1:32]};
        pps_hold_q[6] <= {24'd0, timebase_pps_phase_i[1]};
      end
    end
  end

  // counters, cleared by soft reset
  assign count_event = {
    eq_drop_i,
    1'b0,
    table_command_reject_i,
    table_pending_timeout_i,
    table_confirm_reject_i,
    table_confirm_start_i,
    sched_deadline_drop_i
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q  <= '0;
      frames_q <= '0;
    end else if (soft_reset_i) begin
      count_q  <= '0;
      frames_q <= '0;
    end else begin
      for (int counter = 0; counter < COUNTERS; counter++) begin
        if (count_event[counter] && count_q[counter] != SATURATED) begin
          count_q[counter] <= count_q[counter] + 1'b1;
        end
      end
      if (timebase_start_i) frames_q <= '0;
      else if (timebase_frame_wrap_i && frames_q != SATURATED) frames_q <= frames_q + 1'b1;
    end
  end

  logic unused;
  assign unused = timebase_pps_valid_i[0];

  assign regs_bw_o = hoh_bw_e'(bw_q);
  assign regs_preload_o = preload_q;
  assign regs_active_o = active_q;
  assign regs_sss_smooth_o = smooth_active_q;

endmodule
