module hoh_window_sched
  import hoh_pkg::*;
  import hoh_sched_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 2,
    parameter int unsigned NUM_ENTRIES = 8,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES,
    localparam int unsigned CELL_IDX_W = $clog2(NUM_CELLS),
    localparam int unsigned NUM_TYPES = 8
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [NUM_CARRIERS-1:0] soft_reset_i,

    // cell table and carrier settings
    input hoh_cell_cfg_t [   NUM_CELLS-1:0]              cell_cfg_i,
    input hoh_bw_e       [NUM_CARRIERS-1:0]              carrier_bw_i,
    input logic          [NUM_CARRIERS-1:0][ SPAN_W-1:0] carrier_backoff_i,
    input logic          [NUM_CARRIERS-1:0][INDEX_W-1:0] carrier_index_i,

    // job sources
    input  logic                        ctrl_job_valid_i,
    output logic                        ctrl_job_ready_o,
    input  hoh_job_t                    ctrl_job_i,
    output logic     [QUEUE_SLOT_W-1:0] ctrl_confirm_room_o,
    input  logic                        chest_job_valid_i,
    output logic                        chest_job_ready_o,
    input  hoh_job_t                    chest_job_i,
    input  logic                        pssgen_job_valid_i,
    output logic                        pssgen_job_ready_o,
    input  hoh_job_t                    pssgen_job_i,

    // executors
    input logic cp_ready_i,
    input logic chest_ready_i,
    input logic pssgen_ready_i,

    output logic            sched_reader_start_o,
    output hoh_job_t        sched_reader_job_o,
    output hoh_rot_params_t sched_reader_params_o,
    output logic            sched_chest_start_o,
    output hoh_job_t        sched_chest_job_o,
    output logic            sched_pssgen_start_o,
    output hoh_job_t        sched_pssgen_job_o,

    // releases from the channel estimator
    input logic                    chest_grid_release_valid_i,
    input logic       [GRID_W-1:0] chest_grid_release_grid_i,
    input hoh_owner_t              chest_grid_release_owner_i,
    input logic                    chest_pdp_release_valid_i,
    input logic       [ PDP_W-1:0] chest_pdp_release_pdp_i,
    input hoh_owner_t              chest_pdp_release_owner_i,

    // loop commands
    input  logic          loop_cmd_valid_i,
    output logic          loop_cmd_ready_o,
    input  hoh_loop_cmd_t loop_cmd_i,

    // drops and status
    output logic                                      sched_drop_valid_o,
    output hoh_drop_t                                 sched_drop_o,
    output logic                                      sched_irq_drop_o,
    output logic      [  QUEUE_SLOT_W:0]              queue_depth_o,
    output logic      [NUM_CARRIERS-1:0][CYCLE_W-1:0] drop_count_o,
    output logic      [   NUM_TYPES-1:0][CYCLE_W-1:0] start_count_o,
    output logic                                      fft_busy_o,
    output logic      [   NUM_GRIDS-1:0]              grid_busy_o,
    output logic      [     NUM_PDP-1:0]              pdp_busy_o
);

  localparam int unsigned LOOKAHEAD = 4;

  function automatic logic [CELL_IDX_W-1:0] cell_of(logic [CARRIER_W-1:0] carrier,
                                                    logic [ENTRY_W-1:0] entry);
    return CELL_IDX_W'(carrier * NUM_ENTRIES + entry);
  endfunction

  // cycle time
  logic [CYCLE_W-1:0] now_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now_q <= '0;
    else now_q <= now_q + 1'b1;
  end

  logic [NUM_CELLS-1:0][GEN_W-1:0] cell_gen;
  always_comb begin
    for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++)
    cell_gen[cell_index] = cell_cfg_i[cell_index].gen;
  end

  // reservations
  logic pair_free_any;
  logic [GRID_W-2:0] pair_free;
  logic pdp_free_any;
  logic [PDP_W-1:0] pdp_free;
  logic [NUM_GRIDS-1:0] grid_busy;
  logic [NUM_GRIDS-1:0] grid_cir_queued;
  hoh_owner_t [NUM_GRIDS-1:0] grid_owner;
  logic [NUM_PDP-1:0] pdp_busy;
  hoh_owner_t [NUM_PDP-1:0] pdp_owner;
  logic [3:0] pending_cir;

  logic take_valid;
  logic take_pdp_new;
  hoh_owner_t take_owner;
  logic drop_release_valid;
  logic mark_cir_valid;

  // queue
  logic enq_valid;
  hoh_job_t enq_job;
  logic start_valid;
  hoh_job_t start_job;
  logic start_old;
  logic start_pdp_new;
  logic [PDP_W-1:0] start_pdp;
  logic queue_drop_valid;
  logic queue_drop_silent;
  hoh_job_t queue_drop_job;
  logic [QUEUE_SLOT_W:0] occupancy;
  logic [QUEUE_SLOT_W:0] grid_jobs;
  logic [QUEUE_SLOT_W:0] confirm_jobs;
  logic enq_old;
  logic enq_place_old;
  logic [NUM_CELLS-1:0] mark_old;
  logic [NUM_CELLS-1:0] old_jobs;
  logic [NUM_CELLS-1:0] cell_hold;

  // executor occupancy, in cycles until the next start may come
  logic [BUSY_W-1:0] fft_count_q;
  logic [BUSY_W-1:0] reader_count_q;
  logic [BUSY_W-1:0] reader_flight_q;
  logic [CELL_IDX_W-1:0] reader_cell_q;

  hoh_reservations #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_reservations (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .soft_reset_i              (soft_reset_i),
      .take_valid_i              (take_valid),
      .take_owner_i              (take_owner),
      .take_pdp_new_i            (take_pdp_new),
      .pair_free_any_o           (pair_free_any),
      .pair_free_o               (pair_free),
      .pdp_free_any_o            (pdp_free_any),
      .pdp_free_o                (pdp_free),
      .chest_grid_release_valid_i(chest_grid_release_valid_i),
      .chest_grid_release_grid_i (chest_grid_release_grid_i),
      .chest_grid_release_owner_i(chest_grid_release_owner_i),
      .chest_pdp_release_valid_i (chest_pdp_release_valid_i),
      .chest_pdp_release_pdp_i   (chest_pdp_release_pdp_i),
      .chest_pdp_release_owner_i (chest_pdp_release_owner_i),
      .drop_release_valid_i      (drop_release_valid),
      .drop_release_grid_i       (queue_drop_job.grid),
      .drop_release_owner_i      (job_owner(queue_drop_job)),
      .drop_release_pdp_i        (queue_drop_silent),
      .mark_cir_valid_i          (mark_cir_valid),
      .mark_cir_grid_i           (chest_job_i.grid),
      .mark_cir_owner_i          (job_owner(chest_job_i)),
      .grid_busy_o               (grid_busy),
      .grid_cir_queued_o         (grid_cir_queued),
      .grid_owner_o              (grid_owner),
      .pdp_busy_o                (pdp_busy),
      .pdp_owner_o               (pdp_owner),
      .pending_cir_o             (pending_cir)
  );

  hoh_edf_queue #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ENTRIES (NUM_ENTRIES)
  ) u_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .soft_reset_i   (soft_reset_i),
      .now_i          (now_q),
      .enq_valid_i    (enq_valid),
      .enq_job_i      (enq_job),
      .enq_old_i      (enq_place_old),
      .mark_old_i     (mark_old),
      .old_jobs_o     (old_jobs),
      .fft_free_i     (fft_count_q == '0),
      .fft_soon_i     (fft_count_q <= BUSY_W'(LOOKAHEAD)),
      .reader_free_i  (reader_count_q == '0),
      .reader_soon_i  (reader_count_q <= BUSY_W'(LOOKAHEAD)),
      .cp_ready_i     (cp_ready_i),
      .chest_ready_i  (chest_ready_i),
      .pssgen_ready_i (pssgen_ready_i),
      .cell_hold_i    (cell_hold),
      .pair_free_any_i(pair_free_any),
      .pdp_free_any_i (pdp_free_any),
      .pdp_busy_i     (pdp_busy),
      .pdp_owner_i    (pdp_owner),
      .cell_gen_i     (cell_gen),
      .start_valid_o  (start_valid),
      .start_job_o    (start_job),
      .start_old_o    (start_old),
      .start_pdp_new_o(start_pdp_new),
      .start_pdp_o    (start_pdp),
      .drop_valid_o   (queue_drop_valid),
      .drop_silent_o  (queue_drop_silent),
      .drop_job_o     (queue_drop_job),
      .occupancy_o    (occupancy),
      .grid_jobs_o    (grid_jobs),
      .confirm_jobs_o (confirm_jobs)
  );

  // window generator
  logic gen_job_valid;
  logic gen_job_ready;
  hoh_job_t gen_job;
  logic gen_late_valid;
  hoh_job_t gen_late_job;
  logic timing_valid;
  logic [CELL_IDX_W-1:0] timing_cell;
  logic [INDEX_W-1:0] timing_frame_start;
  logic [FRAC_W-1:0] timing_frame_frac;
  logic [INDEX_W-1:0] timing_effective;
  logic [NUM_CELLS-1:0] gen_inflight;
  logic [NUM_CELLS-1:0][INDEX_W-1:0] gen_cursor;
  logic [NUM_CELLS-1:0] gen_armed;
  logic [NUM_CELLS-1:0] gen_moving;
  logic [NUM_CELLS-1:0][INDEX_W-1:0] gen_open;
  logic [NUM_CELLS-1:0][INDEX_W-1:0] gen_made_end;
  logic [NUM_CELLS-1:0] cell_passed;

  hoh_job_gen #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ENTRIES (NUM_ENTRIES)
  ) u_job_gen (
      .clk                 (clk),
      .rst_n               (rst_n),
      .soft_reset_i        (soft_reset_i),
      .now_i               (now_q),
      .cell_cfg_i          (cell_cfg_i),
      .carrier_bw_i        (carrier_bw_i),
      .carrier_backoff_i   (carrier_backoff_i),
      .carrier_index_i     (carrier_index_i),
      .timing_valid_i      (timing_valid),
      .timing_cell_i       (timing_cell),
      .timing_frame_start_i(timing_frame_start),
      .timing_frame_frac_i (timing_frame_frac),
      .timing_effective_i  (timing_effective),
      .cell_inflight_o     (gen_inflight),
      .cell_hold_i         (cell_hold),
      .cell_cursor_o       (gen_cursor),
      .cell_armed_o        (gen_armed),
      .cell_moving_o       (gen_moving),
      .cell_open_o         (gen_open),
      .cell_made_end_o     (gen_made_end),
      .job_valid_o         (gen_job_valid),
      .job_ready_i         (gen_job_ready),
      .job_o               (gen_job),
      .late_valid_o        (gen_late_valid),
      .late_ready_i        (!queue_drop_valid),
      .late_job_o          (gen_late_job)
  );

  // cell-control jobs wait in a holding register until their window is captured
  localparam logic [2:0] HOLD_SETTLED = 3'd6;
  localparam logic [SPAN_W-1:0] HOLD_STALE = SPAN_W'(CAPTURE_DEPTH - CAPTURE_GUARD - 8);

  logic hold_valid_q;
  hoh_job_t hold_job_q;
  logic [2:0] hold_age_q;
  logic [CYCLE_W:0] hold_lag_lo_q;
  logic [INDEX_W-1:0] hold_lag_q;
  logic hold_ready_q;
  logic [SPAN_W-1:0] hold_remaining_q;
  logic [7:0] hold_cycles_q;
  logic [CYCLE_W-1:0] hold_limit_q;
  logic [CYCLE_W-1:0] hold_given_q;
  logic [CYCLE_W-1:0] hold_deadline_q;
  logic hold_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      hold_job_q <= '0;
      hold_age_q <= '0;
      hold_lag_lo_q <= '0;
      hold_lag_q <= '0;
      hold_ready_q <= 1'b0;
      hold_remaining_q <= '0;
      hold_cycles_q <= '0;
      hold_limit_q <= '0;
      hold_given_q <= '0;
      hold_deadline_q <= '0;
    end else begin
      logic [INDEX_W-1:0] index;
      logic near;
      index = carrier_index_i[hold_job_q.carrier];
      if (ctrl_job_valid_i && ctrl_job_ready_o) begin
        hold_valid_q <= 1'b1;
        hold_job_q   <= ctrl_job_i;
        hold_age_q   <= '0;
      end else if (hold_take || (hold_valid_q && soft_reset_i[hold_job_q.carrier])) begin
        hold_valid_q <= 1'b0;
        hold_age_q   <= '0;
      end else if (hold_valid_q && hold_age_q != HOLD_SETTLED) begin
        hold_age_q <= hold_age_q + 1'b1;
      end

      // lag of the index behind the window start, split over two cycles
      hold_lag_lo_q <= {1'b0, index[CYCLE_W-1:0]} - {1'b0, hold_job_q.start_index[CYCLE_W-1:0]};
      hold_lag_q <= {
        index[INDEX_W-1:CYCLE_W] - hold_job_q.start_index[INDEX_W-1:CYCLE_W] -
            (INDEX_W - CYCLE_W)'(hold_lag_lo_q[CYCLE_W]),
        hold_lag_lo_q[CYCLE_W-1:0]
      };

      // captured, and samples left before the store overwrites the start
      near = hold_lag_q[INDEX_W-1:SPAN_W] == '0;
      hold_ready_q <= !hold_lag_q[INDEX_W-1] && (!near || hold_lag_q[SPAN_W-1:0] >= job_span(
          hold_job_q.job_type, hold_job_q.size
      ));
      hold_remaining_q <= (!near || hold_lag_q[SPAN_W-1:0] >= HOLD_STALE) ? '0 :
          SPAN_W'(CAPTURE_DEPTH - CAPTURE_GUARD - START_SAMPLES) - hold_lag_q[SPAN_W-1:0];
      hold_cycles_q <= sched_cycles_per_sample(carrier_bw_i[hold_job_q.carrier]);
      hold_limit_q <= CYCLE_W'(hold_remaining_q * hold_cycles_q);

      // the source's deadline, lowered to the capture limit
      hold_given_q <= hold_job_q.deadline - now_q;
      hold_deadline_q <= (hold_limit_q < hold_given_q) ? now_q + hold_limit_q : hold_job_q.deadline;
    end
  end

  hoh_job_t hold_out;
  logic hold_eligible;
  always_comb begin
    hold_out = hold_job_q;
    hold_out.deadline = hold_deadline_q;
    hold_out.ready_time = now_q;
    hold_eligible = hold_valid_q && hold_age_q == HOLD_SETTLED && hold_ready_q &&
        !soft_reset_i[hold_job_q.carrier];
  end

  // places in the queue
  logic [1:0] enq_weight_q;
  logic enq_confirm_q;
  logic [CELL_IDX_W-1:0] enq_cell_q;
  logic enq_old_q;
  logic [7:0] weight;
  logic chest_has_place;
  logic chest_accept;
  logic gen_accept;
  logic pssgen_accept;
  logic hold_accept;
  logic gen_grid;

  always_comb begin
    weight = 8'(occupancy) + 8'(grid_jobs) + 8'(pending_cir) + 8'(enq_weight_q);
    chest_has_place = 1'b0;
    for (int grid = 0; grid < NUM_GRIDS; grid++) begin
      if (grid_busy[grid] && !grid_cir_queued[grid] && chest_job_i.grid == GRID_W'(grid) &&
          grid_owner[grid] == job_owner(
              chest_job_i
          )) begin
        chest_has_place = 1'b1;
      end
    end
    gen_grid = is_grid_job(gen_job.job_type, gen_job.extended_cp, gen_job.symbol);

    chest_accept = chest_job_valid_i && !soft_reset_i[chest_job_i.carrier] &&
        ((chest_job_i.grid_valid && chest_has_place &&
          8'(occupancy) + 8'(enq_weight_q) < 8'(QUEUE_DEPTH)) ||
         weight < 8'(QUEUE_DEPTH));
    gen_accept = !chest_accept && gen_job_valid &&
        weight + (gen_grid ? 8'd2 : 8'd1) <= 8'(QUEUE_DEPTH);
    pssgen_accept = !chest_accept && !gen_job_valid && pssgen_job_valid_i &&
        weight < 8'(QUEUE_DEPTH);
    hold_accept = !chest_accept && !gen_job_valid && !pssgen_job_valid_i && hold_eligible &&
        weight < 8'(QUEUE_DEPTH) &&
        8'(confirm_jobs) + 8'(enq_confirm_q) < 8'(CONFIRM_PLACES);

    enq_valid = chest_accept || gen_accept || pssgen_accept || hold_accept;
    enq_job = chest_accept ? chest_job_i : gen_accept ? gen_job : pssgen_accept ? pssgen_job_i :
        hold_out;
    gen_job_ready = gen_accept;
    hold_take = hold_accept;
    mark_cir_valid = chest_accept && chest_job_i.grid_valid;

    // a cell-control window counts as old, a generator window while its cursor is short of m
    enq_old = hold_accept || (gen_accept && !cell_passed[cell_of(gen_job.carrier, gen_job.entry)]);

    // the place that the enqueue fills is old if the job is, or if its cell is marked this cycle
    enq_place_old = enq_old || (chest_accept ?
        mark_old[cell_of(chest_job_i.carrier, chest_job_i.entry)] : gen_accept ?
        mark_old[cell_of(gen_job.carrier, gen_job.entry)] : pssgen_accept ?
        mark_old[cell_of(pssgen_job_i.carrier, pssgen_job_i.entry)] :
        mark_old[cell_of(hold_out.carrier, hold_out.entry)]);
  end

  assign chest_job_ready_o  = rst_n && chest_accept;
  assign pssgen_job_ready_o = rst_n && pssgen_accept;
  assign ctrl_job_ready_o   = rst_n && !hold_valid_q && !soft_reset_i[ctrl_job_i.carrier];

  always_comb begin
    logic [7:0] confirm_used;
    logic [7:0] room;
    confirm_used = 8'(confirm_jobs) + 8'(enq_confirm_q) + 8'(hold_valid_q);
    room = (confirm_used >= 8'(CONFIRM_PLACES)) ? '0 : 8'(CONFIRM_PLACES) - confirm_used;
    if (weight + 8'(hold_valid_q) >= 8'(QUEUE_DEPTH)) room = '0;
    else if (8'(QUEUE_DEPTH) - weight - 8'(hold_valid_q) < room) begin
      room = 8'(QUEUE_DEPTH) - weight - 8'(hold_valid_q);
    end
    ctrl_confirm_room_o = QUEUE_SLOT_W'(room);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_weight_q <= '0;
      enq_confirm_q <= 1'b0;
      enq_cell_q <= '0;
      enq_old_q <= 1'b0;
    end else begin
      enq_weight_q <= !enq_valid ? 2'd0 : (gen_accept && gen_grid) ? 2'd2 : 2'd1;
      enq_confirm_q <= hold_accept;
      enq_cell_q <= cell_of(enq_job.carrier, enq_job.entry);
      enq_old_q <= enq_old;
    end
  end

  // starts
  always_comb begin
    take_valid = start_valid &&
        is_grid_job(start_job.job_type, start_job.extended_cp, start_job.symbol);
    take_pdp_new = start_pdp_new;
    take_owner = job_owner(start_job);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_count_q <= '0;
      reader_count_q <= '0;
      reader_flight_q <= '0;
      reader_cell_q <= '0;
    end else begin
      if (start_valid && start_job.job_type != JOB_CP) begin
        fft_count_q <= job_busy(start_job.job_type, start_job.size) - 1'b1;
      end else if (fft_count_q != '0) begin
        fft_count_q <= fft_count_q - 1'b1;
      end
      if (start_valid && is_capture_job(start_job.job_type)) begin
        reader_count_q <= job_busy(start_job.job_type, start_job.size) - 1'b1;
      end else if (reader_count_q != '0) begin
        reader_count_q <= reader_count_q - 1'b1;
      end

      // an old window in the reader, until its last sample is rotated
      if (start_valid && is_capture_job(start_job.job_type)) begin
        reader_flight_q <= start_old ?
            job_busy(start_job.job_type, start_job.size) + BUSY_W'(FFT_SRC_LATENCY) : '0;
        reader_cell_q <= cell_of(start_job.carrier, start_job.entry);
      end else if (reader_flight_q != '0) begin
        reader_flight_q <= reader_flight_q - 1'b1;
      end
    end
  end

  // Loop commands wait while a window of their cell that reads samples before its switch index is
  // queued, waiting, in the generator, entering the queue, being started or read. The place flags
  // lag one cycle, so the enqueue of the last cycle is added here. An old window that enters in
  // this cycle comes from the generator's pipeline or the hold register, which are counted
  // already, so the enqueue itself is left out and the enqueue choice does not reach the command.
  logic [NUM_CELLS-1:0] cell_old;
  hoh_rot_params_t [NUM_CELLS-1:0] params;

  always_comb begin
    cell_old = old_jobs | gen_inflight;
    if (enq_old_q) cell_old[enq_cell_q] = 1'b1;
    if (start_valid && is_capture_job(start_job.job_type)) begin
      cell_old[cell_of(start_job.carrier, start_job.entry)] = 1'b1;
    end
    if (reader_flight_q != '0) cell_old[reader_cell_q] = 1'b1;
    if (hold_valid_q) cell_old[cell_of(hold_job_q.carrier, hold_job_q.entry)] = 1'b1;
  end

  hoh_loop_params #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ENTRIES (NUM_ENTRIES)
  ) u_loop_params (
      .clk             (clk),
      .rst_n           (rst_n),
      .soft_reset_i    (soft_reset_i),
      .cell_gen_i       (cell_gen),
      .carrier_backoff_i(carrier_backoff_i),
      .cell_old_i       (cell_old),
      .cell_cursor_i    (gen_cursor),
      .cell_armed_i     (gen_armed),
      .cell_moving_i    (gen_moving),
      .cell_open_i      (gen_open),
      .cell_made_end_i  (gen_made_end),
      .cell_passed_o    (cell_passed),
      .mark_old_o       (mark_old),
      .loop_cmd_valid_i(loop_cmd_valid_i),
      .loop_cmd_ready_o(loop_cmd_ready_o),
      .loop_cmd_i      (loop_cmd_i),
      .timing_valid_o  (timing_valid),
      .timing_cell_o   (timing_cell),
      .timing_frame_start_o(timing_frame_start),
      .timing_frame_frac_o(timing_frame_frac),
      .timing_effective_o(timing_effective),
      .cell_hold_o     (cell_hold),
      .params_o        (params)
  );

  // start pulses
  hoh_job_t started;
  always_comb begin
    started = start_job;
    if (take_valid) begin
      started.grid_valid = 1'b1;
      started.grid = {pair_free, 1'b0};
      started.pdp_valid = 1'b1;
      started.pdp = start_pdp_new ? pdp_free : start_pdp;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_reader_start_o <= 1'b0;
      sched_chest_start_o <= 1'b0;
      sched_pssgen_start_o <= 1'b0;
      sched_reader_job_o <= '0;
      sched_reader_params_o <= '0;
      sched_chest_job_o <= '0;
      sched_pssgen_job_o <= '0;
    end else begin
      sched_reader_start_o <= start_valid && is_capture_job(start_job.job_type);
      sched_chest_start_o  <= start_valid && start_job.job_type == JOB_CIR;
      sched_pssgen_start_o <= start_valid && start_job.job_type == JOB_REPLICA;
      if (start_valid) begin
        if (is_capture_job(start_job.job_type)) begin
          sched_reader_job_o <= started;
          sched_reader_params_o <= params[cell_of(start_job.carrier, start_job.entry)];
        end
        if (start_job.job_type == JOB_CIR) sched_chest_job_o <= started;
        if (start_job.job_type == JOB_REPLICA) sched_pssgen_job_o <= started;
      end
    end
  end

  // drops
  logic report_queue_drop;
  always_comb begin
    report_queue_drop = queue_drop_valid && !queue_drop_silent;
    drop_release_valid = queue_drop_valid && queue_drop_job.job_type == JOB_CIR &&
        queue_drop_job.grid_valid;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic hoh_drop_t drop_of(hoh_job_t job);
    hoh_drop_t drop;
    drop.job_type = job.job_type;
    drop.carrier = job.carrier;
    drop.antenna = job.antenna;
    drop.entry = job.entry;
    drop.gen = job.gen;
    drop.slot = job.slot;
    drop.symbol = job.symbol;
    drop.grid_valid = job.grid_valid;
    drop.grid = job.grid;
    return drop;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_drop_valid_o <= 1'b0;
      sched_drop_o <= '0;
      sched_irq_drop_o <= 1'b0;
      drop_count_o <= '0;
    end else begin
      logic late;
      late = gen_late_valid && !queue_drop_valid;
      sched_drop_valid_o <= report_queue_drop || late;
      sched_irq_drop_o   <= report_queue_drop || late;
      if (report_queue_drop) sched_drop_o <= drop_of(queue_drop_job);
      else if (late) sched_drop_o <= drop_of(gen_late_job);
      if (report_queue_drop) begin
        drop_count_o[queue_drop_job.carrier] <= drop_count_o[queue_drop_job.carrier] + 1'b1;
      end else if (late) begin
        drop_count_o[gen_late_job.carrier] <= drop_count_o[gen_late_job.carrier] + 1'b1;
      end
    end
  end

  // status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_count_o <= '0;
    end else if (start_valid) begin
      start_count_o[start_job.job_type] <= start_count_o[start_job.job_type] + 1'b1;
    end
  end

  assign queue_depth_o = occupancy;
  assign fft_busy_o = fft_count_q != '0;
  assign grid_busy_o = grid_busy;
  assign pdp_busy_o = pdp_busy;

endmodule
