module hoh_track_loop
  import hoh_pkg::*;
  import hoh_track_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = NUM_CARRIERS_MAX,
    parameter int unsigned NUM_ENTRIES  = ENTRIES_PER_CARRIER_MAX
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic          [            NUM_CARRIERS-1:0]              soft_reset_i,
    input  hoh_bw_e       [            NUM_CARRIERS-1:0]              cfg_bw_i,
    input  logic          [            NUM_CARRIERS-1:0][       31:0] cfg_dll_acq_i,
    input  logic          [            NUM_CARRIERS-1:0][       31:0] cfg_dll_trk_i,
    input  logic          [            NUM_CARRIERS-1:0][       31:0] cfg_fll_acq_i,
    input  logic          [            NUM_CARRIERS-1:0][       31:0] cfg_fll_trk_i,
    input  logic          [            NUM_CARRIERS-1:0][       15:0] cfg_lock_windows_i,
    input  logic          [            NUM_CARRIERS-1:0][       31:0] cfg_lock_errors_i,
    input  logic          [            NUM_CARRIERS-1:0][       15:0] cfg_lock_sinr_i,
    input  logic          [NUM_CARRIERS*NUM_ENTRIES-1:0][  GEN_W-1:0] entry_gen_i,
    // carrier index and cell table, for the slots without forward jobs
    input  logic          [            NUM_CARRIERS-1:0][INDEX_W-1:0] carrier_index_i,
    input  hoh_cell_cfg_t [NUM_CARRIERS*NUM_ENTRIES-1:0]              cell_cfg_i,
    // initial load from the cell control
    input  logic                                                      load_valid_i,
    output logic                                                      load_ready_o,
    input  logic          [               CARRIER_W-1:0]              load_carrier_i,
    input  logic          [                 ENTRY_W-1:0]              load_entry_i,
    input  logic          [                   GEN_W-1:0]              load_gen_i,
    input  logic          [                 INDEX_W-1:0]              load_frame_start_i,
    input  logic          [                  FRAC_W-1:0]              load_frame_frac_i,
    input  logic signed   [                  FREQ_W-1:0]              load_freq_i,
    input  logic signed   [                   IFO_W-1:0]              load_ifo_i,
    input  logic          [                 PHASE_W-1:0]              load_freq_word_i,
    input  hoh_lock_e                                                 load_lock_i,
    // measurements from the channel estimator
    input  logic                                                      meas_valid_i,
    output logic                                                      meas_ready_o,
    input  hoh_meas_t                                                 meas_i,
    // commands to the scheduler
    output logic                                                      loop_cmd_valid_o,
    input  logic                                                      loop_cmd_ready_i,
    output hoh_loop_cmd_t                                             loop_cmd_o,
    // per-cell results for the record
    output logic                                                      track_valid_o,
    output logic          [               CARRIER_W-1:0]              track_carrier_o,
    output logic          [                 ENTRY_W-1:0]              track_entry_o,
    output logic          [                   GEN_W-1:0]              track_gen_o,
    output logic          [                  SLOT_W-1:0]              track_slot_o,
    output logic          [                 INDEX_W-1:0]              track_frame_start_o,
    output logic          [                  FRAC_W-1:0]              track_frame_frac_o,
    output logic signed   [                  FREQ_W-1:0]              track_freq_offset_o,
    output logic          [                 PHASE_W-1:0]              track_freq_word_o,
    output hoh_lock_e                                                 track_lock_o,
    output logic                                                      track_timing_valid_o,
    output logic                                                      track_freq_valid_o,
    output logic signed   [                 ERROR_W-1:0]              track_timing_error_o,
    output logic signed   [                 ERROR_W-1:0]              track_freq_error_o,
    output logic                                                      track_earlier_set_o,
    output logic          [                        15:0]              track_stale_count_o
);

  localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES;
  localparam int unsigned CELL_IDX_W = $clog2(NUM_CELLS);
  localparam logic signed [RATE_W:0] RATE_MAX = (RATE_W + 1)'(2 ** (RATE_W - 1) - 1);
  localparam logic signed [RATE_W:0] RATE_MIN = -(RATE_W + 1)'(2 ** (RATE_W - 1));
  localparam int unsigned ROUND_HALF = 2 ** (TIMING_FRAC_W - FRAC_W - 1);

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_READ,
    ST_LATCH,
    ST_T_CORRECT,
    ST_T_GAIN,
    ST_T_RATE,
    ST_T_PROP,
    ST_T_SUM,
    ST_T_LOW,
    ST_T_MID,
    ST_T_HIGH,
    ST_F_WAIT,
    ST_F_CORRECT,
    ST_F_GAIN,
    ST_F_RATE,
    ST_F_PROP,
    ST_F_SUM,
    ST_F_LOW,
    ST_F_HIGH,
    ST_LOCK,
    ST_ROUND_LOW,
    ST_ROUND_MID,
    ST_ROUND_HIGH,
    ST_WORD_WAIT,
    ST_O_DIFF,
    ST_O_LOW,
    ST_O_CROSS_A,
    ST_O_CROSS_B,
    ST_O_SUM,
    ST_O_DONE,
    ST_PUSH
  } step_e;

  function automatic logic signed [RATE_W-1:0] saturate_rate(logic signed [RATE_W:0] value);
    if (value > RATE_MAX) return RATE_MAX[RATE_W-1:0];
    if (value < RATE_MIN) return RATE_MIN[RATE_W-1:0];
    return value[RATE_W-1:0];
  endfunction

  function automatic logic signed [ERROR_W-1:0] saturate_error(logic signed [ERROR_W:0] value);
    if (value[ERROR_W] != value[ERROR_W-1])
      return {value[ERROR_W], {(ERROR_W - 1) {!value[ERROR_W]}}};
    return value[ERROR_W-1:0];
  endfunction

  // a step of the state from its bit 15 up, 2^-16 of an error code, rounded half up to the code
  // and saturated
  function automatic logic signed [ERROR_W-1:0] step_code(logic signed [RATE_W-15:0] delta);
    logic signed [RATE_W-15:0] rounded;
    rounded = (RATE_W - 14)'($signed(delta[RATE_W-15:1])) + (RATE_W - 14)'(delta[0]);
    if (rounded > (RATE_W - 14)'(2 ** (ERROR_W - 1) - 1)) return ERROR_W'(2 ** (ERROR_W - 1) - 1);
    if (rounded < -(RATE_W - 14)'(2 ** (ERROR_W - 1))) return ERROR_W'(-(2 ** (ERROR_W - 1)));
    return rounded[ERROR_W-1:0];
  endfunction

  // the product's top bits are not needed
  // verilator lint_off UNUSEDSIGNAL
  logic signed [2*MUL_W-1:0] mul_p_q;
  // verilator lint_on UNUSEDSIGNAL

  // queues, state memory and loads
  logic meas_out_valid;
  logic meas_out_ready;
  hoh_meas_t meas_head;
  logic [CELL_IDX_W-1:0] head_cell;
  logic head_stale;
  logic idle_take;
  logic state_rd_en;
  logic cmd_push_ready;
  hoh_loop_cmd_t cmd_push_data;
  hoh_track_state_t state_wr_data;
  hoh_track_state_t st_rd;
  step_e step_q;
  logic abort_q;
  logic [CELL_IDX_W-1:0] cell_q;
  logic coast_valid;
  logic coast_take;
  hoh_meas_t coast;
  logic head_coast;

  hoh_track_queue #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ENTRIES (NUM_ENTRIES)
  ) u_queue (
      .clk               (clk),
      .rst_n             (rst_n),
      .soft_reset_i      (soft_reset_i),
      .entry_gen_i       (entry_gen_i),
      .load_valid_i      (load_valid_i),
      .load_ready_o      (load_ready_o),
      .load_carrier_i    (load_carrier_i),
      .load_entry_i      (load_entry_i),
      .load_gen_i        (load_gen_i),
      .load_frame_start_i(load_frame_start_i),
      .load_frame_frac_i (load_frame_frac_i),
      .load_freq_i       (load_freq_i),
      .load_ifo_i        (load_ifo_i),
      .load_freq_word_i  (load_freq_word_i),
      .load_lock_i       (load_lock_i),
      .meas_valid_i      (meas_valid_i),
      .meas_ready_o      (meas_ready_o),
      .meas_i            (meas_i),
      .coast_valid_i     (coast_valid),
      .coast_take_o      (coast_take),
      .coast_i           (coast),
      .loop_cmd_valid_o  (loop_cmd_valid_o),
      .loop_cmd_ready_i  (loop_cmd_ready_i),
      .loop_cmd_o        (loop_cmd_o),
      .sequence_idle_i   (step_q == ST_IDLE),
      .sequence_push_i   (step_q == ST_PUSH && !abort_q),
      .sequence_cell_i   (cell_q),
      .sequence_cmd_i    (cmd_push_data),
      .sequence_state_i  (state_wr_data),
      .cmd_ready_o       (cmd_push_ready),
      .head_valid_o      (meas_out_valid),
      .head_take_o       (idle_take),
      .head_o            (meas_head),
      .head_coast_o      (head_coast),
      .head_cell_o       (head_cell),
      .head_stale_o      (head_stale),
      .state_read_o      (state_rd_en),
      .state_o           (st_rd)
  );

  assign meas_out_ready = idle_take;

  // sequencer registers
  // the record path takes the powers and delay spread from the estimator itself
  // verilator lint_off UNUSEDSIGNAL
  hoh_meas_t meas_q;
  // verilator lint_on UNUSEDSIGNAL
  hoh_track_state_t st_q;
  logic [CARRIER_W-1:0] carrier_q;
  logic measured_q;
  logic masked_q;
  logic freq_use_q;
  logic earlier_q;
  logic discard_q;
  logic [PARAM_SET_W-1:0] behind_q;
  logic advance_q;
  logic angle_negative_q;
  logic offset_negative_q;
  logic [GAIN_W-1:0] timing_kp_q;
  logic [GAIN_W-1:0] timing_ki_q;
  logic [GAIN_W-1:0] freq_kp_q;
  logic [GAIN_W-1:0] freq_ki_q;
  logic signed [ERROR_W-1:0] freq_error_q;
  logic signed [RATE_W:0] delta_q;
  logic signed [RATE_W-1:0] proportional_q;
  logic signed [RATE_W:0] timing_rate_sum_q;
  logic signed [RATE_W:0] freq_rate_sum_q;
  logic signed [RATE_W-1:0] rate_term_q;
  logic signed [RATE_W:0] loop_delta;
  logic [CHUNK_W:0] chunk_q;
  logic [INDEX_W-1:0] effective_q;
  logic [INDEX_W+FRAC_W-1:0] rounded_q;
  logic signed [FREQ_W-1:0] freq_offset_q;
  logic [PHASE_W-1:0] word_q;
  logic [PHASE_W-1:0] word_diff_q;
  logic [PHASE_W-1:0] offset_low_q;
  logic [PHASE_W/2-1:0] cross_q;
  logic [15:0] stale_count_q;

  // shared multiplier, registered on both sides
  logic signed [MUL_W-1:0] mul_a_q;
  logic signed [MUL_W-1:0] mul_b_q;

  always_ff @(posedge clk) begin
    mul_p_q <= mul_a_q * mul_b_q;
  end

  // gains and thresholds of the cell's carrier
  hoh_bw_e bw;
  logic tracking;
  logic [31:0] dll_gains;
  logic [31:0] fll_gains;
  assign bw = cfg_bw_i[carrier_q];
  assign tracking = st_rd.lock == LOCK_LOCKED || st_rd.lock == LOCK_HOLDOVER;
  assign dll_gains = tracking ? cfg_dll_trk_i[carrier_q] : cfg_dll_acq_i[carrier_q];
  assign fll_gains = tracking ? cfg_fll_trk_i[carrier_q] : cfg_fll_acq_i[carrier_q];

  // settled errors and lock
  logic signed [SETTLED_W-1:0] settled_timing;
  logic signed [SETTLED_W-1:0] settled_freq;
  logic timing_seen;
  logic freq_seen;
  hoh_lock_e lock_next;
  logic [RUN_W-1:0] good_run_next;
  logic [RUN_W-1:0] fail_run_next;

  hoh_track_lock u_lock (
      .state_i         (st_q),
      .measured_i      (measured_q),
      .masked_i        (masked_q),
      .freq_use_i      (freq_use_q),
      .timing_error_i  (meas_q.timing_error),
      .freq_error_i    (freq_error_q),
      .sinr_i          (meas_q.sinr),
      .lock_windows_i  (cfg_lock_windows_i[carrier_q]),
      .lock_errors_i   (cfg_lock_errors_i[carrier_q]),
      .lock_sinr_i     (cfg_lock_sinr_i[carrier_q]),
      .settled_timing_o(settled_timing),
      .settled_freq_o  (settled_freq),
      .timing_seen_o   (timing_seen),
      .freq_seen_o     (freq_seen),
      .lock_o          (lock_next),
      .good_run_o      (good_run_next),
      .fail_run_o      (fail_run_next)
  );

  // shared divider
  logic [DIV_NUM_W-1:0] offset_abs_q;
  logic offset_carry_q;
  logic signed [OFFSET_W-1:0] offset_from_ifo;
  logic div_done;
  logic div_by_zero;
  logic [PHASE_W-1:0] word_rounded;
  logic [ERROR_W-1:0] error_magnitude;
  logic angle_start;
  logic word_start;

  assign angle_start = idle_take && !head_stale && meas_head.freq_valid &&
      meas_head.timing_valid && !meas_head.invalid && !meas_head.dropped;
  assign word_start = step_q == ST_ROUND_HIGH;
  assign offset_from_ifo = {
    st_q.freq[OFFSET_W-1:OFFSET_FRAC_W] - (OFFSET_W - OFFSET_FRAC_W)'(st_q.ifo),
    st_q.freq[OFFSET_FRAC_W-1:0]
  };

  hoh_track_divide u_divide (
      .clk              (clk),
      .rst_n            (rst_n),
      .angle_start_i    (angle_start),
      .angle_i          (meas_head.freq_angle),
      .span_i           (meas_head.freq_span),
      .word_start_i     (word_start),
      .offset_abs_i     (offset_abs_q),
      .points_i         (track_points(bw)),
      .done_o           (div_done),
      .by_zero_o        (div_by_zero),
      .word_o           (word_rounded),
      .error_magnitude_o(error_magnitude)
  );

  // command and record
  always_comb begin
    cmd_push_data = '0;
    cmd_push_data.carrier = carrier_q;
    cmd_push_data.entry = meas_q.entry;
    cmd_push_data.gen = meas_q.gen;
    cmd_push_data.set_timing = 1'b1;
    cmd_push_data.set_freq = 1'b1;
    cmd_push_data.frame_start = rounded_q[INDEX_W+FRAC_W-1:FRAC_W];
    cmd_push_data.frame_frac = rounded_q[FRAC_W-1:0];
    cmd_push_data.freq_word = word_q;
    cmd_push_data.phase_offset = st_q.phase_offset;
    cmd_push_data.effective_index = effective_q;
    cmd_push_data.param_set = st_q.param_set;
  end

  always_comb begin
    state_wr_data = st_q;
    state_wr_data.freq_word = word_q;
    state_wr_data.phase_offset = offset_low_q;
  end

  // Rate and step sums are formed apart from the sequencer, each from fixed operands, so that
  // the step decode selects only their results. A rate sum is taken a step after its product.
  // the rate is copied beside the proportional term when both are set, so that the delta's
  // adder needs no select by loop
  assign loop_delta = (RATE_W + 1)'(proportional_q) + (RATE_W + 1)'(rate_term_q);

  // sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= ST_IDLE;
      meas_q <= '0;
      st_q <= '0;
      cell_q <= '0;
      carrier_q <= '0;
      measured_q <= 1'b0;
      masked_q <= 1'b0;
      freq_use_q <= 1'b0;
      earlier_q <= 1'b0;
      discard_q <= 1'b0;
      behind_q <= '0;
      abort_q <= 1'b0;
      advance_q <= 1'b0;
      angle_negative_q <= 1'b0;
      offset_negative_q <= 1'b0;
      offset_abs_q <= '0;
      offset_carry_q <= 1'b0;
      timing_kp_q <= '0;
      timing_ki_q <= '0;
      freq_kp_q <= '0;
      freq_ki_q <= '0;
      freq_error_q <= '0;
      delta_q <= '0;
      proportional_q <= '0;
      rate_term_q <= '0;
      timing_rate_sum_q <= '0;
      freq_rate_sum_q <= '0;
      chunk_q <= '0;
      effective_q <= '0;
      rounded_q <= '0;
      freq_offset_q <= '0;
      word_q <= '0;
      word_diff_q <= '0;
      offset_low_q <= '0;
      cross_q <= '0;
      mul_a_q <= '0;
      mul_b_q <= '0;
      stale_count_q <= '0;
    end else begin
      timing_rate_sum_q <= (RATE_W + 1)'(RATE_W'(mul_p_q)) + (RATE_W + 1)'(st_q.timing_rate);
      freq_rate_sum_q   <= (RATE_W + 1)'(RATE_W'(mul_p_q)) + (RATE_W + 1)'(st_q.freq_rate);

      if (step_q != ST_IDLE && (soft_reset_i[carrier_q] || entry_gen_i[cell_q] != meas_q.gen)) begin
        abort_q <= 1'b1;
      end

      case (step_q)
        ST_IDLE: begin
          abort_q <= 1'b0;
          if (idle_take) begin
            if (head_stale) begin
              if (stale_count_q != '1) stale_count_q <= stale_count_q + 1'b1;
            end else begin
              step_q <= ST_READ;
              meas_q <= meas_head;
              cell_q <= head_cell;
              carrier_q <= meas_head.carrier;
              measured_q <= meas_head.timing_valid && !meas_head.invalid && !meas_head.dropped;
              masked_q <= head_coast;
              freq_use_q <= meas_head.timing_valid && meas_head.freq_valid && !meas_head.invalid &&
                  !meas_head.dropped;
              earlier_q <= 1'b0;
              discard_q <= 1'b0;
              angle_negative_q <= meas_head.freq_angle < 0;
            end
          end
        end

        ST_READ: step_q <= ST_LATCH;

        ST_LATCH: begin
          st_q <= st_rd;
          timing_kp_q <= dll_gains[15:0];
          timing_ki_q <= dll_gains[31:16];
          freq_kp_q <= fll_gains[15:0];
          freq_ki_q <= fll_gains[31:16];
          behind_q <= st_rd.param_set - meas_q.param_set;
          step_q <= ST_T_GAIN;
          if (measured_q && st_rd.param_set != meas_q.param_set) step_q <= ST_T_CORRECT;
        end

        // A slot made on the set before the latest is referred to the latest set by its step. A
        // slot on an older set is not used, but its angle divide, already started, runs out.
        ST_T_CORRECT: begin
          earlier_q <= 1'b1;
          if (behind_q == PARAM_SET_W'(1)) begin
            meas_q.timing_error <= saturate_error((ERROR_W + 1)'(meas_q.timing_error) -
                                                  (ERROR_W + 1)'(st_q.timing_step));
          end else begin
            measured_q <= 1'b0;
            discard_q  <= 1'b1;
          end
          step_q <= ST_T_GAIN;
        end

        // delay loop
        ST_T_GAIN: begin
          advance_q <= st_q.stepped && meas_q.slot <= st_q.last_slot;
          mul_a_q <= MUL_W'(timing_ki_q);
          mul_b_q <= MUL_W'(meas_q.timing_error);
          step_q <= ST_T_RATE;
        end
        ST_T_RATE: begin
          mul_a_q <= MUL_W'(timing_kp_q);
          step_q  <= ST_T_PROP;
        end
        ST_T_PROP: step_q <= ST_T_SUM;
        ST_T_SUM: begin
          if (measured_q) st_q.timing_rate <= saturate_rate(timing_rate_sum_q);
          rate_term_q <= measured_q ? saturate_rate(timing_rate_sum_q) : st_q.timing_rate;
          proportional_q <= measured_q ? RATE_W'(mul_p_q) : '0;
          step_q <= ST_T_LOW;
        end
        ST_T_LOW: begin
          delta_q <= loop_delta;
          step_q  <= ST_T_MID;
        end
        ST_T_MID: begin
          chunk_q <= {1'b0, st_q.timing[CHUNK_W-1:0]} + {1'b0, delta_q[CHUNK_W-1:0]};
          st_q.timing_step <= step_code(delta_q[RATE_W:15]);
          step_q <= ST_T_HIGH;
        end
        ST_T_HIGH: begin
          // Four terms can carry twice out of the middle chunk (a negative step and a frame
          // advance across a 2^24 sample boundary), so the carry into the top chunk is two bits.
          logic [CHUNK_W+1:0] middle;
          logic [CHUNK_W-1:0] extend;
          extend = {{(2 * CHUNK_W - RATE_W - 1) {delta_q[RATE_W]}}, delta_q[RATE_W:CHUNK_W]};
          middle = {2'b00, st_q.timing[2*CHUNK_W-1:CHUNK_W]} + {2'b00, extend} +
              (CHUNK_W + 2)'(chunk_q[CHUNK_W]) +
              (advance_q ? (CHUNK_W + 2)'(track_frame_samples(bw)) : '0);
          st_q.timing[CHUNK_W-1:0] <= chunk_q[CHUNK_W-1:0];
          st_q.timing[2*CHUNK_W-1:CHUNK_W] <= middle[CHUNK_W-1:0];
          chunk_q <= (CHUNK_W + 1)'(middle[CHUNK_W+1:CHUNK_W]);
          step_q <= ST_F_WAIT;
        end

        // frequency error, then the frequency loop
        ST_F_WAIT: begin
          if (chunk_q[1:0] != 2'b00 || delta_q[RATE_W]) begin
            st_q.timing[TIMING_W-1:2*CHUNK_W] <= st_q.timing[TIMING_W-1:2*CHUNK_W] +
                CHUNK_W'(chunk_q[1:0]) - CHUNK_W'(delta_q[RATE_W]);
            chunk_q[1:0] <= 2'b00;
            delta_q[RATE_W] <= 1'b0;
          end
          if (!freq_use_q) begin
            freq_error_q <= '0;
            step_q <= ST_F_GAIN;
          end else if (div_done) begin
            freq_error_q <= angle_negative_q ? -error_magnitude : error_magnitude;
            if (div_by_zero || discard_q) freq_use_q <= 1'b0;
            step_q <= (earlier_q && !discard_q && !div_by_zero) ? ST_F_CORRECT : ST_F_GAIN;
          end
        end
        ST_F_CORRECT: begin
          freq_error_q <= saturate_error(
              (ERROR_W + 1)'(freq_error_q) - (ERROR_W + 1)'(st_q.freq_step)
          );
          step_q <= ST_F_GAIN;
        end
        ST_F_GAIN: begin
          mul_a_q <= MUL_W'(freq_ki_q);
          mul_b_q <= MUL_W'(freq_error_q);
          step_q  <= ST_F_RATE;
        end
        ST_F_RATE: begin
          mul_a_q <= MUL_W'(freq_kp_q);
          step_q  <= ST_F_PROP;
        end
        ST_F_PROP: step_q <= ST_F_SUM;
        ST_F_SUM: begin
          if (freq_use_q) st_q.freq_rate <= saturate_rate(freq_rate_sum_q);
          rate_term_q <= freq_use_q ? saturate_rate(freq_rate_sum_q) : st_q.freq_rate;
          proportional_q <= freq_use_q ? RATE_W'(mul_p_q) : '0;
          step_q <= ST_F_LOW;
        end
        ST_F_LOW: begin
          delta_q <= loop_delta;
          step_q  <= ST_F_HIGH;
        end
        ST_F_HIGH: begin
          logic [OFFSET_W/2:0] low;
          low = {1'b0, st_q.freq[OFFSET_W/2-1:0]} + {1'b0, delta_q[OFFSET_W/2-1:0]};
          st_q.freq[OFFSET_W/2-1:0] <= low[OFFSET_W/2-1:0];
          chunk_q <= (CHUNK_W + 1)'(low[OFFSET_W/2]);
          st_q.freq_step <= step_code(delta_q[RATE_W:15]);
          st_q.settled_timing <= settled_timing;
          st_q.settled_freq <= settled_freq;
          st_q.timing_seen <= timing_seen;
          st_q.freq_seen <= freq_seen;
          step_q <= ST_LOCK;
        end

        // lock, word divide and rounding
        ST_LOCK: begin
          logic [OFFSET_W/2-1:0] extend;
          extend = {{(OFFSET_W - RATE_W - 1) {delta_q[RATE_W]}}, delta_q[RATE_W:OFFSET_W/2]};
          st_q.freq[OFFSET_W-1:OFFSET_W/2] <= st_q.freq[OFFSET_W-1:OFFSET_W/2] + extend +
              (OFFSET_W / 2)'(chunk_q[0]);
          st_q.lock <= lock_next;
          st_q.good_run <= good_run_next;
          st_q.fail_run <= fail_run_next;
          st_q.last_slot <= meas_q.slot;
          st_q.stepped <= 1'b1;
          st_q.param_set <= st_q.param_set + 1'b1;
          mul_a_q <= MUL_W'(meas_q.slot) + MUL_W'(1);
          mul_b_q <= MUL_W'(track_slot_samples(bw));
          step_q <= ST_ROUND_LOW;
        end
        ST_ROUND_LOW: begin
          // offset magnitude for the word divide, in two halves once the frequency is written
          offset_negative_q <= offset_from_ifo < 0;
          {offset_carry_q, offset_abs_q[OFFSET_W/2-1:0]} <= offset_from_ifo < 0 ?
              {1'b0, ~offset_from_ifo[OFFSET_W/2-1:0]} + 1'b1 :
              {1'b0, offset_from_ifo[OFFSET_W/2-1:0]};
          chunk_q <= {1'b0, st_q.timing[CHUNK_W-1:0]} + (CHUNK_W + 1)'(ROUND_HALF);
          step_q <= ST_ROUND_MID;
        end
        ST_ROUND_MID: begin
          logic [CHUNK_W:0] middle;
          logic [CHUNK_W:0] next;
          middle = {1'b0, st_q.timing[2*CHUNK_W-1:CHUNK_W]} + (CHUNK_W + 1)'(chunk_q[CHUNK_W]);
          next   = {1'b0, st_q.timing[2*CHUNK_W-1:CHUNK_W]} + (CHUNK_W + 1)'(mul_p_q);
          rounded_q[FRAC_W-1:0] <= chunk_q[CHUNK_W-1:CHUNK_W-FRAC_W];
          rounded_q[FRAC_W+CHUNK_W-1:FRAC_W] <= middle[CHUNK_W-1:0];
          effective_q[CHUNK_W-1:0] <= next[CHUNK_W-1:0];
          chunk_q <= {middle[CHUNK_W], CHUNK_W'(0)};
          cross_q <= (PHASE_W / 2)'(next[CHUNK_W]);
          offset_abs_q[OFFSET_W-1:OFFSET_W/2] <= offset_negative_q ?
              ~offset_from_ifo[OFFSET_W-1:OFFSET_W/2] + (OFFSET_W / 2)'(offset_carry_q) :
              offset_from_ifo[OFFSET_W-1:OFFSET_W/2];
          step_q <= ST_ROUND_HIGH;
        end
        ST_ROUND_HIGH: begin
          rounded_q[INDEX_W+FRAC_W-1:FRAC_W+CHUNK_W] <= st_q.timing[TIMING_W-1:2*CHUNK_W] +
              CHUNK_W'(chunk_q[CHUNK_W]);
          effective_q[INDEX_W-1:CHUNK_W] <= st_q.timing[TIMING_W-1:2*CHUNK_W] +
              CHUNK_W'(cross_q[0]);
          freq_offset_q <= FREQ_W'($signed(st_q.freq[OFFSET_W-1:16])) + FREQ_W'(st_q.freq[15]);
          step_q <= ST_WORD_WAIT;
        end
        ST_WORD_WAIT: begin
          if (div_done) begin
            word_q <= offset_negative_q ? word_rounded : -word_rounded;
            step_q <= ST_O_DIFF;
          end
        end

        // offset of the new set
        ST_O_DIFF: begin
          word_diff_q <= st_q.freq_word - word_q;
          step_q <= ST_O_LOW;
        end
        ST_O_LOW: begin
          mul_a_q <= MUL_W'(word_diff_q[PHASE_W/2-1:0]);
          mul_b_q <= MUL_W'(effective_q[PHASE_W/2-1:0]);
          step_q  <= ST_O_CROSS_A;
        end
        ST_O_CROSS_A: begin
          mul_b_q <= MUL_W'(effective_q[PHASE_W-1:PHASE_W/2]);
          step_q  <= ST_O_CROSS_B;
        end
        ST_O_CROSS_B: begin
          mul_a_q <= MUL_W'(word_diff_q[PHASE_W-1:PHASE_W/2]);
          mul_b_q <= MUL_W'(effective_q[PHASE_W/2-1:0]);
          offset_low_q <= st_q.phase_offset + PHASE_W'(mul_p_q);
          step_q <= ST_O_SUM;
        end
        ST_O_SUM: begin
          cross_q <= (PHASE_W / 2)'(mul_p_q);
          step_q  <= ST_O_DONE;
        end
        ST_O_DONE: begin
          offset_low_q <= offset_low_q + {cross_q + (PHASE_W / 2)'(mul_p_q), (PHASE_W / 2)'(0)};
          step_q <= ST_PUSH;
        end

        ST_PUSH: begin
          if (abort_q || cmd_push_ready) step_q <= ST_IDLE;
        end

        default: step_q <= ST_IDLE;
      endcase
    end
  end

  // slots without forward jobs
  logic load_take;
  logic [CELL_IDX_W-1:0] load_cell;
  logic step_done;

  assign load_take = load_valid_i && load_ready_o;
  assign load_cell = CELL_IDX_W'(32'(load_carrier_i) * NUM_ENTRIES + 32'(load_entry_i));
  assign step_done = step_q == ST_PUSH && !abort_q && cmd_push_ready;

  hoh_track_coast #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ENTRIES (NUM_ENTRIES)
  ) u_coast (
      .clk             (clk),
      .rst_n           (rst_n),
      .soft_reset_i    (soft_reset_i),
      .cfg_bw_i        (cfg_bw_i),
      .carrier_index_i (carrier_index_i),
      .cell_cfg_i      (cell_cfg_i),
      .load_i          (load_take),
      .load_cell_i     (load_cell),
      .step_done_i     (step_done),
      .step_cell_i     (cell_q),
      .step_carrier_i  (carrier_q),
      .step_gen_i      (meas_q.gen),
      .step_slot_i     (meas_q.slot),
      .step_effective_i(effective_q[DUE_W-1:0]),
      .coast_valid_o   (coast_valid),
      .coast_take_i    (coast_take),
      .coast_o         (coast)
  );

  // record results
  hoh_track_result u_result (
      .clk                 (clk),
      .rst_n               (rst_n),
      .push_i              (step_q == ST_PUSH),
      .accept_i            (step_done),
      .carrier_i           (cmd_push_data.carrier),
      .entry_i             (cmd_push_data.entry),
      .gen_i               (meas_q.gen),
      .slot_i              (meas_q.slot),
      .rounded_i           (rounded_q),
      .freq_offset_i       (freq_offset_q),
      .freq_word_i         (word_q),
      .lock_i              (st_q.lock),
      .measured_i          (measured_q),
      .freq_use_i          (freq_use_q),
      .timing_error_i      (meas_q.timing_error),
      .freq_error_i        (freq_error_q),
      .earlier_set_i       (earlier_q),
      .track_valid_o       (track_valid_o),
      .track_carrier_o     (track_carrier_o),
      .track_entry_o       (track_entry_o),
      .track_gen_o         (track_gen_o),
      .track_slot_o        (track_slot_o),
      .track_frame_start_o (track_frame_start_o),
      .track_frame_frac_o  (track_frame_frac_o),
      .track_freq_offset_o (track_freq_offset_o),
      .track_freq_word_o   (track_freq_word_o),
      .track_lock_o        (track_lock_o),
      .track_timing_valid_o(track_timing_valid_o),
      .track_freq_valid_o  (track_freq_valid_o),
      .track_timing_error_o(track_timing_error_o),
      .track_freq_error_o  (track_freq_error_o),
      .track_earlier_set_o (track_earlier_set_o)
  );

  assign track_stale_count_o = stale_count_q;

endmodule
