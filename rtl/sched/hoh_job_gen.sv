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
  localparam int unsigned STAGES = 5;
  localparam logic [SPAN_W-1:0] STALE_LAG = SPAN_W'(CAPTURE_DEPTH - CAPTURE_GUARD);
  localparam int unsigned MOVE_W = 21;

  typedef enum logic [1:0] {
    VISIT_IDLE   = 2'd0,
    VISIT_INIT   = 2'd1,
    VISIT_ADJUST = 2'd2,
    VISIT_WINDOW = 2'd3
  } visit_e;

  // A visit narrows as it moves down the pipeline. Each stage holds only the fields that it or
  // a later stage reads, and loads them only for a visit that is not idle.
  typedef struct packed {
    logic [CELL_IDX_W-1:0] cell_index;
    logic [GEN_W-1:0]      gen;
    logic [INDEX_W-1:0]    cursor;
    logic [INDEX_W-1:0]    frame_start;
    logic [FRAC_W-1:0]     frame_frac;
    logic [SYMBOL_W-1:0]   symbol;
    logic                  antenna;
  } visit_back_t;

  typedef struct packed {
    visit_back_t              back;
    logic [CARRIER_W-1:0]     carrier;
    logic [ENTRY_W-1:0]       entry;
    logic                     serving;
    logic                     extended_cp;
    logic [PILOT_SHIFT_W-1:0] pilot_shift;
    logic signed [IFO_W-1:0]  ifo;
    hoh_bw_e                  bw;
    logic [SLOT_W-1:0]        slot;
    logic                     catchup;
  } visit_job_t;

  typedef struct packed {
    visit_job_t         job;
    logic [SPAN_W-1:0]  backoff;
    logic [INDEX_W-1:0] open;
    logic [FRAC_W-1:0]  cursor_frac;
  } visit_decide_t;

  typedef struct packed {
    visit_decide_t   decide;
    hoh_cell_state_e state;
    logic [9:0]      dl_subframe_mask;
  } visit_window_t;

  typedef struct packed {
    visit_window_t      window;
    logic [INDEX_W-1:0] index;
    logic [INDEX_W-1:0] effective;
  } visit_high_t;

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
  logic [NUM_CELLS-1:0] loaded;
  logic [NUM_CELLS-1:0] armed;
  logic [NUM_CELLS-1:0] dirty;
  logic [NUM_CELLS-1:0][INDEX_W-1:0] cursor;
  logic [NUM_CELLS-1:0][INDEX_W-1:0] open;
  logic [NUM_CELLS-1:0][MOVE_W-1:0] cursor_frame;
  logic [NUM_CELLS-1:0][INDEX_W-1:0] frame_start;
  logic [NUM_CELLS-1:0][FRAC_W-1:0] frame_frac;
  logic [NUM_CELLS-1:0][FRAC_W-1:0] cursor_frac;
  logic [NUM_CELLS-1:0][INDEX_W-1:0] effective;
  logic [NUM_CELLS-1:0][SLOT_W-1:0] slot;
  logic [NUM_CELLS-1:0][SYMBOL_W-1:0] symbol;
  logic [NUM_CELLS-1:0] antenna;
  logic [NUM_CELLS-1:0] catchup;

  logic [WALK_W-1:0] walk_q;
  visit_e kind_q[1:STAGES-1];
  visit_high_t stage1_q;
  visit_window_t stage2_q;
  visit_decide_t stage3_q;
  visit_job_t stage4_q;

  function automatic logic [CARRIER_W-1:0] carrier_of(int unsigned cell_index);
    return CARRIER_W'(cell_index / NUM_ENTRIES);
  endfunction

  // walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_q <= '0;
    else walk_q <= (walk_q == WALK_W'(WALK - 1)) ? '0 : walk_q + 1'b1;
  end

  // g0: pick the entry and its visit kind
  visit_e kind0;
  visit_high_t visit0;
  logic [MOVE_W-1:0] cursor_frame0;

  always_comb begin
    int unsigned cell_index;
    cell_index = 32'(walk_q);
    kind0 = VISIT_IDLE;
    visit0 = '0;
    cursor_frame0 = '0;
    if (cell_index < NUM_CELLS) begin
      cursor_frame0 = cursor_frame[cell_index];
      visit0.window.decide.job.back.cell_index = CELL_IDX_W'(cell_index);
      visit0.window.decide.job.back.gen = cell_cfg_i[cell_index].gen;
      visit0.window.decide.job.back.cursor = cursor[cell_index];
      visit0.window.decide.job.back.frame_start = frame_start[cell_index];
      visit0.window.decide.job.back.frame_frac = frame_frac[cell_index];
      visit0.window.decide.job.back.symbol = symbol[cell_index];
      visit0.window.decide.job.back.antenna = antenna[cell_index];
      visit0.window.decide.job.carrier = carrier_of(cell_index);
      visit0.window.decide.job.entry = ENTRY_W'(cell_index % NUM_ENTRIES);
      visit0.window.decide.job.serving = cell_cfg_i[cell_index].serving;
      visit0.window.decide.job.extended_cp = cell_cfg_i[cell_index].extended_cp;
      visit0.window.decide.job.ifo = cell_cfg_i[cell_index].ifo;
      visit0.window.decide.job.pilot_shift = pilot_shift_of(cell_cfg_i[cell_index].cell_id);
      visit0.window.decide.job.bw = carrier_bw_i[carrier_of(cell_index)];
      visit0.window.decide.job.slot = slot[cell_index];
      visit0.window.decide.job.catchup = catchup[cell_index];
      visit0.window.state = cell_cfg_i[cell_index].state;
      visit0.window.dl_subframe_mask = cell_cfg_i[cell_index].dl_subframe_mask;
      visit0.window.decide.backoff = carrier_backoff_i[carrier_of(cell_index)];
      visit0.window.decide.open = open[cell_index];
      visit0.window.decide.cursor_frac = cursor_frac[cell_index];
      visit0.index = carrier_index_i[carrier_of(cell_index)];
      visit0.effective = effective[cell_index];
      if (!loaded[cell_index] || soft_reset_i[carrier_of(
              cell_index
          )] || cell_hold_i[cell_index]) begin
        kind0 = VISIT_IDLE;
      end else if (!armed[cell_index]) begin
        kind0 = VISIT_INIT;
      end else if (dirty[cell_index]) begin
        kind0 = VISIT_ADJUST;
      end else begin
        kind0 = VISIT_WINDOW;
      end
    end
  end

  // short names for the fields that g1 reads
  hoh_bw_e bw0;
  logic [CYCLE_W-1:0] cursor_lo0;
  logic [SYMBOL_W-1:0] symbol0;
  logic [SLOT_W-1:0] slot0;
  logic extended_cp0;

  assign bw0 = visit0.window.decide.job.bw;
  assign cursor_lo0 = visit0.window.decide.job.back.cursor[CYCLE_W-1:0];
  assign symbol0 = visit0.window.decide.job.back.symbol;
  assign slot0 = visit0.window.decide.job.slot;
  assign extended_cp0 = visit0.window.decide.job.extended_cp;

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
      diff_lo_q <= {1'b0, visit0.index[CYCLE_W-1:0]} - {1'b0, cursor_lo0};
      reach_lo_q <= {1'b0, cursor_lo0} - {1'b0, visit0.effective[CYCLE_W-1:0]};
      start_lo_q <= {1'b0, cursor_lo0} - (CYCLE_W + 1)'(visit0.window.decide.backoff);
      open_lo_q <= {1'b0, visit0.window.decide.open[CYCLE_W-1:0]} + (CYCLE_W + 1)'(bw_slot_samples(
          bw0
      ));
      move_q <= visit0.window.decide.job.back.frame_start[MOVE_W-1:0] - cursor_frame0;
      radio_frame_q <= MOVE_W'(20 * bw_slot_samples(bw0));
      init_lo_q <= {1'b0, visit0.window.decide.job.back.frame_start[CYCLE_W-1:0]} +
          (CYCLE_W + 1)'(extended_cp0 ? sched_cp_extended(
          bw0
      ) : sched_cp_first(
          bw0
      ));
      last_symbol = symbol0 == (extended_cp0 ? SYMBOL_W'(5) : SYMBOL_W'(6));
      next_symbol_q <= last_symbol ? '0 : symbol0 + 1'b1;
      next_slot_q <= !last_symbol ? slot0 : (slot0 == SLOT_W'(19)) ? '0 : slot0 + 1'b1;
      step_q <= sched_points(
          bw0
      ) + (extended_cp0 ? sched_cp_extended(
          bw0
      ) : last_symbol ? sched_cp_first(
          bw0
      ) : sched_cp_other(
          bw0
      ));

      // from the symbol 0 start to the end of the slot's last reference window
      reference_span_q <= sched_points(
          bw0
      ) + (extended_cp0 ? SPAN_W'(3) * (sched_points(
          bw0
      ) + sched_cp_extended(
          bw0
      )) : SPAN_W'(4) * (sched_points(
          bw0
      ) + sched_cp_other(
          bw0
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
      visit_high_t visit;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [INDEX_W-CYCLE_W-1:0] reach_hi;
      logic signed [MOVE_W-1:0] half_frame;
      visit = stage1_q;
      reach_hi = visit.window.decide.job.back.cursor[INDEX_W-1:CYCLE_W] - visit.effective[INDEX_W-1:CYCLE_W] -
          (INDEX_W - CYCLE_W)'(reach_lo_q[CYCLE_W]);
      reached2_q <= !reach_hi[INDEX_W-CYCLE_W-1];
      diff_q <= {
        visit.index[INDEX_W-1:CYCLE_W] - visit.window.decide.job.back.cursor[INDEX_W-1:CYCLE_W] -
                 (INDEX_W - CYCLE_W)'(diff_lo_q[CYCLE_W]),
        diff_lo_q[CYCLE_W-1:0]
      };
      start_q <= {
        visit.window.decide.job.back.cursor[INDEX_W-1:CYCLE_W] - (INDEX_W - CYCLE_W)'(start_lo_q[CYCLE_W]),
        start_lo_q[CYCLE_W-1:0]
      };

      // The loop names the frame of its latest slot, which is one radio frame off the cursor's
      // own frame across a slot wrap, so the move is taken modulo a radio frame.
      half_frame = $signed({1'b0, radio_frame_q[MOVE_W-1:1]});
      if (move_q > half_frame) move2_q <= move_q - $signed(radio_frame_q);
      else if (move_q < -half_frame) move2_q <= move_q + $signed(radio_frame_q);
      else move2_q <= move_q;
      init_q <= {
        visit.window.decide.job.back.frame_start[INDEX_W-1:CYCLE_W] + (INDEX_W - CYCLE_W)'(init_lo_q[CYCLE_W]),
        init_lo_q[CYCLE_W-1:0]
      };
      open_next2_q <= {
        visit.window.decide.open[INDEX_W-1:CYCLE_W] + (INDEX_W - CYCLE_W)'(open_lo_q[CYCLE_W]),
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
      visit_window_t visit;
      /* verilator lint_on UNUSEDSIGNAL */
      logic negative;
      logic far;
      logic [CYCLE_W:0] lag;
      logic reference;
      logic [15:0] mask;
      visit = stage2_q;
      negative = diff_q[INDEX_W-1];
      far = !negative && (diff_q[INDEX_W-1:CYCLE_W] != '0);
      lag = {1'b0, diff_q[CYCLE_W-1:0]} + (CYCLE_W + 1)'(visit.decide.backoff);
      reached3_q <= reached2_q;
      ready3_q <= !negative && (far || lag >= (CYCLE_W + 1)'(sched_points(visit.decide.job.bw)));
      passed3_q <= !negative && (far || lag >= (CYCLE_W + 1)'(reference_span2_q));
      stale3_q <= far || lag >= (CYCLE_W + 1)'(STALE_LAG - SPAN_W'(8));
      remaining3_q <= STALE_LAG - SPAN_W'(START_SAMPLES) - lag[SPAN_W-1:0];
      reference = (visit.decide.job.back.symbol == '0) ||
          (visit.decide.job.back.symbol == (visit.decide.job.extended_cp ? SYMBOL_W'(3) : SYMBOL_W'(4)));
      mask = 16'(visit.dl_subframe_mask);
      needed3_q <= visit.state inside {CELL_TRACK, CELL_LOST} && mask[visit.decide.job.slot[SLOT_W-1:1]] &&
          (visit.decide.job.serving || reference);
      final3_q <= visit.decide.job.slot == {last_downlink_subframe(visit.dl_subframe_mask), 1'b1};
      start3_q <= start_q;
      adjust_lo3_q <= {1'b0, visit.decide.job.back.cursor[CYCLE_W-1:0]} + {1'b0, CYCLE_W'(move2_q)};
      open_adjust_lo3_q <= {1'b0, visit.decide.open[CYCLE_W-1:0]} + {1'b0, CYCLE_W'(move2_q)};
      open_next3_q <= open_next2_q;
      move_back3_q <= move2_q[MOVE_W-1];
      init3_q <= init_q;
      step3_q <= step2_q;
      next_symbol3_q <= next_symbol2_q;
      next_slot3_q <= next_slot2_q;
      ramp_backoff3_q <= PHASE_W'(visit.decide.backoff) * 32'd2_796_203;
      ramp_frac3_q <= PHASE_W'(visit.decide.cursor_frac) * 32'd10_923;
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
      overwrite4_q <= remaining3_q * sched_cycles_per_sample(stage3_q.job.bw);
      start4_q <= start3_q;
      ramp4_q <= ramp_step(
          stage3_q.job.bw, stage3_q.backoff, stage3_q.cursor_frac, ramp_backoff3_q, ramp_frac3_q
      );
      adjust4_q <= {
        stage3_q.job.back.cursor[INDEX_W-1:CYCLE_W] - (INDEX_W - CYCLE_W)'(move_back3_q) +
            (INDEX_W - CYCLE_W)'(adjust_lo3_q[CYCLE_W]),
        adjust_lo3_q[CYCLE_W-1:0]
      };
      open_adjust4_q <= {
        stage3_q.open[INDEX_W-1:CYCLE_W] - (INDEX_W - CYCLE_W)'(move_back3_q) +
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
    visit_job_t visit;
    /* verilator lint_on UNUSEDSIGNAL */
    visit = stage4_q;
    budget5 = sched_record_budget(visit.bw);
    deadline5 = (CYCLE_W'(overwrite4_q) < budget5) ? now_i + CYCLE_W'(overwrite4_q) :
        now_i + budget5;
    visit5 = (kind_q[4] == VISIT_WINDOW || (kind_q[4] == VISIT_ADJUST && !reached4_q)) &&
        !soft_reset_i[visit.carrier];
    window5 = visit5 && ready4_q;

    // After a timing load, slots whose last reference window is already complete are skipped
    // whole, without jobs or drops. The last downlink slot of the frame is never skipped, so the
    // first measured slot lies in the frame that the loops were loaded with.
    if (visit.back.symbol != '0) begin
      skip5   = visit5 && visit.catchup && ready4_q;
      settle5 = 1'b0;
    end else begin
      skip5   = visit5 && visit.catchup && passed4_q && !final4_q;
      settle5 = visit5 && visit.catchup && !(passed4_q && !final4_q);
    end
    normal5 = !visit.catchup || settle5;

    job_valid_o = window5 && normal5 && needed4_q && !stale4_q;
    job_o = '0;
    job_o.job_type = visit.serving ? JOB_DATA : JOB_TRACK;
    job_o.carrier = visit.carrier;
    job_o.antenna = visit.back.antenna;
    job_o.entry = visit.entry;
    job_o.gen = visit.back.gen;
    job_o.slot = visit.slot;
    job_o.symbol = visit.back.symbol;
    job_o.start_index = start4_q;
    job_o.size = bw_fft_size(visit.bw);
    job_o.extended_cp = visit.extended_cp;
    job_o.pilot_shift = visit.pilot_shift;
    job_o.ifo = visit.ifo;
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
    flip5 = taken && !stage4_q.back.antenna;
    advance5 = skip5 || (window5 && normal5 && (!needed4_q || (taken && stage4_q.back.antenna)));
  end

  // pipeline of visits
  // The kind moves every cycle. The fields load only behind a visit that is not idle, because
  // no stage reads the fields of an idle visit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage < STAGES; stage++) kind_q[stage] <= VISIT_IDLE;
    end else begin
      kind_q[1] <= kind0;
      for (int stage = 2; stage < STAGES; stage++) kind_q[stage] <= kind_q[stage-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_q <= '0;
      stage2_q <= '0;
      stage3_q <= '0;
      stage4_q <= '0;
    end else begin
      if (kind0 != VISIT_IDLE) stage1_q <= visit0;
      if (kind_q[1] != VISIT_IDLE) stage2_q <= stage1_q.window;
      if (kind_q[2] != VISIT_IDLE) stage3_q <= stage2_q.decide;
      if (kind_q[3] != VISIT_IDLE) stage4_q <= stage3_q.job;
    end
  end

  logic [STAGES-1:0][CELL_IDX_W-1:0] stage_cell;
  logic back_busy;
  logic [CELL_IDX_W-1:0] back_cell;

  assign stage_cell[0] = visit0.window.decide.job.back.cell_index;
  assign stage_cell[1] = stage1_q.window.decide.job.back.cell_index;
  assign stage_cell[2] = stage2_q.decide.job.back.cell_index;
  assign stage_cell[3] = stage3_q.job.back.cell_index;
  assign stage_cell[4] = stage4_q.back.cell_index;

  always_comb begin
    cell_inflight_o = '0;
    if (kind0 != VISIT_IDLE) cell_inflight_o[stage_cell[0]] = 1'b1;
    if (back_busy) cell_inflight_o[back_cell] = 1'b1;
    for (int stage = 1; stage < STAGES; stage++) begin
      if (kind_q[stage] != VISIT_IDLE) cell_inflight_o[stage_cell[stage]] = 1'b1;
    end
  end

  // entry state
  hoh_job_entries #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ENTRIES (NUM_ENTRIES),
      .MOVE_W      (MOVE_W)
  ) u_entries (
      .clk                 (clk),
      .rst_n               (rst_n),
      .soft_reset_i        (soft_reset_i),
      .cell_cfg_i          (cell_cfg_i),
      .timing_valid_i      (timing_valid_i),
      .timing_cell_i       (timing_cell_i),
      .timing_frame_start_i(timing_frame_start_i),
      .timing_frame_frac_i (timing_frame_frac_i),
      .timing_effective_i  (timing_effective_i),
      .back_init_i         (kind_q[4] == VISIT_INIT),
      .back_window_i       (kind_q[4] inside {VISIT_ADJUST, VISIT_WINDOW}),
      .back_adjust_i       (kind_q[4] == VISIT_ADJUST && reached4_q),
      .back_cell_i         (stage4_q.back.cell_index),
      .back_gen_i          (stage4_q.back.gen),
      .back_frame_start_i  (stage4_q.back.frame_start),
      .back_frame_frac_i   (stage4_q.back.frame_frac),
      .back_symbol_i       (stage4_q.back.symbol),
      .back_antenna_i      (stage4_q.back.antenna),
      .back_cursor_i       (stage4_q.back.cursor),
      .back_step_i         (step4_q),
      .back_init_cursor_i  (init4_q),
      .back_adjust_cursor_i(adjust4_q),
      .back_adjust_open_i  (open_adjust4_q),
      .back_next_open_i    (open_next4_q),
      .back_next_slot_i    (next_slot4_q),
      .back_next_symbol_i  (next_symbol4_q),
      .back_made_i         (emit5),
      .back_start_i        (start4_q),
      .back_points_i       (sched_points(stage4_q.bw)),
      .back_settle_i       (settle5),
      .back_flip_i         (flip5),
      .back_advance_i      (advance5),
      .back_busy_o         (back_busy),
      .back_cell_o         (back_cell),
      .entry_loaded_o      (loaded),
      .entry_armed_o       (armed),
      .entry_dirty_o       (dirty),
      .entry_cursor_o      (cursor),
      .entry_open_o        (open),
      .entry_made_end_o    (cell_made_end_o),
      .entry_cursor_frame_o(cursor_frame),
      .entry_frame_start_o (frame_start),
      .entry_frame_frac_o  (frame_frac),
      .entry_cursor_frac_o (cursor_frac),
      .entry_effective_o   (effective),
      .entry_slot_o        (slot),
      .entry_symbol_o      (symbol),
      .entry_antenna_o     (antenna),
      .entry_catchup_o     (catchup)
  );

  assign cell_armed_o  = armed & loaded;
  assign cell_cursor_o = cursor;
  assign cell_moving_o = dirty;
  assign cell_open_o   = open;

endmodule
