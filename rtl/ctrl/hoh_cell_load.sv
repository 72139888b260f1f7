module hoh_cell_load
  import hoh_pkg::*;
  import hoh_ctrl_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = NUM_CARRIERS_MAX,
    parameter int unsigned NUM_ENTRIES = ENTRIES_PER_CARRIER_MAX,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES,
    localparam int unsigned CELL_IDX_W = $clog2(NUM_CELLS),
    localparam int unsigned ENTRY_BITS = $clog2(NUM_ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    input logic       [NUM_CARRIERS-1:0]              carrier_active_i,
    input hoh_bw_e    [NUM_CARRIERS-1:0]              carrier_bw_i,
    input logic       [NUM_CARRIERS-1:0][INDEX_W-1:0] timebase_index_i,
    input hoh_entry_t [   NUM_CELLS-1:0]              table_entries_i,

    // requests from table-ready and their completion
    input  logic [ NUM_CELLS-1:0] table_load_req_i,
    output logic                  load_done_o,
    output logic [CELL_IDX_W-1:0] load_done_cell_o,

    // initial load of the loops
    output logic                        ctrl_load_valid_o,
    input  logic                        load_ready_i,
    output logic        [CARRIER_W-1:0] ctrl_load_carrier_o,
    output logic        [  ENTRY_W-1:0] ctrl_load_entry_o,
    output logic        [    GEN_W-1:0] ctrl_load_gen_o,
    output logic        [  INDEX_W-1:0] ctrl_load_frame_start_o,
    output logic        [   FRAC_W-1:0] ctrl_load_frame_frac_o,
    output logic signed [   FREQ_W-1:0] ctrl_load_freq_o,
    output logic signed [    IFO_W-1:0] ctrl_load_ifo_o,
    output logic        [  PHASE_W-1:0] ctrl_load_freq_word_o,
    output hoh_lock_e                   ctrl_load_lock_o
);

  localparam int unsigned HALF_W = INDEX_W / 2;

  typedef enum logic [3:0] {
    LOAD_IDLE,
    LOAD_LEAD_LO,
    LOAD_LEAD_HI,
    LOAD_SIGN_LO,
    LOAD_SIGN_HI,
    LOAD_BASE,
    LOAD_WAIT,
    LOAD_LATE,
    LOAD_NEXT_LO,
    LOAD_NEXT_HI,
    LOAD_OFFER
  } load_state_e;

  function automatic int unsigned carrier_of(int unsigned index);
    return index >> ENTRY_BITS;
  endfunction

  load_state_e state_q;
  logic [CELL_IDX_W-1:0] cell_q;
  logic [GEN_W-1:0] gen_q;
  logic [HALF_W:0] lo_q;
  logic [INDEX_W-1:0] mark_q;
  logic [FRAME_W-1:0] limit_q;
  logic next_frame_q;
  logic [INDEX_W-1:0] frame_start_q;
  logic signed [FREQ_W-1:0] ffo_q;
  logic signed [32:0] product_high_q;
  logic [31:0] product_low_q;
  logic [PHASE_W-1:0] freq_word_q;

  // lowest entry first
  logic request_any;
  logic [CELL_IDX_W-1:0] request_cell;
  always_comb begin
    request_any  = 1'b0;
    request_cell = '0;
    for (int index = NUM_CELLS - 1; index >= 0; index--) begin
      if (table_load_req_i[index]) begin
        request_any  = 1'b1;
        request_cell = CELL_IDX_W'(index);
      end
    end
  end

  hoh_entry_t entry;
  hoh_bw_e bw;
  logic [CARRIER_W-1:0] carrier;
  logic [INDEX_W-1:0] index_now;
  logic gone;
  assign entry = table_entries_i[cell_q];
  assign carrier = CARRIER_W'(carrier_of(int'(cell_q)));
  assign bw = carrier_bw_i[carrier];
  assign index_now = timebase_index_i[carrier];
  assign gone = entry.gen != gen_q || !carrier_active_i[carrier];

  logic [SUBFRAME_W-1:0] last_subframe;
  logic [FRAME_W-1:0] subframe_samples;
  logic [FRAME_W-1:0] frame;
  assign last_subframe = last_downlink_subframe(entry.params.dl_mask);
  assign subframe_samples = FRAME_W'(2 * bw_slot_samples(bw));
  assign frame = frame_samples(bw);

  logic base_start;
  logic base_busy;
  logic base_done;
  logic [CELL_IDX_W-1:0] unused_base_tag;
  logic [INDEX_W-1:0] base;

  hoh_frame_base #(
      .TAG_W(CELL_IDX_W)
  ) frame_base (
      .clk          (clk),
      .rst_n        (rst_n),
      .start_i      (base_start),
      .tag_i        (cell_q),
      .index_i      (mark_q),
      .frame_start_i(entry.params.frame_start),
      .frame_i      (frame_samples(bw)),
      .busy_o       (base_busy),
      .done_o       (base_done),
      .tag_o        (unused_base_tag),
      .base_o       (base)
  );

  assign base_start = state_q == LOAD_BASE && !base_busy;

  // The loops are loaded with the frame that holds the first slot the scheduler will measure:
  // the first frame start after the mark when the entry names a later frame or when the mark
  // lies past the last downlink slot of the frame around it, otherwise the frame around the
  // mark. The mark lies one slot ahead of the index, so a load in the last downlink slot of a
  // frame starts on the next frame.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= LOAD_IDLE;
      cell_q <= '0;
      gen_q <= '0;
      lo_q <= '0;
      mark_q <= '0;
      limit_q <= '0;
      next_frame_q <= 1'b0;
      frame_start_q <= '0;
      ffo_q <= '0;
      product_high_q <= '0;
      product_low_q <= '0;
      freq_word_q <= '0;
    end else begin
      case (state_q)
        LOAD_IDLE: begin
          if (request_any) begin
            cell_q  <= request_cell;
            gen_q   <= table_entries_i[request_cell].gen;
            state_q <= LOAD_LEAD_LO;
          end
        end

        // mark = index + one slot
        LOAD_LEAD_LO: begin
          lo_q <= {1'b0, index_now[HALF_W-1:0]} + (HALF_W + 1)'(bw_slot_samples(bw));
          mark_q <= index_now;
          limit_q <= FRAME_W'(last_subframe + 1'b1) * subframe_samples;
          state_q <= LOAD_LEAD_HI;
        end
        LOAD_LEAD_HI: begin
          mark_q  <= {mark_q[INDEX_W-1:HALF_W] + HALF_W'(lo_q[HALF_W]), lo_q[HALF_W-1:0]};
          state_q <= LOAD_SIGN_LO;
        end

        // is the named frame start after the mark
        LOAD_SIGN_LO: begin
          lo_q <= {1'b0, mark_q[HALF_W-1:0]} - {1'b0, entry.params.frame_start[HALF_W-1:0]};
          state_q <= LOAD_SIGN_HI;
        end
        LOAD_SIGN_HI: begin
          logic [HALF_W-1:0] high;
          high = mark_q[INDEX_W-1:HALF_W] - entry.params.frame_start[INDEX_W-1:HALF_W] -
              HALF_W'(lo_q[HALF_W]);
          next_frame_q <= high[HALF_W-1];
          state_q <= LOAD_BASE;
        end

        LOAD_BASE: begin
          if (!base_busy) state_q <= LOAD_WAIT;
        end
        LOAD_WAIT: begin
          if (base_done) begin
            frame_start_q <= base;
            state_q <= LOAD_LATE;
          end
        end

        // The scheduler measures no slot of a masked subframe, so a frame whose downlink slots
        // lie behind the mark would leave the first measured slot in the frame after the one
        // loaded, and the loops would name every slot one frame early.
        LOAD_LATE: begin
          if (mark_q[FRAME_W-1:0] - frame_start_q[FRAME_W-1:0] >= limit_q) next_frame_q <= 1'b1;
          state_q <= LOAD_NEXT_LO;
        end
        LOAD_NEXT_LO: begin
          lo_q <= {1'b0, frame_start_q[HALF_W-1:0]} + (next_frame_q ? (HALF_W + 1)'(frame) : '0);
          state_q <= LOAD_NEXT_HI;
        end
        LOAD_NEXT_HI: begin
          frame_start_q <= {
            frame_start_q[INDEX_W-1:HALF_W] + HALF_W'(lo_q[HALF_W]), lo_q[HALF_W-1:0]
          };
          state_q <= LOAD_OFFER;
        end

        LOAD_OFFER: begin
          if (load_ready_i) state_q <= LOAD_IDLE;
        end
        default: state_q <= LOAD_IDLE;
      endcase

      // an entry freed or a carrier stopped meanwhile is not loaded
      if (state_q != LOAD_IDLE && gone) state_q <= LOAD_IDLE;

      // Initial rotator word, -FFO 2^16 / N from the split of the entry frequency, over three
      // cycles while the mark is formed. It takes the negated fraction, as the loops' words do.
      // The 15 MHz product is registered as two partial products of the upper and lower half.
      if (state_q == LOAD_LEAD_LO) ffo_q <= (FREQ_W'(entry.ifo) <<< 16) - entry.params.freq;
      if (state_q == LOAD_LEAD_HI) begin
        product_high_q <= 33'($signed(ffo_q[FREQ_W-1:16])) * 33'sd43691;
        product_low_q  <= 32'(ffo_q[15:0]) * 32'd43691;
      end
      if (state_q == LOAD_SIGN_LO) begin
        case (bw)
          BW_1M4:  freq_word_q <= ffo_q <<< 9;
          BW_3M:   freq_word_q <= ffo_q <<< 8;
          BW_5M:   freq_word_q <= ffo_q <<< 7;
          BW_10M:  freq_word_q <= ffo_q <<< 6;
          BW_15M:  freq_word_q <= PHASE_W'(product_high_q <<< 6) + (product_low_q >> 10);
          default: freq_word_q <= ffo_q <<< 5;
        endcase
      end
    end
  end

  assign load_done_o = state_q == LOAD_OFFER && load_ready_i && !gone;
  assign load_done_cell_o = cell_q;

  assign ctrl_load_valid_o = state_q == LOAD_OFFER && !gone;
  assign ctrl_load_carrier_o = carrier;
  always_comb begin
    ctrl_load_entry_o = '0;
    ctrl_load_entry_o[ENTRY_BITS-1:0] = cell_q[ENTRY_BITS-1:0];
  end
  assign ctrl_load_gen_o = gen_q;
  assign ctrl_load_frame_start_o = frame_start_q;
  assign ctrl_load_frame_frac_o = entry.params.frame_frac;
  assign ctrl_load_freq_o = entry.params.freq;
  assign ctrl_load_ifo_o = entry.ifo;
  assign ctrl_load_lock_o = LOCK_ACQUIRING;

  assign ctrl_load_freq_word_o = freq_word_q;

  logic unused;
  assign unused = ^{unused_base_tag, entry.state, entry.lock, entry.root, entry.params.cell_id,
                    entry.params.extended_cp, entry.params.tdd};

endmodule
