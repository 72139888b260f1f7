// the shared tag, job and element structs are read only in part here
/* verilator lint_off UNUSEDSIGNAL */
module hoh_chan_snap
  import hoh_pkg::*;
  import hoh_chan_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 2,
    parameter int unsigned NUM_ENTRIES = 8,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES,
    localparam int unsigned CELL_IDX_W = $clog2(NUM_CELLS)
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CARRIERS-1:0] soft_reset_i,
    input hoh_cell_cfg_t [NUM_CELLS-1:0] cell_cfg_i,

    input logic                  regs_snap_request_i,
    input logic [CELL_IDX_W-1:0] regs_snap_cell_i,
    input logic                  regs_snap_cancel_i,

    input logic                       post_elem_valid_i,
    input hoh_elem_beat_t             post_elem_beat_i,
    input logic                       grid_cir_valid_i,
    input logic           [PDP_W-1:0] grid_cir_pdp_i,
    input logic           [      1:0] grid_cir_index_i,
    input hoh_xexp_t                  grid_cir_exponent_i,

    input logic                  chest_meas_valid_i,
    input hoh_meas_t             chest_meas_i,
    input logic signed [TAP_W:0] path_first_tap_i,

    output logic                 chest_snap_capture_valid_o,
    output logic [CARRIER_W-1:0] chest_snap_capture_carrier_o,
    output logic [  ENTRY_W-1:0] chest_snap_capture_entry_o,
    output logic [    GEN_W-1:0] chest_snap_capture_gen_o,
    output logic [   SLOT_W-1:0] chest_snap_capture_slot_o,

    output logic        chest_snap_valid_o,
    input  logic        chest_snap_ready_i,
    output logic [63:0] chest_snap_data_o,
    output logic        chest_snap_last_o,
    output logic        chest_snap_cancel_o
);

  typedef enum logic [2:0] {
    SNAP_IDLE,
    SNAP_ARMED,
    SNAP_CAPTURE,
    SNAP_SEND
  } snap_state_e;

  localparam int unsigned SNAP_DEPTH = 4 * CIR_MAX / 2;
  localparam int unsigned SNAP_ADDR_W = $clog2(SNAP_DEPTH);
  localparam int unsigned WORD_W = $clog2(SNAP_WORDS);

  snap_state_e                       state_q;
  logic        [CELL_IDX_W-1:0]      cell_q;
  logic        [     GEN_W-1:0]      gen_q;
  logic        [    SLOT_W-1:0]      slot_q;
  logic        [ CELL_ID_W-1:0]      identity_q;
  logic        [ CARRIER_W-1:0]      carrier_q;
  logic        [   ENTRY_W-1:0]      entry_q;
  hoh_xexp_t   [   NUM_PDP-1:0][3:0] grid_exponent_q;
  hoh_xexp_t   [           3:0]      exponent_q;
  logic        [           3:0]      captured_q;
  logic signed [       TAP_W:0]      first_q;
  logic        [    WORD_W-1:0]      word_q;
  logic        [       TAP_W:0]      points_q;

  // cir taps of the chosen cell_index
  logic                              beat_ours;
  logic        [           1:0]      beat_cir;

  always_comb begin
    hoh_tag_t tag;
    tag = post_elem_beat_i.tag;
    beat_ours = post_elem_valid_i && tag.job_type == JOB_CIR && tag.inverse &&
        CELL_IDX_W'(tag.carrier * NUM_ENTRIES + 32'(tag.entry)) == cell_q &&
        tag.gen == cell_cfg_i[cell_q].gen &&
        ((state_q == SNAP_ARMED && post_elem_beat_i.first) ||
         (state_q == SNAP_CAPTURE && tag.slot == slot_q && tag.gen == gen_q));
    beat_cir = {tag.antenna, tag.grid[0]};
  end

  logic [BANK_ADDR_W-1:0] beat_q;
  logic [SNAP_ADDR_W-1:0] write_address;

  assign write_address = {beat_cir, post_elem_beat_i.first ? BANK_ADDR_W'(0) : beat_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (beat_ours) begin
      beat_q <= post_elem_beat_i.first ? BANK_ADDR_W'(1) : beat_q + 1'b1;
    end
  end

  logic                               cancel;
  logic                               capture;

  // reads for the word being sent
  logic                               fetch;
  logic [       1:0]                  fetch_cir;
  logic [ TAP_W-1:0]                  fetch_tap;
  logic [       1:0][SNAP_ADDR_W-1:0] read_address;
  logic [       1:0][SNAP_ADDR_W-1:0] read_address_q;
  logic                               tap_odd_q;
  logic                               address_stale_q;
  logic [       1:0][           31:0] bank_data;
  logic                               fetch_q;
  logic                               fetch_odd_q;
  logic                               fetch_header_q;
  logic [WORD_W-1:0]                  fetch_word_q;
  logic                               out_valid_q;

  always_comb begin
    logic [WORD_W-1:0] tap_word;
    logic [TAP_W:0] tap;
    tap_word = word_q - WORD_W'(8);
    fetch_cir = tap_word[6:5];
    tap = first_q + (TAP_W + 1)'({tap_word[4:0], 1'b0});
    fetch_tap = TAP_W'(tap & (points_q - 1'b1));
    read_address[0] = {fetch_cir, BANK_ADDR_W'((fetch_tap + TAP_W'(fetch_tap[0])) >> 1)};
    read_address[1] = {fetch_cir, BANK_ADDR_W'(fetch_tap >> 1)};
    if (fetch_tap == TAP_W'(points_q - 1'b1)) read_address[0] = {fetch_cir, BANK_ADDR_W'(0)};
  end

  // The read address is registered ahead of the macros, so a fetch waits one cycle after the
  // word or the first tap changes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_address_q <= '0;
      tap_odd_q <= 1'b0;
      address_stale_q <= 1'b1;
    end else begin
      read_address_q <= read_address;
      tap_odd_q <= fetch_tap[0];
      address_stale_q <= capture || (chest_snap_valid_o && chest_snap_ready_i);
    end
  end

  assign fetch = state_q == SNAP_SEND && !fetch_q && !out_valid_q && !address_stale_q;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    hoh_ram_1r1w #(
        .DEPTH(SNAP_DEPTH),
        .WIDTH(32)
    ) u_bank (
        .clk      (clk),
        .wr_en_i  (beat_ours),
        .wr_addr_i(write_address),
        .wr_data_i(bank == 0 ? post_elem_beat_i.elem0.value : post_elem_beat_i.elem1.value),
        .rd_en_i  (fetch),
        .rd_addr_i(read_address_q[bank]),
        .rd_data_o(bank_data[bank])
    );
  end

  // state

  assign cancel = state_q != SNAP_IDLE && state_q != SNAP_SEND &&
      (soft_reset_i[carrier_q] || cell_cfg_i[cell_q].state == CELL_FREE);
  assign capture = state_q == SNAP_CAPTURE && !cancel && !regs_snap_cancel_i &&
      chest_meas_valid_i && chest_meas_i.carrier == carrier_q && chest_meas_i.entry == entry_q &&
      chest_meas_i.slot == slot_q && chest_meas_i.gen == gen_q && chest_meas_i.timing_valid &&
      captured_q == 4'hf;

  assign chest_snap_capture_valid_o = capture;
  assign chest_snap_capture_carrier_o = carrier_q;
  assign chest_snap_capture_entry_o = entry_q;
  assign chest_snap_capture_gen_o = gen_q;
  assign chest_snap_capture_slot_o = slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SNAP_IDLE;
      cell_q <= '0;
      gen_q <= '0;
      slot_q <= '0;
      identity_q <= '0;
      carrier_q <= '0;
      entry_q <= '0;
      grid_exponent_q <= '0;
      exponent_q <= '0;
      captured_q <= '0;
      first_q <= '0;
      word_q <= '0;
      points_q <= '0;
      chest_snap_cancel_o <= 1'b0;
    end else begin
      chest_snap_cancel_o <= cancel;
      if (grid_cir_valid_i)
        grid_exponent_q[grid_cir_pdp_i][grid_cir_index_i] <= grid_cir_exponent_i;
      // the identity is taken with the taps, because the entry can be seeded again before the
      // header leaves
      if (beat_ours && post_elem_beat_i.first) begin
        captured_q[beat_cir] <= 1'b1;
        identity_q <= cell_cfg_i[cell_q].cell_id;
        exponent_q[beat_cir] <= XEXP_W'(post_elem_beat_i.exponent) +
            grid_exponent_q[post_elem_beat_i.tag.pdp][beat_cir] -
            XEXP_W'(chan_log_points(
            post_elem_beat_i.tag.size
        ));
      end
      // The register block cancels a snapshot whose record was never released, which can happen
      // in SNAP_SEND, so the stream is abandoned there as well.
      if (cancel || regs_snap_cancel_i) begin
        state_q <= SNAP_IDLE;
      end else begin
        case (state_q)
          SNAP_IDLE: begin
            if (regs_snap_request_i) begin
              captured_q <= '0;
              cell_q <= regs_snap_cell_i;
              carrier_q <= CARRIER_W'(regs_snap_cell_i / NUM_ENTRIES);
              entry_q <= ENTRY_W'(regs_snap_cell_i % NUM_ENTRIES);
              state_q <= SNAP_ARMED;
            end
          end
          SNAP_ARMED: begin
            if (beat_ours) begin
              slot_q <= post_elem_beat_i.tag.slot;
              gen_q <= post_elem_beat_i.tag.gen;
              points_q <= (TAP_W + 1)'(fft_size_points(post_elem_beat_i.tag.size));
              state_q <= SNAP_CAPTURE;
            end
          end
          SNAP_CAPTURE: begin
            if (chest_meas_valid_i && chest_meas_i.carrier == carrier_q &&
                chest_meas_i.entry == entry_q && chest_meas_i.slot == slot_q &&
                chest_meas_i.gen == gen_q) begin
              if (capture) begin
                first_q <= path_first_tap_i - (TAP_W + 1)'(SNAP_LEAD);
                word_q  <= '0;
                state_q <= SNAP_SEND;
              end else begin
                captured_q <= '0;
                state_q <= SNAP_ARMED;
              end
            end
          end
          default: begin
            if (chest_snap_valid_o && chest_snap_ready_i) begin
              if (word_q == WORD_W'(SNAP_WORDS - 1)) state_q <= SNAP_IDLE;
              word_q <= word_q + 1'b1;
            end
          end
        endcase
      end
    end
  end

  // output word, one fetch at a time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_q <= 1'b0;
      fetch_odd_q <= 1'b0;
      fetch_header_q <= 1'b0;
      fetch_word_q <= '0;
      out_valid_q <= 1'b0;
      chest_snap_data_o <= '0;
      chest_snap_last_o <= 1'b0;
    end else if (regs_snap_cancel_i) begin
      fetch_q <= 1'b0;
      out_valid_q <= 1'b0;
      chest_snap_last_o <= 1'b0;
    end else begin
      fetch_q <= fetch;
      if (fetch) begin
        fetch_odd_q <= tap_odd_q;
        fetch_header_q <= word_q < WORD_W'(8);
        fetch_word_q <= word_q;
      end
      if (fetch_q) begin
        out_valid_q <= 1'b1;
        chest_snap_last_o <= fetch_word_q == WORD_W'(SNAP_WORDS - 1);
        if (fetch_header_q) begin
          chest_snap_data_o <= '0;
          if (fetch_word_q == '0) begin
            chest_snap_data_o[24:16] <= identity_q;
            chest_snap_data_o[25] <= carrier_q;
            chest_snap_data_o[28:26] <= entry_q;
            chest_snap_data_o[36:32] <= slot_q;
          end else if (fetch_word_q == WORD_W'(2)) begin
            chest_snap_data_o[15:0]  <= 16'(first_q);
            chest_snap_data_o[31:16] <= 16'(points_q);
            chest_snap_data_o[39:32] <= exponent_q[0];
            chest_snap_data_o[47:40] <= exponent_q[1];
            chest_snap_data_o[55:48] <= exponent_q[2];
            chest_snap_data_o[63:56] <= exponent_q[3];
          end
        end else if (fetch_odd_q) begin
          chest_snap_data_o <= {bank_data[0], bank_data[1]};
        end else begin
          chest_snap_data_o <= {bank_data[1], bank_data[0]};
        end
      end else if (chest_snap_valid_o && chest_snap_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign chest_snap_valid_o = out_valid_q;

endmodule
/* verilator lint_on UNUSEDSIGNAL */
