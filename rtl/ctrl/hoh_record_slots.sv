module hoh_record_slots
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

    // carriers
    input logic    [NUM_CARRIERS-1:0]              carrier_active_i,
    input hoh_bw_e [NUM_CARRIERS-1:0]              carrier_bw_i,
    input logic    [NUM_CARRIERS-1:0][        7:0] regs_backoff_i,
    input logic    [NUM_CARRIERS-1:0]              timebase_tick_i,
    input logic    [NUM_CARRIERS-1:0][INDEX_W-1:0] timebase_index_i,

    input hoh_entry_t [NUM_CELLS-1:0] table_entries_i,

    // loop results, which move the frame of the next slot
    input logic                 track_valid_i,
    input logic [CARRIER_W-1:0] track_carrier_i,
    input logic [  ENTRY_W-1:0] track_entry_i,
    input logic [    GEN_W-1:0] track_gen_i,
    input logic [   SLOT_W-1:0] track_slot_i,
    input logic [  INDEX_W-1:0] track_frame_start_i,

    // slot ends reached, with the slot, its frame, last index and generation
    output logic [NUM_CELLS-1:0]                slots_fire_o,
    output logic [NUM_CELLS-1:0][   SLOT_W-1:0] slots_slot_o,
    output logic [NUM_CELLS-1:0][  INDEX_W-1:0] slots_frame_o,
    output logic [NUM_CELLS-1:0][  INDEX_W-1:0] slots_last_o,
    output logic [NUM_CELLS-1:0][    GEN_W-1:0] slots_gen_o,
    output logic [NUM_CELLS-1:0][LATENCY_W-1:0] slots_late_o
);

  localparam int unsigned HALF_W = INDEX_W / 2;
  localparam int unsigned OFFSET_W = 20;
  localparam int unsigned FRAME_SLOTS = 20;
  localparam logic [SLOT_W-1:0] SLOT_WRAP = SLOT_W'(FRAME_SLOTS);
  localparam int unsigned DISTANCE_W = 8;
  localparam int unsigned GAP_W = 8;
  localparam int unsigned LATE_STAGES = 3;
  localparam logic [GAP_W-1:0] SHORT_GAP = GAP_W'(14);

  function automatic int unsigned carrier_of(int unsigned index);
    return index >> ENTRY_BITS;
  endfunction

  function automatic logic [7:0] backoff_of(hoh_bw_e bw, logic [7:0] backoff);
    return (backoff > backoff_limit(bw)) ? backoff_limit(bw) : backoff;
  endfunction

  logic [NUM_CARRIERS-1:0] stop;
  assign stop = ~carrier_active_i;

  // offset of a cell's last index within its slot
  function automatic logic [13:0] cell_last_offset(logic [CELL_IDX_W-1:0] cell_index);
    hoh_bw_e bw;
    bw = carrier_bw_i[carrier_of(int'(cell_index))];
    return slot_last_offset(
        bw,
        table_entries_i[cell_index].params.extended_cp,
        backoff_of(
            bw, regs_backoff_i[carrier_of(int'(cell_index))])
    );
  endfunction

  // per-cell_index slot schedule
  logic [NUM_CELLS-1:0] armed_q;
  logic [NUM_CELLS-1:0][GEN_W-1:0] arm_gen_q;
  logic [NUM_CELLS-1:0][SLOT_W-1:0] slot_q;
  logic [NUM_CELLS-1:0][INDEX_W-1:0] frame_base_q;
  logic [NUM_CELLS-1:0][INDEX_W-1:0] base_next_q;
  logic [NUM_CELLS-1:0] base_update_q;
  logic [NUM_CELLS-1:0][INDEX_W-1:0] target_q;
  logic [NUM_CELLS-1:0] target_valid_q;
  logic [NUM_CELLS-1:0] retarget_req_q;
  logic [NUM_CELLS-1:0] retarget_busy_q;

  // command index of each entry waiting to be armed
  logic [NUM_CELLS-1:0] cmd_pending_q;
  logic [NUM_CELLS-1:0] cmd_flight_q;
  logic [NUM_CELLS-1:0] cmd_stale_q;
  logic [NUM_CELLS-1:0][GEN_W-1:0] cmd_gen_q;
  logic [NUM_CELLS-1:0][INDEX_W-1:0] cmd_index_q;
  logic [NUM_CELLS-1:0] cmd_capture;
  logic [NUM_CELLS-1:0] cmd_withdraw;

  always_comb begin
    for (int index = 0; index < NUM_CELLS; index++) begin
      cmd_capture[index] = !armed_q[index] && !cmd_pending_q[index] && carrier_active_i[
          carrier_of(index)] && table_entries_i[index].state inside {CELL_TRACK, CELL_LOST};
      cmd_withdraw[index] = cmd_pending_q[index] &&
          (stop[carrier_of(index)] || table_entries_i[index].gen != cmd_gen_q[index] ||
           !(table_entries_i[index].state inside {CELL_TRACK, CELL_LOST}));
    end
  end

  // arming: frame base of the frame around the command index
  logic [NUM_CELLS-1:0] arm_wanted;
  logic arm_any;
  logic [CELL_IDX_W-1:0] arm_cell;

  always_comb begin
    arm_any  = 1'b0;
    arm_cell = '0;
    for (int index = NUM_CELLS - 1; index >= 0; index--) begin
      arm_wanted[index] = cmd_pending_q[index] && !cmd_withdraw[index] && !cmd_flight_q[index];
      if (arm_wanted[index]) begin
        arm_any  = 1'b1;
        arm_cell = CELL_IDX_W'(index);
      end
    end
  end

  logic norm_busy;
  logic norm_write;
  logic [CELL_IDX_W-1:0] norm_cell;
  logic [INDEX_W-1:0] norm_base;
  logic arm_start;
  assign arm_start = arm_any && !norm_busy;

  hoh_frame_base #(
      .TAG_W(CELL_IDX_W)
  ) frame_base (
      .clk          (clk),
      .rst_n        (rst_n),
      .start_i      (arm_start),
      .tag_i        (arm_cell),
      .index_i      (cmd_index_q[arm_cell]),
      .frame_start_i(table_entries_i[arm_cell].params.frame_start),
      .frame_i      (frame_samples(carrier_bw_i[carrier_of(int'(arm_cell))])),
      .busy_o       (norm_busy),
      .done_o       (norm_write),
      .tag_o        (norm_cell),
      .base_o       (norm_base)
  );

  // first slot: count the slots of the frame whose last index lies before the command index
  localparam int unsigned REL_W = FRAME_W + 1;

  function automatic logic [REL_W-1:0] slot_offset(hoh_bw_e bw, int unsigned slot);
    return REL_W'(slot * bw_slot_samples(bw));
  endfunction

  // cycles of a number of whole sample periods before a tick, 15 MHz counted at 15
  function automatic logic [LATENCY_W-1:0] tick_span(hoh_bw_e bw, logic [DISTANCE_W-1:0] count);
    logic [LATENCY_W-1:0] eleven;
    eleven = (LATENCY_W'(count) << 3) + (LATENCY_W'(count) << 1) + LATENCY_W'(count);
    case (bw)
      BW_1M4:  return eleven << 4;
      BW_3M:   return eleven << 3;
      BW_5M:   return eleven << 2;
      BW_10M:  return eleven << 1;
      BW_15M:  return (LATENCY_W'(count) << 4) - LATENCY_W'(count);
      default: return eleven;
    endcase
  endfunction

  logic [2:0] first_valid_q;
  logic [2:0][CELL_IDX_W-1:0] first_cell_q;
  logic [2:0][INDEX_W-1:0] first_base_q;
  hoh_bw_e [1:0] first_bw_q;
  logic [FRAME_W-1:0] first1_offset_q;
  logic [13:0] first1_last_q;
  logic [REL_W-1:0] first2_rel_q;
  logic [FRAME_SLOTS-1:0] first3_passed_q;
  logic first_write;
  logic [CELL_IDX_W-1:0] first_cell;
  logic [SLOT_W-1:0] first_slot;
  logic [INDEX_W-1:0] first_base;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid_q <= '0;
      first_cell_q <= '0;
      first_base_q <= '0;
      first_bw_q <= '{default: BW_1M4};
      first1_offset_q <= '0;
      first1_last_q <= '0;
      first2_rel_q <= '0;
      first3_passed_q <= '0;
    end else begin
      hoh_bw_e bw;
      bw = carrier_bw_i[carrier_of(int'(norm_cell))];
      first_valid_q <= {first_valid_q[1:0], norm_write};
      first_cell_q <= {first_cell_q[1:0], norm_cell};
      first_base_q <= {first_base_q[1:0], norm_base};
      first_bw_q <= {first_bw_q[0], bw};

      // The command index lies less than one frame after the base, so the low bits suffice.
      if (norm_write) begin
        first1_offset_q <= cmd_index_q[norm_cell][FRAME_W-1:0] - norm_base[FRAME_W-1:0];
        first1_last_q   <= cell_last_offset(norm_cell);
      end

      if (first_valid_q[0]) first2_rel_q <= {1'b0, first1_offset_q} - REL_W'(first1_last_q);

      if (first_valid_q[1]) begin
        for (int slot = 0; slot < FRAME_SLOTS; slot++) begin
          first3_passed_q[slot] <= !first2_rel_q[REL_W-1] &&
              first2_rel_q > slot_offset(first_bw_q[1], slot);
        end
      end
    end
  end

  // slot 20 names slot 0 of the next frame
  always_comb begin
    first_slot = '0;
    for (int slot = 0; slot < FRAME_SLOTS; slot++) begin
      if (first3_passed_q[slot]) first_slot = SLOT_W'(slot + 1);
    end
  end

  assign first_write = first_valid_q[2];
  assign first_cell  = first_cell_q[2];
  assign first_base  = first_base_q[2];

  // retarget: last index of the slot held in slot_q, which may be 20 for the next frame
  logic [NUM_CELLS-1:0] retarget_pick;
  logic retarget_any;
  logic [CELL_IDX_W-1:0] retarget_cell;

  always_comb begin
    retarget_any  = 1'b0;
    retarget_cell = '0;
    for (int index = NUM_CELLS - 1; index >= 0; index--) begin
      retarget_pick[index] = retarget_req_q[index] && !retarget_busy_q[index];
      if (retarget_pick[index]) begin
        retarget_any  = 1'b1;
        retarget_cell = CELL_IDX_W'(index);
      end
    end
  end

  logic [3:0] rt_valid_q;
  logic [3:0][CELL_IDX_W-1:0] rt_cell_q;
  logic [SLOT_W-1:0] rt1_slot_q;
  logic [13:0] rt1_slot_samples_q;
  logic [13:0] rt1_last_q;
  logic [INDEX_W-1:0] rt1_base_q;
  logic rt1_wrap_q;
  logic [FRAME_W-1:0] rt1_frame_q;
  logic [OFFSET_W-1:0] rt2_product_q;
  logic [13:0] rt2_last_q;
  logic [HALF_W:0] rt2_base_lo_q;
  logic [HALF_W-1:0] rt2_base_hi_q;
  logic [SLOT_W-1:0] rt2_slot_q;
  logic [OFFSET_W-1:0] rt3_offset_q;
  logic [INDEX_W-1:0] rt3_base_q;
  logic [SLOT_W-1:0] rt3_slot_q;
  logic [HALF_W:0] rt4_target_lo_q;
  logic [INDEX_W-1:0] rt4_base_q;
  logic [SLOT_W-1:0] rt4_slot_q;
  logic rt_write;
  logic [INDEX_W-1:0] rt_target;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rt_valid_q <= '0;
      rt_cell_q <= '0;
      rt1_slot_q <= '0;
      rt1_slot_samples_q <= '0;
      rt1_last_q <= '0;
      rt1_base_q <= '0;
      rt1_wrap_q <= 1'b0;
      rt1_frame_q <= '0;
      rt2_product_q <= '0;
      rt2_last_q <= '0;
      rt2_base_lo_q <= '0;
      rt2_base_hi_q <= '0;
      rt2_slot_q <= '0;
      rt3_offset_q <= '0;
      rt3_base_q <= '0;
      rt3_slot_q <= '0;
      rt4_target_lo_q <= '0;
      rt4_base_q <= '0;
      rt4_slot_q <= '0;
    end else begin
      hoh_bw_e bw;
      bw = carrier_bw_i[carrier_of(int'(retarget_cell))];
      rt_valid_q <= {rt_valid_q[2:0], retarget_any};
      rt_cell_q <= {rt_cell_q[2:0], retarget_cell};

      rt1_wrap_q <= slot_q[retarget_cell] == SLOT_WRAP;
      rt1_slot_q <= (slot_q[retarget_cell] == SLOT_WRAP) ? '0 : slot_q[retarget_cell];
      rt1_slot_samples_q <= 14'(bw_slot_samples(bw));
      rt1_last_q <= cell_last_offset(retarget_cell);
      rt1_base_q <= base_update_q[retarget_cell] ? base_next_q[retarget_cell] :
          frame_base_q[retarget_cell];
      rt1_frame_q <= frame_samples(bw);

      rt2_product_q <= OFFSET_W'(rt1_slot_q) * OFFSET_W'(rt1_slot_samples_q);
      rt2_last_q <= rt1_last_q;
      rt2_base_lo_q <= {1'b0, rt1_base_q[HALF_W-1:0]} + (rt1_wrap_q ? (HALF_W + 1)'(rt1_frame_q) : '0);
      rt2_base_hi_q <= rt1_base_q[INDEX_W-1:HALF_W];
      rt2_slot_q <= rt1_slot_q;

      rt3_offset_q <= rt2_product_q + OFFSET_W'(rt2_last_q);
      rt3_base_q <= {rt2_base_hi_q + HALF_W'(rt2_base_lo_q[HALF_W]), rt2_base_lo_q[HALF_W-1:0]};
      rt3_slot_q <= rt2_slot_q;

      rt4_target_lo_q <= {1'b0, rt3_base_q[HALF_W-1:0]} + (HALF_W + 1)'(rt3_offset_q);
      rt4_base_q <= rt3_base_q;
      rt4_slot_q <= rt3_slot_q;
    end
  end

  assign rt_write = rt_valid_q[3];
  assign rt_target = {
    rt4_base_q[INDEX_W-1:HALF_W] + HALF_W'(rt4_target_lo_q[HALF_W]), rt4_target_lo_q[HALF_W-1:0]
  };

  // tick gaps of each carrier, for the cycle of a tick already passed
  logic [NUM_CARRIERS-1:0][GAP_W-1:0] gap_count_q;
  logic [NUM_CARRIERS-1:0][1:0] gap_phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_count_q <= '0;
      gap_phase_q <= '0;
    end else begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (timebase_tick_i[carrier]) begin
          gap_count_q[carrier] <= GAP_W'(1);
          gap_phase_q[carrier] <= (gap_count_q[carrier] == SHORT_GAP) ? 2'd0 :
              (gap_phase_q[carrier] == 2'd2) ? 2'd2 : gap_phase_q[carrier] + 2'd1;
        end else if (gap_count_q[carrier] != '1) begin
          gap_count_q[carrier] <= gap_count_q[carrier] + 1'b1;
        end
      end
    end
  end

  // tick compare, the 48-bit distance split over two cycles
  logic [NUM_CELLS-1:0][HALF_W:0] cmp_lo_q;
  logic [NUM_CELLS-1:0][HALF_W-1:0] cmp_target_hi_q;
  logic [NUM_CELLS-1:0][HALF_W-1:0] cmp_index_hi_q;
  logic [NUM_CELLS-1:0] cmp1_valid_q;
  logic [NUM_CELLS-1:0] cmp2_valid_q;
  logic [NUM_CELLS-1:0] cmp2_ahead_q;
  logic [NUM_CELLS-1:0] cmp2_exact_q;
  logic [NUM_CELLS-1:0] cmp2_near_q;
  logic [NUM_CELLS-1:0][DISTANCE_W-1:0] cmp2_distance_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_lo_q <= '0;
      cmp_target_hi_q <= '0;
      cmp_index_hi_q <= '0;
      cmp1_valid_q <= '0;
      cmp2_valid_q <= '0;
      cmp2_ahead_q <= '0;
      cmp2_exact_q <= '0;
      cmp2_near_q <= '0;
      cmp2_distance_q <= '0;
    end else begin
      for (int index = 0; index < NUM_CELLS; index++) begin
        logic [INDEX_W-1:0] index_now;
        logic [ HALF_W-1:0] high;
        index_now = timebase_index_i[carrier_of(index)];
        cmp_lo_q[index] <= {1'b0, index_now[HALF_W-1:0]} - {1'b0, target_q[index][HALF_W-1:0]};
        cmp_target_hi_q[index] <= target_q[index][INDEX_W-1:HALF_W];
        cmp_index_hi_q[index] <= index_now[INDEX_W-1:HALF_W];
        cmp1_valid_q[index] <= timebase_tick_i[carrier_of(
            index
        )] && target_valid_q[index] && armed_q[index];
        high = cmp_index_hi_q[index] - cmp_target_hi_q[index] - HALF_W'(cmp_lo_q[index][HALF_W]);
        cmp2_valid_q[index] <= cmp1_valid_q[index] && target_valid_q[index];
        cmp2_ahead_q[index] <= high[HALF_W-1];
        cmp2_exact_q[index] <= high == '0 && cmp_lo_q[index][HALF_W-1:0] == '0;
        cmp2_near_q[index] <= high == '0 && cmp_lo_q[index][HALF_W-1:DISTANCE_W] == '0;
        cmp2_distance_q[index] <= cmp_lo_q[index][DISTANCE_W-1:0];
      end
    end
  end

  logic [NUM_CELLS-1:0] reached;
  logic [NUM_CELLS-1:0] fire_exact;
  logic [NUM_CELLS-1:0] late_start;
  always_comb begin
    for (int index = 0; index < NUM_CELLS; index++) begin
      reached[index] = cmp2_valid_q[index] && target_valid_q[index] && armed_q[index] &&
          !cmp2_ahead_q[index];
      fire_exact[index] = reached[index] && cmp2_exact_q[index];
      late_start[index] = reached[index] && !cmp2_exact_q[index];
    end
  end

  // A target found passed is released LATE_STAGES cycles later, with the cycles since the tick of
  // its last index, so that its release cycle is the one of an exact target.
  logic [NUM_CELLS-1:0] late1_valid_q;
  logic [NUM_CELLS-1:0][DISTANCE_W-1:0] late1_distance_q;
  logic [NUM_CELLS-1:0][1:0] late1_phase_q;
  logic [NUM_CELLS-1:0] late2_valid_q;
  logic [NUM_CELLS-1:0][LATENCY_W-1:0] late2_span_q;
  logic [NUM_CELLS-1:0][DISTANCE_W-1:0] late2_short_q;
  logic [NUM_CELLS-1:0] late3_valid_q;
  logic [NUM_CELLS-1:0][LATENCY_W-1:0] late3_cycles_q;
  logic [NUM_CELLS-1:0] late_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late1_valid_q <= '0;
      late1_distance_q <= '0;
      late1_phase_q <= '0;
      late2_valid_q <= '0;
      late2_span_q <= '0;
      late2_short_q <= '0;
      late3_valid_q <= '0;
      late3_cycles_q <= '0;
    end else begin
      for (int index = 0; index < NUM_CELLS; index++) begin
        hoh_bw_e bw;
        logic [DISTANCE_W+1:0] shorts;
        logic [DISTANCE_W+9:0] third;
        bw = carrier_bw_i[carrier_of(index)];

        // distance in samples, clamped to the checked range
        late1_valid_q[index] <= late_start[index] && !stop[carrier_of(index)];
        if (late_start[index]) begin
          late1_distance_q[index] <= cmp2_near_q[index] ? cmp2_distance_q[index] : '1;
          late1_phase_q[index] <= gap_phase_q[carrier_of(index)];
        end

        // 15 MHz: one gap in three is 14 cycles, the most recent one late1_phase_q gaps back
        late2_valid_q[index] <= late1_valid_q[index] && armed_q[index] && !stop[carrier_of(index)];
        shorts = (DISTANCE_W + 2)'(late1_distance_q[index]) + (DISTANCE_W + 2)'(2) -
            (DISTANCE_W + 2)'(late1_phase_q[index]);
        third = (DISTANCE_W + 10)'(shorts) * (DISTANCE_W + 10)'(171);
        if (late1_valid_q[index]) begin
          late2_span_q[index]  <= tick_span(bw, late1_distance_q[index]);
          late2_short_q[index] <= (bw == BW_15M) ? DISTANCE_W'(third >> 9) : '0;
        end

        late3_valid_q[index] <= late2_valid_q[index] && armed_q[index] && !stop[carrier_of(index)];
        if (late2_valid_q[index]) begin
          late3_cycles_q[index] <= late2_span_q[index] - LATENCY_W'(late2_short_q[index]) +
              LATENCY_W'(LATE_STAGES);
        end
      end
    end
  end

  assign late_busy = late1_valid_q | late2_valid_q | late3_valid_q;

  logic [NUM_CELLS-1:0] fire;
  assign fire = fire_exact | (late3_valid_q & armed_q);

  logic [CELL_IDX_W-1:0] track_cell;
  assign track_cell = CELL_IDX_W'((int'(track_carrier_i) << ENTRY_BITS) |
                                  int'(track_entry_i[ENTRY_BITS-1:0]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= '0;
      arm_gen_q <= '0;
      slot_q <= '0;
      frame_base_q <= '0;
      base_next_q <= '0;
      base_update_q <= '0;
      target_q <= '0;
      target_valid_q <= '0;
      retarget_req_q <= '0;
      retarget_busy_q <= '0;
      cmd_pending_q <= '0;
      cmd_flight_q <= '0;
      cmd_stale_q <= '0;
      cmd_gen_q <= '0;
      cmd_index_q <= '0;
    end else begin
      for (int index = 0; index < NUM_CELLS; index++) begin
        // command index, taken in the cycle the entry enters TRACK
        if (cmd_capture[index]) begin
          cmd_pending_q[index] <= 1'b1;
          cmd_gen_q[index] <= table_entries_i[index].gen;
          cmd_index_q[index] <= timebase_index_i[carrier_of(index)];
          if (cmd_flight_q[index]) cmd_stale_q[index] <= 1'b1;
        end
        if (cmd_withdraw[index]) cmd_pending_q[index] <= 1'b0;
        if (arm_start && arm_cell == CELL_IDX_W'(index)) cmd_flight_q[index] <= 1'b1;

        // retarget bookkeeping
        if (retarget_any && retarget_cell == CELL_IDX_W'(index)) begin
          retarget_req_q[index]  <= 1'b0;
          retarget_busy_q[index] <= 1'b1;
          base_update_q[index]   <= 1'b0;
        end
        if (rt_write && rt_cell_q[3] == CELL_IDX_W'(index)) begin
          retarget_busy_q[index] <= 1'b0;
          frame_base_q[index] <= rt4_base_q;
          slot_q[index] <= rt4_slot_q;
          target_q[index] <= rt_target;
          target_valid_q[index] <= !retarget_req_q[index];
        end

        // slot reached
        if (late_start[index]) target_valid_q[index] <= 1'b0;
        if (fire[index]) begin
          target_valid_q[index] <= 1'b0;
          retarget_req_q[index] <= 1'b1;
          slot_q[index] <= slot_q[index] + 1'b1;
        end

        // next slot follows the loop's frame start
        if (track_valid_i && track_cell == CELL_IDX_W'(index) && armed_q[index] &&
            track_gen_i == arm_gen_q[index] && !fire[index] && !late_busy[index] &&
            !late_start[index] &&
            track_slot_i + 1'b1 == (slot_q[index] == '0 ? SLOT_WRAP : slot_q[index])) begin
          base_next_q[index]   <= track_frame_start_i;
          base_update_q[index] <= 1'b1;
          // slot 0 of the next frame lies one frame after the loop's frame start
          if (slot_q[index] == '0) slot_q[index] <= SLOT_WRAP;
          target_valid_q[index] <= 1'b0;
          retarget_req_q[index] <= 1'b1;
        end

        // arming at the first slot whose last index follows the command index
        if (first_write && first_cell == CELL_IDX_W'(index)) begin
          cmd_flight_q[index] <= 1'b0;
          cmd_stale_q[index]  <= 1'b0;
          if (cmd_pending_q[index] && !cmd_withdraw[index] && !cmd_stale_q[index]) begin
            cmd_pending_q[index] <= 1'b0;
            armed_q[index] <= 1'b1;
            arm_gen_q[index] <= cmd_gen_q[index];
            frame_base_q[index] <= first_base;
            base_update_q[index] <= 1'b0;
            slot_q[index] <= first_slot;
            target_valid_q[index] <= 1'b0;
            retarget_req_q[index] <= 1'b1;
          end
        end

        // disarm when the entry leaves tracking or its carrier stops
        if (armed_q[index] && (table_entries_i[index].gen != arm_gen_q[index] ||
                               !(table_entries_i[index].state inside {CELL_TRACK, CELL_LOST}))) begin
          armed_q[index] <= 1'b0;
          target_valid_q[index] <= 1'b0;
          retarget_req_q[index] <= 1'b0;
        end
        if (stop[carrier_of(index)]) begin
          armed_q[index] <= 1'b0;
          target_valid_q[index] <= 1'b0;
          retarget_req_q[index] <= 1'b0;
          cmd_pending_q[index] <= 1'b0;
        end
      end
    end
  end

  assign slots_fire_o  = fire;
  assign slots_slot_o  = slot_q;
  assign slots_frame_o = frame_base_q;
  assign slots_last_o  = target_q;
  assign slots_gen_o   = arm_gen_q;

  always_comb begin
    for (int index = 0; index < NUM_CELLS; index++) begin
      slots_late_o[index] = late3_valid_q[index] ? late3_cycles_q[index] : '0;
    end
  end

endmodule
