module hoh_regs_carrier
  import hoh_pkg::*;
  import hoh_ctrl_pkg::*;
#(
    parameter bit RECEIVER = 1'b0,
    localparam int unsigned WORD_W = AXIL_DATA_W
) (
    input logic clk,
    input logic rst_n,

    // register access, answered in the same cycle
    input  logic              acc_valid_i,
    input  logic              acc_write_i,
    input  logic [      11:0] acc_offset_i,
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

  // shadowed register at an offset, {valid, index}
  function automatic logic [4:0] shadow_of(logic [11:0] offset);
    case (offset)
      12'h020: return 5'h10;
      12'h024: return 5'h11;
      12'h028: return 5'h12;
      12'h02C: return 5'h13;
      12'h030: return 5'h14;
      12'h034: return 5'h15;
      12'h040: return 5'h16;
      12'h044: return 5'h17;
      12'h048: return 5'h18;
      12'h04C: return 5'h19;
      12'h050: return 5'h1A;
      12'h054: return 5'h1B;
      12'h058: return 5'h1C;
      12'h060: return 5'h1D;
      12'h064: return 5'h1E;
      12'h0C0: return RECEIVER ? 5'h1F : 5'h00;
      default: return 5'h00;
    endcase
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

  // decode
  logic shadow_valid;
  logic [3:0] shadow;
  logic write;
  logic read;
  logic known;
  logic [WORD_W-1:0] rdata;
  logic range_error;
  logic [COUNTERS-1:0] count_event;

  assign {shadow_valid, shadow} = shadow_of(acc_offset_i);
  assign write = acc_valid_i && acc_write_i;
  assign read = acc_valid_i && !acc_write_i;

  always_comb begin
    logic [WORD_W-1:0] pps_word[8];
    pps_word[0] = timebase_pps_count_i;
    pps_word[1] = timebase_pps_index_i[0][31:0];
    pps_word[2] = {16'd0, timebase_pps_index_i[0][INDEX_W-1:32]};
    pps_word[3] = {24'd0, timebase_pps_phase_i[0]};
    pps_word[4] = timebase_pps_valid_i[1] ? timebase_pps_count_i - 1'b1 : '0;
    pps_word[5] = timebase_pps_index_i[1][31:0];
    pps_word[6] = {16'd0, timebase_pps_index_i[1][INDEX_W-1:32]};
    pps_word[7] = {24'd0, timebase_pps_phase_i[1]};

    known = 1'b1;
    rdata = '0;
    range_error = 1'b0;
    if (shadow_valid) begin
      rdata = written_q[shadow];
      range_error = !shadow_in_range(shadow, acc_wdata_i & SHADOW_MASK[shadow]);
    end else begin
      case (acc_offset_i)
        12'h000: begin
          rdata = {29'd0, bw_q};
          range_error = acc_wdata_i[2:0] > 3'd5;
        end
        12'h004: rdata = preload_q[31:0];
        12'h008: rdata = {16'd0, preload_q[INDEX_W-1:32]};
        12'h00C:
        rdata = {
          20'd0,
          table_confirming_i,
          search_half_frames_i,
          1'b0,
          search_running_i,
          timebase_running_i,
          enable_i && !soft_reset_i
        };
        12'h010: rdata = timebase_index_i[31:0];
        12'h014: rdata = {16'd0, index_hold_q};
        12'h018: rdata = frames_q;
        12'h038: rdata = {31'd0, smooth_written_q};
        12'h080: rdata = pps_word[0];
        12'h084: rdata = pps_hold_q[0];
        12'h088: rdata = pps_hold_q[1];
        12'h08C: rdata = pps_hold_q[2];
        12'h090: rdata = pps_hold_q[3];
        12'h094: rdata = pps_hold_q[4];
        12'h098: rdata = pps_hold_q[5];
        12'h09C: rdata = pps_hold_q[6];
        12'h0C4: begin
          rdata = count_q[6];
          known = RECEIVER;
        end
        12'h140: rdata = count_q[0];
        12'h144: rdata = count_q[1];
        12'h148: rdata = count_q[2];
        12'h14C: rdata = count_q[3];
        12'h150: rdata = count_q[4];
        default: begin
          if (acc_offset_i[11:8] == 4'h1 && acc_offset_i[7:6] == 2'd0 &&
              acc_offset_i[5:4] < 2'(NUM_ANTENNAS)) begin
            rdata = ingress_counts_i[acc_offset_i[4]][acc_offset_i[3:2]];
          end else begin
            known = 1'b0;
          end
        end
      endcase
    end
  end

  // writes to read-only registers and out of range values are refused
  logic writable;
  assign writable = shadow_valid || acc_offset_i inside {12'h000, 12'h004, 12'h008, 12'h038};
  assign acc_error_o = !known || (acc_write_i && (!writable || range_error));
  assign acc_rdata_o = (acc_write_i || !known) ? '0 : rdata;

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
      if (accept && acc_offset_i == 12'h000) bw_q <= acc_wdata_i[2:0];
      if (accept && acc_offset_i == 12'h004) preload_q[31:0] <= acc_wdata_i;
      if (accept && acc_offset_i == 12'h008) preload_q[INDEX_W-1:32] <= acc_wdata_i[15:0];
      if (accept && shadow_valid) written_q[shadow] <= acc_wdata_i & SHADOW_MASK[shadow];
      if (accept && acc_offset_i == 12'h038) smooth_written_q <= acc_wdata_i[0];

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
      if (read && acc_offset_i == 12'h010) index_hold_q <= timebase_index_i[INDEX_W-1:32];
      if (read && acc_offset_i == 12'h080) begin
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
