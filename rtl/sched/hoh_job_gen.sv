module hoh_job_gen
  import hoh_pkg::*;
  import hoh_sched_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 2,
    parameter int unsigned NUM_ENTRIES = 8,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES,
    localparam int unsigned CELL_IDX_W = $clog2(NUM_CELLS)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [NUM_CARRIERS-1:0] soft_reset_i,
    input logic [     CYCLE_W-1:0] now_i,

    input hoh_cell_cfg_t [   NUM_CELLS-1:0]              cell_cfg_i,
    input hoh_bw_e       [NUM_CARRIERS-1:0]              carrier_bw_i,
    input logic          [NUM_CARRIERS-1:0][ SPAN_W-1:0] carrier_backoff_i,
    input logic          [NUM_CARRIERS-1:0][INDEX_W-1:0] carrier_index_i,

    // frame timing from the loop command port
    input  logic                  timing_valid_i,
    input  logic [CELL_IDX_W-1:0] timing_cell_i,
    input  logic [   INDEX_W-1:0] timing_frame_start_i,
    input  logic [    FRAC_W-1:0] timing_frame_frac_i,
    input  logic [   INDEX_W-1:0] timing_effective_i,
    output logic [ NUM_CELLS-1:0] cell_inflight_o,
    input  logic [ NUM_CELLS-1:0] cell_hold_i,

    // cursor of every entry, for the loop command hold
    output logic [NUM_CELLS-1:0][INDEX_W-1:0] cell_cursor_o,
    output logic [NUM_CELLS-1:0]              cell_armed_o,
    output logic [NUM_CELLS-1:0]              cell_moving_o,
    output logic [NUM_CELLS-1:0][INDEX_W-1:0] cell_open_o,
    output logic [NUM_CELLS-1:0][INDEX_W-1:0] cell_made_end_o,

    output logic     job_valid_o,
    input  logic     job_ready_i,
    output hoh_job_t job_o,

    output logic     late_valid_o,
    input  logic     late_ready_i,
    output hoh_job_t late_job_o
);

  localparam int unsigned WALK = (NUM_CELLS < 8) ? 8 : NUM_CELLS;
  localparam int unsigned WALK_W = $clog2(WALK);
  localparam int unsigned STAGES = 6;
  localparam logic [SPAN_W-1:0] STALE_LAG = SPAN_W'(CAPTURE_DEPTH - CAPTURE_GUARD);
  localparam int unsigned MOVE_W = 21;

  typedef enum logic [1:0] {
    VISIT_IDLE   = 2'd0,
    VISIT_INIT   = 2'd1,
    VISIT_ADJUST = 2'd2,
    VISIT_WINDOW = 2'd3
  } visit_e;

  // each stage reads the part of a visit it needs
  typedef struct packed {
    visit_e                visit;
    logic [CELL_IDX_W-1:0] cell_index;
    logic [CARRIER_W-1:0]  carrier;
    logic [ENTRY_W-1:0]    entry;
    hoh_cell_cfg_t         cfg;
    hoh_bw_e               bw;
    logic [SPAN_W-1:0]     backoff;
    logic [INDEX_W-1:0]    index;
    logic [INDEX_W-1:0]    cursor;
    logic [INDEX_W-1:0]    open;
    logic [INDEX_W-1:0]    frame_start;
    logic [INDEX_W-1:0]    cursor_frame;
    logic [FRAC_W-1:0]     frame_frac;
    logic [FRAC_W-1:0]     cursor_frac;
    logic [INDEX_W-1:0]    effective;
    logic [SLOT_W-1:0]     slot;
    logic [SYMBOL_W-1:0]   symbol;
    logic                  antenna;
    logic                  catchup;
  } visit_t;

  // Per-subcarrier ramp (backoff + fraction) * 2^32 / N that moves tap 0 from the window start
  // onto the cell's timing. At 1536 points the two constant products are rounded, which leaves
  // an error below 2^-17 turn at the band edge. They are registered a stage ahead of the sum.
  function automatic logic [PHASE_W-1:0] ramp_step(
      hoh_bw_e bw, logic [SPAN_W-1:0] backoff, logic [FRAC_W-1:0] frac,
      logic [PHASE_W-1:0] backoff_product, logic [PHASE_W-1:0] frac_product);
    logic [PHASE_W-1:0] delay;
    delay = PHASE_W'({backoff, FRAC_W'(0)}) + PHASE_W'(frac);
    case (bw)
      BW_1M4:  return delay << 17;
      BW_3M:   return delay << 16;
      BW_5M:   return delay << 15;
      BW_10M:  return delay << 14;
      BW_15M:  return backoff_product + frac_product;
      default: return delay << 13;
    endcase
  endfunction

  logic [PHASE_W-1:0] ramp4_q;

  // per-entry state
  logic [NUM_CELLS-1:0][INDEX_W-1:0] cursor_q;
  logic [NUM_CELLS-1:0][INDEX_W-1:0] open_q;
  logic [NUM_CELLS-1:0][INDEX_W-1:0] made_end_q;
  logic [NUM_CELLS-1:0][INDEX_W-1:0] cursor_frame_q;
  logic [NUM_CELLS-1:0][INDEX_W-1:0] frame_start_q;
  logic [NUM_CELLS-1:0][FRAC_W-1:0] frame_frac_q;
  logic [NUM_CELLS-1:0][FRAC_W-1:0] cursor_frac_q;
  logic [NUM_CELLS-1:0][INDEX_W-1:0] effective_q;
  logic [NUM_CELLS-1:0][SLOT_W-1:0] slot_q;
  logic [NUM_CELLS-1:0][SYMBOL_W-1:0] symbol_q;
  logic [NUM_CELLS-1:0] antenna_q;
  logic [NUM_CELLS-1:0] armed_q;
  logic [NUM_CELLS-1:0][GEN_W-1:0] armed_gen_q;
  logic [NUM_CELLS-1:0] loaded_q;
  logic [NUM_CELLS-1:0][GEN_W-1:0] loaded_gen_q;
  logic [NUM_CELLS-1:0] dirty_q;
  logic [NUM_CELLS-1:0] catchup_q;

  logic [WALK_W-1:0] walk_q;
  visit_t stage_q[1:STAGES-1];

  function automatic logic [CARRIER_W-1:0] carrier_of(int unsigned cell_index);
    return CARRIER_W'(cell_index / NUM_ENTRIES);
  endfunction

  // walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_q <= '0;
    else walk_q <= (walk_q == WALK_W'(WALK - 1)) ? '0 : walk_q + 1'b1;
  end

  // g0: pick the entry and its visit kind
  visit_t visit0;
  always_comb begin
    int unsigned cell_index;
    cell_index = 32'(walk_q);
    visit0 = '0;
    if (cell_index < NUM_CELLS) begin
      visit0.cell_index = CELL_IDX_W'(cell_index);
      visit0.carrier = carrier_of(cell_index);
      visit0.entry = ENTRY_W'(cell_index % NUM_ENTRIES);
      visit0.cfg = cell_cfg_i[cell_index];
      visit0.bw = carrier_bw_i[carrier_of(cell_index)];
      visit0.backoff = carrier_backoff_i[carrier_of(cell_index)];
      visit0.index = carrier_index_i[carrier_of(cell_index)];
      visit0.cursor = cursor_q[cell_index];
      visit0.open = open_q[cell_index];
      visit0.frame_start = frame_start_q[cell_index];
      visit0.cursor_frame = cursor_frame_q[cell_index];
      visit0.frame_frac = frame_frac_q[cell_index];
      visit0.cursor_frac = cursor_frac_q[cell_index];
      visit0.effective = effective_q[cell_index];
      visit0.slot = slot_q[cell_index];
      visit0.symbol = symbol_q[cell_index];
      visit0.antenna = antenna_q[cell_index];
      visit0.catchup = catchup_q[cell_index];
      if (!loaded_q[cell_index] || loaded_gen_q[cell_index] != cell_cfg_i[cell_index].gen ||
          soft_reset_i[carrier_of(
              cell_index
          )] || cell_hold_i[cell_index]) begin
        visit0.visit = VISIT_IDLE;
      end else if (!armed_q[cell_index] || armed_gen_q[cell_index] != cell_cfg_i[cell_index].gen) begin
        visit0.visit = VISIT_INIT;
      end else if (dirty_q[cell_index]) begin
        visit0.visit = VISIT_ADJUST;
      end else begin
        visit0.visit = VISIT_WINDOW;
      end
    end
  end

  // g1: low halves
  logic [CYCLE_W:0] diff_lo_q;
  logic [CYCLE_W:0] reach_lo_q;
  logic [CYCLE_W:0] start_lo_q;
  logic signed [MOVE_W-1:0] move_q;
  logic [MOVE_W-1:0] radio_frame_q;
  logic [CYCLE_W:0] init_lo_q;
  logic [SPAN_W-1:0] step_q;
  logic [SYMBOL_W-1:0] next_symbol_q;
  logic [SLOT_W-1:0] next_slot_q;
  logic [SPAN_W-1:0] reference_span_q;
  logic [CYCLE_W:0] open_lo_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diff_lo_q <= '0;
      reach_lo_q <= '0;
      start_lo_q <= '0;
      move_q <= '0;
      radio_frame_q <= '0;
      init_lo_q <= '0;
      step_q <= '0;
      next_symbol_q <= '0;
      next_slot_q <= '0;
      reference_span_q <= '0;
      open_lo_q <= '0;
    end else begin
      logic last_symbol;
      diff_lo_q <= {1'b0, visit0.index[CYCLE_W-1:0]} - {1'b0, visit0.cursor[CYCLE_W-1:0]};
      reach_lo_q <= {1'b0, visit0.cursor[CYCLE_W-1:0]} - {1'b0, visit0.effective[CYCLE_W-1:0]};
      start_lo_q <= {1'b0, visit0.cursor[CYCLE_W-1:0]} - (CYCLE_W + 1)'(visit0.backoff);
      open_lo_q <= {1'b0, visit0.open[CYCLE_W-1:0]} + (CYCLE_W + 1)'(bw_slot_samples(visit0.bw));
      move_q <= visit0.frame_start[MOVE_W-1:0] - visit0.cursor_frame[MOVE_W-1:0];
      radio_frame_q <= MOVE_W'(20 * bw_slot_samples(visit0.bw));
      init_lo_q <= {1'b0, visit0.frame_start[CYCLE_W-1:0]} +
          (CYCLE_W + 1)'(visit0.cfg.extended_cp ? sched_cp_extended(
          visit0.bw
      ) : sched_cp_first(
          visit0.bw
      ));
      last_symbol = visit0.symbol == (visit0.cfg.extended_cp ? SYMBOL_W'(5) : SYMBOL_W'(6));
      next_symbol_q <= last_symbol ? '0 : visit0.symbol + 1'b1;
      next_slot_q <= !last_symbol ? visit0.slot :
          (visit0.slot == SLOT_W'(19)) ? '0 : visit0.slot + 1'b1;
      step_q <= sched_points(
          visit0.bw
      ) + (visit0.cfg.extended_cp ? sched_cp_extended(
          visit0.bw
      ) : last_symbol ? sched_cp_first(
          visit0.bw
      ) : sched_cp_other(
          visit0.bw
      ));

      // from the symbol 0 start to the end of the slot's last reference window
      reference_span_q <= sched_points(
          visit0.bw
      ) + (visit0.cfg.extended_cp ? SPAN_W'(3) * (sched_points(
          visit0.bw
      ) + sched_cp_extended(
          visit0.bw
      )) : SPAN_W'(4) * (sched_points(
          visit0.bw
      ) + sched_cp_other(
          visit0.bw
      )));
    end
  end

  // g2: high halves
  logic [INDEX_W-1:0] diff_q;
  logic reached2_q;
  logic [INDEX_W-1:0] start_q;
  logic signed [MOVE_W-1:0] move2_q;
  logic [INDEX_W-1:0] init_q;
  logic [SPAN_W-1:0] step2_q;
  logic [SYMBOL_W-1:0] next_symbol2_q;
  logic [SLOT_W-1:0] next_slot2_q;
  logic [SPAN_W-1:0] reference_span2_q;
  logic [INDEX_W-1:0] open_next2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diff_q <= '0;
      reached2_q <= 1'b0;
      start_q <= '0;
      move2_q <= '0;
      init_q <= '0;
      step2_q <= '0;
      next_symbol2_q <= '0;
      next_slot2_q <= '0;
      reference_span2_q <= '0;
      open_next2_q <= '0;
    end else begin
      /* verilator lint_off UNUSEDSIGNAL */
      visit_t visit;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [INDEX_W-CYCLE_W-1:0] reach_hi;
      logic signed [MOVE_W-1:0] half_frame;
      visit = stage_q[1];
      reach_hi = visit.cursor[INDEX_W-1:CYCLE_W] - visit.effective[INDEX_W-1:CYCLE_W] -
          (INDEX_W - CYCLE_W)'(reach_lo_q[CYCLE_W]);
      reached2_q <= !reach_hi[INDEX_W-CYCLE_W-1];
      diff_q <= {
        visit.index[INDEX_W-1:CYCLE_W] - visit.cursor[INDEX_W-1:CYCLE_W] -
                 (INDEX_W - CYCLE_W)'(diff_lo_q[CYCLE_W]),
        diff_lo_q[CYCLE_W-1:0]
      };
      start_q <= {
        visit.cursor[INDEX_W-1:CYCLE_W] - (INDEX_W - CYCLE_W)'(start_lo_q[CYCLE_W]),
        start_lo_q[CYCLE_W-1:0]
      };

      // The loop names the frame of its latest slot, which is one radio frame off the cursor's
      // own frame across a slot wrap, so the move is taken modulo a radio frame.
      half_frame = $signed({1'b0, radio_frame_q[MOVE_W-1:1]});
      if (move_q > half_frame) move2_q <= move_q - $signed(radio_frame_q);
      else if (move_q < -half_frame) move2_q <= move_q + $signed(radio_frame_q);
      else move2_q <= move_q;
      init_q <= {
        visit.frame_start[INDEX_W-1:CYCLE_W] + (INDEX_W - CYCLE_W)'(init_lo_q[CYCLE_W]),
        init_lo_q[CYCLE_W-1:0]
      };
      open_next2_q <= {
        visit.open[INDEX_W-1:CYCLE_W] + (INDEX_W - CYCLE_W)'(open_lo_q[CYCLE_W]),
        open_lo_q[CYCLE_W-1:0]
      };
      step2_q <= step_q;
      next_symbol2_q <= next_symbol_q;
      next_slot2_q <= next_slot_q;
      reference_span2_q <= reference_span_q;
    end
  end

  // g3: window decisions
  logic ready3_q;
  logic passed3_q;
  logic reached3_q;
  logic stale3_q;
  logic needed3_q;
  logic final3_q;
  logic [SPAN_W-1:0] remaining3_q;
  logic [INDEX_W-1:0] start3_q;
  logic [CYCLE_W:0] adjust_lo3_q;
  logic move_back3_q;
  logic [INDEX_W-1:0] init3_q;
  logic [SPAN_W-1:0] step3_q;
  logic [SYMBOL_W-1:0] next_symbol3_q;
  logic [SLOT_W-1:0] next_slot3_q;
  logic [INDEX_W-1:0] open_next3_q;
  logic [CYCLE_W:0] open_adjust_lo3_q;
  logic [PHASE_W-1:0] ramp_backoff3_q;
  logic [PHASE_W-1:0] ramp_frac3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready3_q <= 1'b0;
      passed3_q <= 1'b0;
      reached3_q <= 1'b0;
      stale3_q <= 1'b0;
      needed3_q <= 1'b0;
      final3_q <= 1'b0;
      remaining3_q <= '0;
      start3_q <= '0;
      adjust_lo3_q <= '0;
      move_back3_q <= 1'b0;
      init3_q <= '0;
      step3_q <= '0;
      next_symbol3_q <= '0;
      next_slot3_q <= '0;
      open_next3_q <= '0;
      open_adjust_lo3_q <= '0;
      ramp_backoff3_q <= '0;
      ramp_frac3_q <= '0;
    end else begin
      /* verilator lint_off UNUSEDSIGNAL */
      visit_t visit;
      /* verilator lint_on UNUSEDSIGNAL */
      logic negative;
      logic far;
      logic [CYCLE_W:0] lag;
      logic reference;
      logic [15:0] mask;
      visit = stage_q[2];
      negative = diff_q[INDEX_W-1];
      far = !negative && (diff_q[INDEX_W-1:CYCLE_W] != '0);
      lag = {1'b0, diff_q[CYCLE_W-1:0]} + (CYCLE_W + 1)'(visit.backoff);
      reached3_q <= reached2_q;
      ready3_q <= !negative && (far || lag >= (CYCLE_W + 1)'(sched_points(visit.bw)));
      passed3_q <= !negative && (far || lag >= (CYCLE_W + 1)'(reference_span2_q));
      stale3_q <= far || lag >= (CYCLE_W + 1)'(STALE_LAG - SPAN_W'(8));
      remaining3_q <= STALE_LAG - SPAN_W'(START_SAMPLES) - lag[SPAN_W-1:0];
      reference = (visit.symbol == '0) ||
          (visit.symbol == (visit.cfg.extended_cp ? SYMBOL_W'(3) : SYMBOL_W'(4)));
      mask = 16'(visit.cfg.dl_subframe_mask);
      needed3_q <= visit.cfg.state inside {CELL_TRACK, CELL_LOST} && mask[visit.slot[SLOT_W-1:1]] &&
          (visit.cfg.serving || reference);
      final3_q <= visit.slot == {last_downlink_subframe(visit.cfg.dl_subframe_mask), 1'b1};
      start3_q <= start_q;
      adjust_lo3_q <= {1'b0, visit.cursor[CYCLE_W-1:0]} + {1'b0, CYCLE_W'(move2_q)};
      open_adjust_lo3_q <= {1'b0, visit.open[CYCLE_W-1:0]} + {1'b0, CYCLE_W'(move2_q)};
      open_next3_q <= open_next2_q;
      move_back3_q <= move2_q[MOVE_W-1];
      init3_q <= init_q;
      step3_q <= step2_q;
      next_symbol3_q <= next_symbol2_q;
      next_slot3_q <= next_slot2_q;
      ramp_backoff3_q <= PHASE_W'(visit.backoff) * 32'd2_796_203;
      ramp_frac3_q <= PHASE_W'(visit.cursor_frac) * 32'd10_923;
    end
  end

  // g4: overwrite limit in cycles
  logic ready4_q;
  logic passed4_q;
  logic reached4_q;
  logic stale4_q;
  logic needed4_q;
  logic final4_q;
  logic [SPAN_W+7:0] overwrite4_q;
  logic [INDEX_W-1:0] start4_q;
  logic [INDEX_W-1:0] adjust4_q;
  logic [INDEX_W-1:0] init4_q;
  logic [SPAN_W-1:0] step4_q;
  logic [SYMBOL_W-1:0] next_symbol4_q;
  logic [SLOT_W-1:0] next_slot4_q;
  logic [INDEX_W-1:0] open_next4_q;
  logic [INDEX_W-1:0] open_adjust4_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready4_q <= 1'b0;
      passed4_q <= 1'b0;
      reached4_q <= 1'b0;
      stale4_q <= 1'b0;
      needed4_q <= 1'b0;
      final4_q <= 1'b0;
      overwrite4_q <= '0;
      start4_q <= '0;
      ramp4_q <= '0;
      adjust4_q <= '0;
      init4_q <= '0;
      step4_q <= '0;
      next_symbol4_q <= '0;
      next_slot4_q <= '0;
      open_next4_q <= '0;
      open_adjust4_q <= '0;
    end else begin
      ready4_q <= ready3_q;
      passed4_q <= passed3_q;
      reached4_q <= reached3_q;
      stale4_q <= stale3_q;
      needed4_q <= needed3_q;
      final4_q <= final3_q;
      overwrite4_q <= remaining3_q * sched_cycles_per_sample(stage_q[3].bw);
      start4_q <= start3_q;
      ramp4_q <= ramp_step(
          stage_q[3].bw, stage_q[3].backoff, stage_q[3].cursor_frac, ramp_backoff3_q, ramp_frac3_q
      );
      adjust4_q <= {
        stage_q[3].cursor[INDEX_W-1:CYCLE_W] - (INDEX_W - CYCLE_W)'(move_back3_q) +
            (INDEX_W - CYCLE_W)'(adjust_lo3_q[CYCLE_W]),
        adjust_lo3_q[CYCLE_W-1:0]
      };
      open_adjust4_q <= {
        stage_q[3].open[INDEX_W-1:CYCLE_W] - (INDEX_W - CYCLE_W)'(move_back3_q) +
            (INDEX_W - CYCLE_W)'(open_adjust_lo3_q[CYCLE_W]),
        open_adjust_lo3_q[CYCLE_W-1:0]
      };
      open_next4_q <= open_next3_q;
      init4_q <= init3_q;
      step4_q <= step3_q;
      next_symbol4_q <= next_symbol3_q;
      next_slot4_q <= next_slot3_q;
    end
  end

  // g5: job out
  logic [CYCLE_W-1:0] budget5;
  logic [CYCLE_W-1:0] deadline5;
  logic window5;
  logic visit5;
  logic skip5;
  logic settle5;
  logic normal5;
  logic emit5;
  logic advance5;
  logic flip5;

  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    visit_t visit;
    /* verilator lint_on UNUSEDSIGNAL */
    visit = stage_q[4];
    budget5 = sched_record_budget(visit.bw);
    deadline5 = (CYCLE_W'(overwrite4_q) < budget5) ? now_i + CYCLE_W'(overwrite4_q) :
        now_i + budget5;
    visit5 = (visit.visit == VISIT_WINDOW || (visit.visit == VISIT_ADJUST && !reached4_q)) &&
        !soft_reset_i[visit.carrier];
    window5 = visit5 && ready4_q;

    // After a timing load, slots whose last reference window is already complete are skipped
    // whole, without jobs or drops. The last downlink slot of the frame is never skipped, so the
    // first measured slot lies in the frame that the loops were loaded with.
    if (visit.symbol != '0) begin
      skip5   = visit5 && visit.catchup && ready4_q;
      settle5 = 1'b0;
    end else begin
      skip5   = visit5 && visit.catchup && passed4_q && !final4_q;
      settle5 = visit5 && visit.catchup && !(passed4_q && !final4_q);
    end
    normal5 = !visit.catchup || settle5;

    job_valid_o = window5 && normal5 && needed4_q && !stale4_q;
    job_o = '0;
    job_o.job_type = visit.cfg.serving ? JOB_DATA : JOB_TRACK;
    job_o.carrier = visit.carrier;
    job_o.antenna = visit.antenna;
    job_o.entry = visit.entry;
    job_o.gen = visit.cfg.gen;
    job_o.slot = visit.slot;
    job_o.symbol = visit.symbol;
    job_o.start_index = start4_q;
    job_o.size = bw_fft_size(visit.bw);
    job_o.extended_cp = visit.cfg.extended_cp;
    job_o.ifo = visit.cfg.ifo;
    job_o.ramp_step = ramp4_q;
    job_o.ready_time = now_i;
    job_o.deadline = deadline5;
    late_valid_o = window5 && normal5 && needed4_q && stale4_q;
    late_job_o = job_o;
  end

  always_comb begin
    logic taken;
    emit5 = job_valid_o && job_ready_i;
    taken = emit5 || (late_valid_o && late_ready_i);
    flip5 = taken && !stage_q[4].antenna;
    advance5 = skip5 || (window5 && normal5 && (!needed4_q || (taken && stage_q[4].antenna)));
  end

  // g6: write back
  logic advance6_q;
  logic settle6_q;
  logic reached6_q;
  logic flip6_q;
  logic [CYCLE_W:0] cursor_lo6_q;
  logic emit6_q;
  logic [CYCLE_W:0] made_end_lo6_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      advance6_q <= 1'b0;
      settle6_q <= 1'b0;
      reached6_q <= 1'b0;
      flip6_q <= 1'b0;
      cursor_lo6_q <= '0;
      emit6_q <= 1'b0;
      made_end_lo6_q <= '0;
    end else begin
      advance6_q <= advance5;
      settle6_q <= settle5;
      reached6_q <= reached4_q;
      flip6_q <= flip5;
      cursor_lo6_q <= {1'b0, stage_q[4].cursor[CYCLE_W-1:0]} + (CYCLE_W + 1)'(step4_q);
      emit6_q <= emit5;
      made_end_lo6_q <= {1'b0, start4_q[CYCLE_W-1:0]} + (CYCLE_W + 1)'(sched_points(stage_q[4].bw));
    end
  end

  logic [SYMBOL_W-1:0] next_symbol6_q;
  logic [  SLOT_W-1:0] next_slot6_q;
  logic [ INDEX_W-1:0] adjust6_q;
  logic [ INDEX_W-1:0] init6_q;
  logic [ INDEX_W-1:0] open_next6_q;
  logic [ INDEX_W-1:0] open_adjust6_q;
  logic [INDEX_W-1:CYCLE_W] start6_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_symbol6_q <= '0;
      next_slot6_q <= '0;
      adjust6_q <= '0;
      init6_q <= '0;
      open_next6_q <= '0;
      open_adjust6_q <= '0;
      start6_q <= '0;
    end else begin
      start6_q <= start4_q[INDEX_W-1:CYCLE_W];
      open_next6_q <= open_next4_q;
      open_adjust6_q <= open_adjust4_q;
      next_symbol6_q <= next_symbol4_q;
      next_slot6_q <= next_slot4_q;
      adjust6_q <= adjust4_q;
      init6_q <= init4_q;
    end
  end

  // pipeline of visits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage < STAGES; stage++) stage_q[stage] <= '0;
    end else begin
      stage_q[1] <= visit0;
      for (int stage = 2; stage < STAGES; stage++) stage_q[stage] <= stage_q[stage-1];
    end
  end

  always_comb begin
    cell_inflight_o = '0;
    if (visit0.visit != VISIT_IDLE) cell_inflight_o[visit0.cell_index] = 1'b1;
    for (int stage = 1; stage < STAGES; stage++) begin
      if (stage_q[stage].visit != VISIT_IDLE) cell_inflight_o[stage_q[stage].cell_index] = 1'b1;
    end
  end

  // entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cursor_q <= '0;
      open_q <= '0;
      made_end_q <= '0;
      cursor_frame_q <= '0;
      frame_start_q <= '0;
      frame_frac_q <= '0;
      cursor_frac_q <= '0;
      effective_q <= '0;
      slot_q <= '0;
      symbol_q <= '0;
      antenna_q <= '0;
      armed_q <= '0;
      armed_gen_q <= '0;
      loaded_q <= '0;
      loaded_gen_q <= '0;
      dirty_q <= '0;
      catchup_q <= '0;
    end else begin
      /* verilator lint_off UNUSEDSIGNAL */
      visit_t visit;
      /* verilator lint_on UNUSEDSIGNAL */
      visit = stage_q[5];
      case (visit.visit)
        VISIT_INIT: begin
          cursor_q[visit.cell_index] <= init6_q;
          open_q[visit.cell_index] <= visit.frame_start;
          made_end_q[visit.cell_index] <= visit.frame_start;
          cursor_frame_q[visit.cell_index] <= visit.frame_start;
          slot_q[visit.cell_index] <= '0;
          symbol_q[visit.cell_index] <= '0;
          antenna_q[visit.cell_index] <= 1'b0;
          armed_q[visit.cell_index] <= 1'b1;
          armed_gen_q[visit.cell_index] <= visit.cfg.gen;
          dirty_q[visit.cell_index] <= 1'b0;
          catchup_q[visit.cell_index] <= 1'b1;
          cursor_frac_q[visit.cell_index] <= visit.frame_frac;
        end
        // a new timing waits for the first window at or after its effective index
        VISIT_ADJUST, VISIT_WINDOW: begin
          // first sample after the last window made
          if (emit6_q) begin
            made_end_q[visit.cell_index] <= {
              start6_q + (INDEX_W - CYCLE_W)'(made_end_lo6_q[CYCLE_W]),
              made_end_lo6_q[CYCLE_W-1:0]
            };
          end
          if (visit.visit == VISIT_ADJUST && reached6_q) begin
            cursor_q[visit.cell_index] <= adjust6_q;
            open_q[visit.cell_index] <= open_adjust6_q;
            cursor_frame_q[visit.cell_index] <= visit.frame_start;
            cursor_frac_q[visit.cell_index] <= visit.frame_frac;
            dirty_q[visit.cell_index] <= 1'b0;
          end else begin
            if (settle6_q) catchup_q[visit.cell_index] <= 1'b0;
            if (flip6_q) antenna_q[visit.cell_index] <= 1'b1;

            // the first window of a slot, made or passed over, closes the slot to new sets
            if ((flip6_q || advance6_q) && visit.symbol == '0 && !visit.antenna) begin
              open_q[visit.cell_index] <= open_next6_q;
            end
            if (advance6_q) begin
              cursor_q[visit.cell_index] <= {
                visit.cursor[INDEX_W-1:CYCLE_W] + (INDEX_W - CYCLE_W)'(cursor_lo6_q[CYCLE_W]),
                cursor_lo6_q[CYCLE_W-1:0]
              };
              slot_q[visit.cell_index] <= next_slot6_q;
              symbol_q[visit.cell_index] <= next_symbol6_q;
              antenna_q[visit.cell_index] <= 1'b0;
            end
          end
        end
        default: ;
      endcase

      // timing loads, never while the entry is in the pipeline
      if (timing_valid_i) begin
        frame_start_q[timing_cell_i] <= timing_frame_start_i;
        frame_frac_q[timing_cell_i] <= timing_frame_frac_i;
        effective_q[timing_cell_i] <= timing_effective_i;
        loaded_q[timing_cell_i] <= 1'b1;
        loaded_gen_q[timing_cell_i] <= cell_cfg_i[timing_cell_i].gen;
        dirty_q[timing_cell_i] <= armed_q[timing_cell_i] &&
            armed_gen_q[timing_cell_i] == cell_cfg_i[timing_cell_i].gen;
      end

      for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
        if (soft_reset_i[carrier_of(cell_index)]) begin
          loaded_q[cell_index] <= 1'b0;
          armed_q[cell_index]  <= 1'b0;
          dirty_q[cell_index]  <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
      cell_armed_o[cell_index] = armed_q[cell_index] &&
          armed_gen_q[cell_index] == cell_cfg_i[cell_index].gen && loaded_q[cell_index] &&
          loaded_gen_q[cell_index] == cell_cfg_i[cell_index].gen;
    end
  end

  assign cell_cursor_o = cursor_q;
  assign cell_moving_o = dirty_q;
  assign cell_open_o = open_q;
  assign cell_made_end_o = made_end_q;

endmodule
