module hoh_peak_match
  import hoh_pkg::*;
  import hoh_ctrl_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = NUM_CARRIERS_MAX,
    parameter int unsigned NUM_ENTRIES = ENTRIES_PER_CARRIER_MAX,
    parameter bit SERVING_ENTRY = 1'b0,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES,
    localparam int unsigned CELL_IDX_W = $clog2(NUM_CELLS),
    localparam int unsigned ENTRY_BITS = $clog2(NUM_ENTRIES),
    localparam int unsigned LIST_COUNT_W = $clog2(PEAK_LIST_LEN + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic    [NUM_CARRIERS-1:0]      carrier_active_i,
    input hoh_bw_e [NUM_CARRIERS-1:0]      carrier_bw_i,
    input logic    [NUM_CARRIERS-1:0][1:0] regs_confirm_max_i,

    // peak lists
    input logic      [NUM_CARRIERS-1:0]                    search_ctrl_peaks_valid_i,
    input hoh_peak_t [NUM_CARRIERS-1:0][PEAK_LIST_LEN-1:0] search_ctrl_peaks_i,
    input logic      [NUM_CARRIERS-1:0][ LIST_COUNT_W-1:0] search_ctrl_peak_count_i,

    // cell table
    input  hoh_entry_t  [NUM_CELLS-1:0] table_entries_i,
    output logic                        match_hw_valid_o,
    input  logic                        table_hw_ready_i,
    output hoh_hw_req_t                 match_hw_o,
    input  logic                        table_hw_done_i,
    input  logic                        table_hw_ok_i,
    input  logic        [   CELL_W-1:0] table_hw_cell_i,

    // new confirmations
    output logic                         match_start_valid_o,
    output logic      [  CELL_IDX_W-1:0] match_start_cell_o,
    output hoh_peak_t                    match_start_peak_o,
    output logic      [NUM_CARRIERS-1:0] match_busy_o
);

  localparam int unsigned MOD_W = 18;
  localparam int unsigned WIDE_W = 54;
  localparam int unsigned WIDE_HALF_W = WIDE_W / 2;
  localparam int unsigned STEP_W = 6;
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(35);

  function automatic int unsigned carrier_of(int unsigned index);
    return index >> ENTRY_BITS;
  endfunction

  function automatic logic [CELL_W-1:0] number_of(logic [CELL_IDX_W-1:0] index);
    return CELL_W'(((int'(index) >> ENTRY_BITS) << ENTRY_W) | (int'(index) & (NUM_ENTRIES - 1)));
  endfunction

  logic take_done;

  // 5 ms and one search sample in native samples
  function automatic logic [MOD_W-1:0] half_frame(hoh_bw_e bw);
    return MOD_W'(75 * bw_fft_points(bw));
  endfunction

  function automatic logic [MOD_W-1:0] search_step(hoh_bw_e bw);
    return MOD_W'(bw_fft_points(bw) / 128);
  endfunction

  // side-peak radius of the search, 128 search positions
  function automatic logic [MOD_W-1:0] ridge_span(hoh_bw_e bw);
    return MOD_W'(bw_fft_points(bw));
  endfunction

  // pss start within the frame of a seeded entry
  function automatic logic [15:0] pss_offset(hoh_bw_e bw, logic tdd, logic extended_cp);
    int unsigned points;
    points = bw_fft_points(bw);
    if (!tdd) return 16'(points * 13 / 2);
    if (extended_cp) return 16'(points * 71 / 4);
    return 16'(points * 2204 / 128);
  endfunction

  // held lists
  hoh_peak_t [NUM_CARRIERS-1:0][PEAK_LIST_LEN-1:0] list_q;
  logic [NUM_CARRIERS-1:0][LIST_COUNT_W-1:0] list_count_q;
  logic [NUM_CARRIERS-1:0] list_valid_q;

  // pss position modulo 5 ms of every entry in use
  logic [NUM_CELLS-1:0][MOD_W-1:0] entry_mod_q;
  logic [NUM_CELLS-1:0] entry_mod_valid_q;
  logic [NUM_CELLS-1:0][GEN_W-1:0] entry_mod_gen_q;

  // hypotheses of the entries taken by the list being walked
  logic [NUM_CELLS-1:0] entry_walk_q;
  logic [NUM_CELLS-1:0][SEARCH_HYP_W-1:0] entry_hyp_q;

  // shared remainder unit, one restoring step every two cycles
  typedef enum logic [3:0] {
    WALK_IDLE,
    WALK_ENTRY_ADD,
    WALK_PEAK,
    WALK_STEP_LO,
    WALK_STEP_HI,
    WALK_MATCH,
    WALK_COMPARE,
    WALK_TAKE,
    WALK_WAIT,
    WALK_NEXT
  } walk_state_e;

  walk_state_e state_q;
  logic for_entry_q;
  logic resume_q;
  logic [CELL_IDX_W-1:0] mod_cell_q;
  logic [CARRIER_W-1:0] mod_carrier_q;
  logic [CARRIER_W-1:0] carrier_q;
  logic [LIST_COUNT_W-1:0] peak_q;
  logic second_pass_q;
  logic deferred_q;
  logic [1:0] taken_q;
  logic [WIDE_W-1:0] rem_q;
  logic [WIDE_W-1:0] step_q;
  logic [WIDE_HALF_W:0] step_lo_q;
  logic [STEP_W-1:0] count_q;
  logic [MOD_W-1:0] peak_mod_q;
  logic [CELL_IDX_W-1:0] take_cell_q;
  logic [24:0] seed_lo_q;
  logic [INDEX_W-25:0] seed_hi_q;
  logic [GEN_W-1:0] mod_gen_q;
  logic matched_q;
  logic near_q;
  logic free_found_q;
  logic [CELL_IDX_W-1:0] free_cell_q;

  // entries needing a position: seeded entries in use without one
  logic [NUM_CELLS-1:0] entry_need;
  logic entry_need_any;
  logic [CELL_IDX_W-1:0] entry_need_cell;
  always_comb begin
    entry_need_any  = 1'b0;
    entry_need_cell = '0;
    for (int index = NUM_CELLS - 1; index >= 0; index--) begin
      entry_need[index] = table_entries_i[index].state != CELL_FREE &&
          (!entry_mod_valid_q[index] || entry_mod_gen_q[index] != table_entries_i[index].gen) &&
          carrier_active_i[carrier_of(index)];
      if (entry_need[index]) begin
        entry_need_any  = 1'b1;
        entry_need_cell = CELL_IDX_W'(index);
      end
    end
  end

  // Start of an entry's position, its PSS in the frame named by the seed. The whole seed and its
  // generation are taken in one cycle, so that a drop and a new seed during the walk, or a loop
  // result moving the frame start, leave a position of the old seed that is found again.
  logic [24:0] entry_seed_lo;
  logic [INDEX_W-25:0] entry_seed_hi;
  assign entry_seed_hi = table_entries_i[entry_need_cell].params.frame_start[INDEX_W-1:24];
  assign entry_seed_lo = {1'b0, table_entries_i[entry_need_cell].params.frame_start[23:0]} +
      25'(pss_offset(
      carrier_bw_i[carrier_of(
          int'(entry_need_cell)
      )],
      table_entries_i[entry_need_cell].params.tdd,
      table_entries_i[entry_need_cell].params.extended_cp
  ));

  // A peak two or more whole subcarriers from an entry of this walk and farther from zero may be
  // the cell whose delay-Doppler alias took that entry, because the search's segments lose more
  // at a larger offset. It is not held back as a ridge peak of that entry.
  function automatic logic alias_pair(logic signed [SEARCH_HYP_W-1:0] hypothesis,
                                      logic signed [SEARCH_HYP_W-1:0] entry_hypothesis);
    logic signed [SEARCH_HYP_W:0] step;
    logic [SEARCH_HYP_W-1:0] size;
    logic [SEARCH_HYP_W-1:0] entry_size;
    step = (SEARCH_HYP_W + 1)'(hypothesis) - (SEARCH_HYP_W + 1)'(entry_hypothesis);
    size = $unsigned(hypothesis < 0 ? -hypothesis : hypothesis);
    entry_size = $unsigned(entry_hypothesis < 0 ? -entry_hypothesis : entry_hypothesis);
    return !step[0] && (step >= 4 || step <= -4) && size > entry_size;
  endfunction

  // match of the current peak against every entry that is not free
  hoh_peak_t peak;
  hoh_bw_e peak_bw;
  logic matched;
  logic near;
  logic free_found;
  logic [CELL_IDX_W-1:0] free_cell;
  always_comb begin
    peak = list_q[carrier_q][peak_q[$clog2(PEAK_LIST_LEN)-1:0]];
    peak_bw = carrier_bw_i[carrier_q];
    matched = 1'b0;
    near = 1'b0;
    free_found = 1'b0;
    free_cell = '0;
    for (int entry = NUM_ENTRIES - 1; entry >= 0; entry--) begin
      int unsigned index;
      logic [MOD_W:0] distance;
      index = (int'(carrier_q) << ENTRY_BITS) | entry;
      distance = {1'b0, peak_mod_q} - {1'b0, entry_mod_q[index]};
      if (distance[MOD_W]) distance = distance + (MOD_W + 1)'(half_frame(peak_bw));
      if (table_entries_i[index].state != CELL_FREE && entry_mod_valid_q[index] &&
          table_entries_i[index].root == peak.root &&
          (distance <= (MOD_W + 1)'(2 * search_step(
              peak_bw
          )) || distance >= (MOD_W + 1)'(half_frame(
              peak_bw
          ) - 2 * search_step(
              peak_bw
          )))) begin
        matched = 1'b1;
      end
      if (table_entries_i[index].state != CELL_FREE && entry_mod_valid_q[index] &&
          table_entries_i[index].root == peak.root &&
          (distance <= (MOD_W + 1)'(ridge_span(
              peak_bw
          )) || distance >= (MOD_W + 1)'(half_frame(
              peak_bw
          ) - ridge_span(
              peak_bw
          ))) && !(entry_walk_q[index] && alias_pair(
              peak.hypothesis, entry_hyp_q[index]
          ))) begin
        near = 1'b1;
      end
      if (table_entries_i[index].state == CELL_FREE && !(SERVING_ENTRY && entry == 0)) begin
        free_found = 1'b1;
        free_cell  = CELL_IDX_W'(index);
      end
    end
  end

  // Peaks near an entry of their root, mostly the ridge of a cell already held, are skipped on the
  // first walk of a list and may take what CONFIRM_MAX leaves on a second walk. Otherwise a strong
  // cell's ridge takes every confirmation and a weaker cell on another root is never confirmed.
  logic second_walk;
  assign second_walk = state_q == WALK_NEXT && !second_pass_q && deferred_q &&
      peak_q + 1'b1 >= list_count_q[carrier_q] && carrier_active_i[carrier_q] &&
      taken_q < regs_confirm_max_i[carrier_q];

  logic [NUM_CARRIERS-1:0] list_pending;
  logic list_any;
  logic [CARRIER_W-1:0] list_carrier;
  always_comb begin
    list_any = 1'b0;
    list_carrier = '0;
    for (int carrier = NUM_CARRIERS - 1; carrier >= 0; carrier--) begin
      list_pending[carrier] = list_valid_q[carrier] && list_count_q[carrier] != '0;
      if (list_pending[carrier]) begin
        list_any = 1'b1;
        list_carrier = CARRIER_W'(carrier);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_q <= '0;
      list_count_q <= '0;
      list_valid_q <= '0;
    end else begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (!carrier_active_i[carrier]) begin
          list_valid_q[carrier] <= 1'b0;
        end else if (search_ctrl_peaks_valid_i[carrier] &&
                     !(list_valid_q[carrier] && state_q != WALK_IDLE &&
                       carrier_q == CARRIER_W'(carrier))) begin
          // a list arriving while the previous one is walked replaces it afterwards
          list_q[carrier] <= search_ctrl_peaks_i[carrier];
          list_count_q[carrier] <= search_ctrl_peak_count_i[carrier];
          list_valid_q[carrier] <= 1'b1;
        end else if (state_q == WALK_NEXT && carrier_q == CARRIER_W'(carrier) &&
                     (peak_q + 1'b1 >= list_count_q[carrier]) && !second_walk) begin
          list_valid_q[carrier] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WALK_IDLE;
      for_entry_q <= 1'b0;
      resume_q <= 1'b0;
      mod_cell_q <= '0;
      mod_carrier_q <= '0;
      carrier_q <= '0;
      peak_q <= '0;
      second_pass_q <= 1'b0;
      deferred_q <= 1'b0;
      taken_q <= '0;
      rem_q <= '0;
      step_q <= '0;
      step_lo_q <= '0;
      count_q <= '0;
      peak_mod_q <= '0;
      take_cell_q <= '0;
      seed_lo_q <= '0;
      seed_hi_q <= '0;
      mod_gen_q <= '0;
      matched_q <= 1'b0;
      near_q <= 1'b0;
      free_found_q <= 1'b0;
      free_cell_q <= '0;
      entry_mod_q <= '0;
      entry_mod_valid_q <= '0;
      entry_mod_gen_q <= '0;
      entry_walk_q <= '0;
      entry_hyp_q <= '0;
    end else begin
      case (state_q)
        WALK_IDLE: begin
          if (entry_need_any) begin
            for_entry_q <= 1'b1;
            resume_q <= 1'b0;
            mod_cell_q <= entry_need_cell;
            mod_carrier_q <= CARRIER_W'(carrier_of(int'(entry_need_cell)));
            carrier_q <= CARRIER_W'(carrier_of(int'(entry_need_cell)));
            seed_lo_q <= entry_seed_lo;
            seed_hi_q <= entry_seed_hi;
            mod_gen_q <= table_entries_i[entry_need_cell].gen;
            state_q <= WALK_ENTRY_ADD;
          end else if (list_any) begin
            for_entry_q <= 1'b0;
            carrier_q <= list_carrier;
            peak_q <= '0;
            second_pass_q <= 1'b0;
            deferred_q <= 1'b0;
            taken_q <= '0;
            entry_walk_q <= '0;
            state_q <= WALK_PEAK;
          end
        end
        WALK_ENTRY_ADD: begin
          rem_q   <= WIDE_W'({seed_hi_q + (INDEX_W - 24)'(seed_lo_q[24]), seed_lo_q[23:0]});
          step_q  <= WIDE_W'(half_frame(carrier_bw_i[mod_carrier_q])) << LAST_STEP;
          count_q <= '0;
          state_q <= WALK_STEP_LO;
        end
        WALK_PEAK: begin
          rem_q   <= WIDE_W'(peak.index);
          step_q  <= WIDE_W'(half_frame(carrier_bw_i[carrier_q])) << LAST_STEP;
          count_q <= '0;
          state_q <= WALK_STEP_LO;
        end
        WALK_STEP_LO: begin
          step_lo_q <= {1'b0, rem_q[WIDE_HALF_W-1:0]} - {1'b0, step_q[WIDE_HALF_W-1:0]};
          state_q   <= WALK_STEP_HI;
        end
        WALK_STEP_HI: begin
          logic [WIDE_HALF_W:0] high;
          high = {1'b0, rem_q[WIDE_W-1:WIDE_HALF_W]} - {1'b0, step_q[WIDE_W-1:WIDE_HALF_W]} -
              (WIDE_HALF_W + 1)'(step_lo_q[WIDE_HALF_W]);
          if (!high[WIDE_HALF_W]) rem_q <= {high[WIDE_HALF_W-1:0], step_lo_q[WIDE_HALF_W-1:0]};
          step_q  <= step_q >> 1;
          count_q <= count_q + 1'b1;
          if (count_q == LAST_STEP) state_q <= WALK_MATCH;
          else state_q <= WALK_STEP_LO;
        end
        WALK_MATCH: begin
          if (for_entry_q) begin
            entry_mod_q[mod_cell_q] <= rem_q[MOD_W-1:0];
            entry_mod_valid_q[mod_cell_q] <= 1'b1;
            entry_mod_gen_q[mod_cell_q] <= mod_gen_q;
            for_entry_q <= 1'b0;
            resume_q <= 1'b0;
            state_q <= resume_q ? WALK_COMPARE : WALK_IDLE;
          end else begin
            peak_mod_q <= rem_q[MOD_W-1:0];
            state_q <= WALK_COMPARE;
          end
        end
        // The match against the entries is registered before the take request, because the
        // request selects the cell table's operation in the same cycle. A take that waits
        // compares again.
        WALK_COMPARE: begin
          matched_q <= matched;
          near_q <= near;
          free_found_q <= free_found;
          free_cell_q <= free_cell;
          state_q <= WALK_TAKE;
        end
        WALK_TAKE: begin
          // An entry seeded while the walk waits here gets its position now, and the peak is
          // compared again, because positions are otherwise only found from the idle state.
          if (entry_need_any) begin
            for_entry_q <= 1'b1;
            resume_q <= 1'b1;
            mod_cell_q <= entry_need_cell;
            mod_carrier_q <= CARRIER_W'(carrier_of(int'(entry_need_cell)));
            seed_lo_q <= entry_seed_lo;
            seed_hi_q <= entry_seed_hi;
            mod_gen_q <= table_entries_i[entry_need_cell].gen;
            state_q <= WALK_ENTRY_ADD;
          end else if (!matched_q && near_q && !second_pass_q) begin
            deferred_q <= 1'b1;
            state_q <= WALK_NEXT;
          end else if (matched_q || !free_found_q || taken_q >= regs_confirm_max_i[carrier_q] ||
                       !carrier_active_i[carrier_q]) begin
            state_q <= WALK_NEXT;
          end else if (table_hw_ready_i) begin
            take_cell_q <= free_cell_q;
            state_q <= WALK_WAIT;
          end else begin
            state_q <= WALK_COMPARE;
          end
        end
        WALK_WAIT: begin
          if (take_done) begin
            if (table_hw_ok_i) begin
              taken_q <= taken_q + 1'b1;
              entry_mod_q[take_cell_q] <= peak_mod_q;
              entry_mod_valid_q[take_cell_q] <= 1'b1;
              entry_mod_gen_q[take_cell_q] <= table_entries_i[take_cell_q].gen;
              entry_walk_q[take_cell_q] <= 1'b1;
              entry_hyp_q[take_cell_q] <= peak.hypothesis;
            end
            state_q <= WALK_NEXT;
          end
        end
        WALK_NEXT: begin
          if (second_walk) begin
            peak_q <= '0;
            second_pass_q <= 1'b1;
            state_q <= WALK_PEAK;
          end else begin
            peak_q <= peak_q + 1'b1;
            if (peak_q + 1'b1 >= list_count_q[carrier_q] || !carrier_active_i[carrier_q]) begin
              state_q <= WALK_IDLE;
            end else begin
              state_q <= WALK_PEAK;
            end
          end
        end
        default: state_q <= WALK_IDLE;
      endcase

      for (int index = 0; index < NUM_CELLS; index++) begin
        if (table_entries_i[index].state == CELL_FREE &&
            !(state_q == WALK_WAIT && take_cell_q == CELL_IDX_W'(index))) begin
          entry_mod_valid_q[index] <= 1'b0;
          entry_walk_q[index] <= 1'b0;
        end
      end
    end
  end

  // take request, one cycle wide, with the root in the identity field
  always_comb begin
    match_hw_valid_o = state_q == WALK_TAKE && !entry_need_any && !matched_q &&
        !(near_q && !second_pass_q) && free_found_q &&
        taken_q < regs_confirm_max_i[carrier_q] && carrier_active_i[carrier_q];
    match_hw_o = '0;
    match_hw_o.op = HW_TAKE;
    match_hw_o.target = CELL_W'((int'(carrier_q) << ENTRY_W) | int'(free_cell_q[ENTRY_BITS-1:0]));
    match_hw_o.gen = table_entries_i[free_cell_q].gen;
    match_hw_o.params.cell_id = CELL_ID_W'(peak.root);
  end

  assign take_done = table_hw_done_i && table_hw_cell_i == number_of(take_cell_q);
  assign match_start_valid_o = state_q == WALK_WAIT && take_done && table_hw_ok_i;
  assign match_start_cell_o = take_cell_q;
  assign match_start_peak_o = peak;

  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      match_busy_o[carrier] = list_valid_q[carrier];
    end
  end

endmodule
