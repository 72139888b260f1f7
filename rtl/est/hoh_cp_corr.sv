module hoh_cp_corr
  import hoh_pkg::*;
  import hoh_cp_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = NUM_CARRIERS_MAX,
    parameter int unsigned ENTRIES = ENTRIES_PER_CARRIER_MAX,
    localparam int unsigned NUM_ENTRIES = NUM_CARRIERS * ENTRIES
) (
    input logic clk,
    input logic rst_n,

    input logic         cp_pair_valid_i,
    input hoh_cp_pair_t cp_pair_i,

    input hoh_bw_e [NUM_CARRIERS-1:0] cfg_bw_i,
    input logic [RHO_W-1:0] cfg_rho_i,
    input logic [15:0] cfg_prefix_bias_i,
    input logic [NUM_ENTRIES-1:0][GEN_W-1:0] entry_gen_i,

    output logic           cp_result_valid_o,
    output hoh_cp_result_t cp_result_o,

    output logic [15:0] cp_invalid_count_o,
    output logic [15:0] cp_drop_count_o,
    output logic [15:0] cp_stale_count_o
);

  localparam int unsigned CONTEXTS = 2;
  localparam int unsigned ENTRY_IDX_W = (NUM_ENTRIES > 1) ? $clog2(NUM_ENTRIES) : 1;
  localparam int unsigned RESULT_LOW_W = 24;

  function automatic logic [ENTRY_IDX_W-1:0] entry_index(logic [CARRIER_W-1:0] carrier,
                                                         logic [ENTRY_W-1:0] entry);
    return ENTRY_IDX_W'(32'({carrier, entry}));
  endfunction

  // input register
  logic pair_valid_q;
  hoh_cp_pair_t pair_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pair_valid_q <= 1'b0;
    else pair_valid_q <= cp_pair_valid_i;
  end

  always_ff @(posedge clk) begin
    if (cp_pair_valid_i) pair_q <= cp_pair_i;
  end

  // averaging contexts
  typedef struct packed {
    logic                 active;
    logic [CARRIER_W-1:0] carrier;
    logic [ENTRY_W-1:0]   entry;
    logic [GEN_W-1:0]     gen;
    logic [SYMBOLS_W-1:0] count;
    logic                 bank;
  } context_t;

  context_t [CONTEXTS-1:0] context_q;

  // job lookup on its first pair
  logic job_current;
  logic [CONTEXTS-1:0] context_match;
  logic [CONTEXTS-1:0] context_free;
  logic context_found;
  logic context_id;
  logic context_new;

  assign job_current = pair_q.tag.gen == entry_gen_i[entry_index(
      pair_q.tag.carrier, pair_q.tag.entry
  )];

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      context_match[c] = context_q[c].active && context_q[c].carrier == pair_q.tag.carrier &&
          context_q[c].entry == pair_q.tag.entry && context_q[c].gen == pair_q.tag.gen;
      context_free[c] = !context_q[c].active ||
          context_q[c].gen != entry_gen_i[entry_index(context_q[c].carrier, context_q[c].entry)];
    end
    context_found = 1'b1;
    context_new = 1'b0;
    context_id = 1'b0;
    if (context_match[0]) begin
      context_id = 1'b0;
    end else if (context_match[1]) begin
      context_id = 1'b1;
    end else if (context_free[0]) begin
      context_id  = 1'b0;
      context_new = 1'b1;
    end else if (context_free[1]) begin
      context_id  = 1'b1;
      context_new = 1'b1;
    end else begin
      context_found = 1'b0;
    end
  end

  // job registers
  logic job_active_q;
  logic job_dropped_q;
  logic job_context_q;
  logic job_read_bank_q;
  logic job_zero_read_q;
  logic job_score_q;
  logic job_invalid_q;
  logic [PAIR_W-1:0] job_pair_q;
  logic [PAIR_W-1:0] job_normal_base_q;
  logic [PAIR_W-1:0] job_fdd_base_q;
  logic [PAIR_W-1:0] job_extended_base_q;
  logic [4:0] job_symbols_before_q;
  hoh_bw_e job_bw_q;
  logic [RHO_W-1:0] job_rho_q;
  logic [15:0] job_bias_q;

  logic start_active;
  logic [SYMBOLS_W-1:0] start_count;
  logic [SYMBOLS_W-1:0] start_target;
  logic start_final;
  hoh_bw_e start_bw;
  logic [4:0] start_symbols_before;
  logic [PAIR_W-1:0] start_normal_base;
  logic [PAIR_W-1:0] start_fdd_base;
  logic [PAIR_W-1:0] start_extended_base;

  assign start_active = job_current && context_found;
  assign start_count = context_new ? '0 : context_q[context_id].count;
  // The cell control gives every job of an average its K in the slot field, so a change of
  // CP_SYMBOLS during an average moves neither its end nor its position maps.
  assign start_target = (pair_q.tag.slot == '0) ? SYMBOLS_W'(1) : SYMBOLS_W'(pair_q.tag.slot);
  assign start_bw = cfg_bw_i[pair_q.tag.carrier];

  // the last job the cell control places ends the average, whatever its valid symbols
  assign start_final = 6'(pair_q.tag.symbol) + 6'd1 >= 6'(start_target);

  // symbols between the job's symbol and the pss, 4 + K - j
  always_comb begin
    logic signed [6:0] distance;
    distance = 7'sd4 + $signed({3'b000, start_target}) - $signed({3'b000, pair_q.tag.symbol});
    start_symbols_before = distance < 0 ? '0 : distance > 7'sd31 ? 5'd31 : 5'(distance);
    start_normal_base =
        PAIR_W'(cp_steps(start_bw, cp_normal_base_steps(start_symbols_before, 1'b0)));
    start_fdd_base = PAIR_W'(cp_steps(start_bw, cp_normal_base_steps(start_symbols_before, 1'b1)));
    start_extended_base = PAIR_W'(cp_steps(start_bw, cp_extended_base_steps(start_symbols_before)));
  end

  // state of the job at its last pair
  logic active;
  logic owner_kept;
  logic invalid;
  logic accepted;
  logic complete;

  assign active = pair_q.first ? start_active : job_active_q;
  assign owner_kept = context_q[job_context_q].active &&
      context_q[job_context_q].gen == pair_q.tag.gen && job_current;
  assign invalid = job_invalid_q || pair_q.tag.invalid;
  assign accepted = pair_valid_q && pair_q.last && job_active_q && owner_kept && !invalid;
  assign complete = pair_valid_q && pair_q.last && job_active_q && owner_kept && job_score_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_active_q <= 1'b0;
      job_dropped_q <= 1'b0;
      job_context_q <= 1'b0;
      job_read_bank_q <= 1'b0;
      job_zero_read_q <= 1'b0;
      job_score_q <= 1'b0;
      job_invalid_q <= 1'b0;
      job_pair_q <= '0;
      job_normal_base_q <= '0;
      job_fdd_base_q <= '0;
      job_extended_base_q <= '0;
      job_symbols_before_q <= '0;
      job_bw_q <= BW_20M;
      job_rho_q <= '0;
      job_bias_q <= '0;
    end else if (pair_valid_q) begin
      job_pair_q <= pair_q.first ? PAIR_W'(1) : job_pair_q + PAIR_W'(1);
      job_invalid_q <= (pair_q.first ? 1'b0 : job_invalid_q) || pair_q.tag.invalid;
      if (pair_q.first) begin
        job_active_q <= start_active;
        job_dropped_q <= job_current && !context_found;
        job_context_q <= context_id;
        job_read_bank_q <= context_new ? 1'b0 : context_q[context_id].bank;
        job_zero_read_q <= start_count == '0;
        job_score_q <= start_final;
        job_bw_q <= start_bw;
        job_normal_base_q <= start_normal_base;
        job_fdd_base_q <= start_fdd_base;
        job_extended_base_q <= start_extended_base;
        job_symbols_before_q <= start_symbols_before;
        job_rho_q <= cfg_rho_i;
        job_bias_q <= cfg_prefix_bias_i;
      end
    end
  end

  // context table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      context_q <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (context_q[c].active && context_free[c]) context_q[c].active <= 1'b0;
      end
      if (pair_valid_q && pair_q.first && start_active && context_new) begin
        context_q[context_id].active <= 1'b1;
        context_q[context_id].carrier <= pair_q.tag.carrier;
        context_q[context_id].entry <= pair_q.tag.entry;
        context_q[context_id].gen <= pair_q.tag.gen;
        context_q[context_id].count <= '0;
        context_q[context_id].bank <= 1'b0;
      end
      if (accepted) begin
        context_q[job_context_q].count <= context_q[job_context_q].count + SYMBOLS_W'(1);
        context_q[job_context_q].bank  <= !job_read_bank_q;
      end
      if (complete || (pair_valid_q && pair_q.last && job_active_q && !owner_kept)) begin
        context_q[job_context_q].active <= 1'b0;
      end
    end
  end

  // sliding sums and per-prefix accumulation
  hoh_cp_side_t side;

  assign side.first = pair_q.first;
  assign side.last = pair_q.last;
  assign side.active = active;
  assign side.context_id = pair_q.first ? context_id : job_context_q;
  assign side.read_bank = pair_q.first ? (context_new ? 1'b0 : context_q[context_id].bank) :
      job_read_bank_q;
  assign side.zero_read = pair_q.first ? start_count == '0 : job_zero_read_q;
  assign side.score = pair_q.first ? start_final : job_score_q;
  assign side.pair = pair_q.first ? '0 : job_pair_q;
  assign side.bw = pair_q.first ? start_bw : job_bw_q;
  assign side.normal_base = pair_q.first ? start_normal_base : job_normal_base_q;
  assign side.fdd_base = pair_q.first ? start_fdd_base : job_fdd_base_q;
  assign side.extended_base = pair_q.first ? start_extended_base : job_extended_base_q;
  assign side.rho = pair_q.first ? cfg_rho_i : job_rho_q;

  logic normal_valid;
  logic normal_position;
  logic [PAIR_W-1:0] normal_index;
  logic fdd_position;
  logic [PAIR_W-1:0] fdd_index;
  hoh_cp_sum_t normal_sum;
  hoh_cp_side_t normal_side;
  logic extended_valid;
  logic extended_position;
  logic [PAIR_W-1:0] extended_index;
  hoh_cp_sum_t extended_sum;
  hoh_cp_side_t extended_side;

  hoh_cp_slide u_slide (
      .clk                (clk),
      .rst_n              (rst_n),
      .in_valid_i         (pair_valid_q),
      .in_early_i         (pair_q.early),
      .in_late_i          (pair_q.late),
      .in_side_i          (side),
      .normal_valid_o     (normal_valid),
      .normal_position_o  (normal_position),
      .normal_index_o     (normal_index),
      .fdd_position_o     (fdd_position),
      .fdd_index_o        (fdd_index),
      .normal_sum_o       (normal_sum),
      .normal_side_o      (normal_side),
      .extended_valid_o   (extended_valid),
      .extended_position_o(extended_position),
      .extended_index_o   (extended_index),
      .extended_sum_o     (extended_sum),
      .extended_side_o    (extended_side)
  );

  // averages indexed by hoh_cp_hyp_e, of which the fdd-aligned one gives timing and angle only
  logic [CP_HYPOTHESES-1:0] prefix_done;
  logic [CP_HYPOTHESES-1:0][PAIR_W-1:0] prefix_index;
  logic [CP_HYPOTHESES-1:0][15:0] prefix_angle;
  // verilator lint_off UNUSEDSIGNAL
  logic [CP_HYPOTHESES-1:0] prefix_found;
  logic signed [CP_HYPOTHESES-1:0][ACC_W-1:0] prefix_metric;
  // verilator lint_on UNUSEDSIGNAL
  // only the extended prefix's energy weighs in the choice
  // verilator lint_off UNUSEDSIGNAL
  logic [CP_HYPOTHESES-1:0][ACC_W-1:0] prefix_energy;
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  logic [CP_HYPOTHESES-1:0][1:0] bank_read;
  logic [CP_HYPOTHESES-1:0][1:0] bank_write;
  // verilator lint_on UNUSEDSIGNAL

  hoh_cp_accum u_normal (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid_i   (normal_valid),
      .in_position_i(normal_position),
      .in_index_i   (normal_index),
      .in_sum_i     (normal_sum),
      .in_side_i    (normal_side),
      .done_o       (prefix_done[CP_NORMAL_TDD]),
      .best_found_o (prefix_found[CP_NORMAL_TDD]),
      .best_metric_o(prefix_metric[CP_NORMAL_TDD]),
      .best_index_o (prefix_index[CP_NORMAL_TDD]),
      .best_angle_o (prefix_angle[CP_NORMAL_TDD]),
      .best_energy_o(prefix_energy[CP_NORMAL_TDD]),
      .bank_read_o  (bank_read[CP_NORMAL_TDD]),
      .bank_write_o (bank_write[CP_NORMAL_TDD])
  );

  hoh_cp_accum u_fdd (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid_i   (normal_valid),
      .in_position_i(fdd_position),
      .in_index_i   (fdd_index),
      .in_sum_i     (normal_sum),
      .in_side_i    (normal_side),
      .done_o       (prefix_done[CP_NORMAL_FDD]),
      .best_found_o (prefix_found[CP_NORMAL_FDD]),
      .best_metric_o(prefix_metric[CP_NORMAL_FDD]),
      .best_index_o (prefix_index[CP_NORMAL_FDD]),
      .best_angle_o (prefix_angle[CP_NORMAL_FDD]),
      .best_energy_o(prefix_energy[CP_NORMAL_FDD]),
      .bank_read_o  (bank_read[CP_NORMAL_FDD]),
      .bank_write_o (bank_write[CP_NORMAL_FDD])
  );

  hoh_cp_accum u_extended (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid_i   (extended_valid),
      .in_position_i(extended_position),
      .in_index_i   (extended_index),
      .in_sum_i     (extended_sum),
      .in_side_i    (extended_side),
      .done_o       (prefix_done[CP_EXTENDED]),
      .best_found_o (prefix_found[CP_EXTENDED]),
      .best_metric_o(prefix_metric[CP_EXTENDED]),
      .best_index_o (prefix_index[CP_EXTENDED]),
      .best_angle_o (prefix_angle[CP_EXTENDED]),
      .best_energy_o(prefix_energy[CP_EXTENDED]),
      .bank_read_o  (bank_read[CP_EXTENDED]),
      .bank_write_o (bank_write[CP_EXTENDED])
  );

  // result of the symbol that completes the average
  typedef enum logic [2:0] {
    RESULT_IDLE,
    RESULT_WAIT,
    RESULT_WEIGH,
    RESULT_COMPARE,
    RESULT_CHOOSE,
    RESULT_LOW,
    RESULT_HIGH
  } result_state_e;

  result_state_e result_state_q;
  logic [CP_HYPOTHESES-1:0] result_done_q;
  logic [CARRIER_W-1:0] result_carrier_q;
  logic [ENTRY_W-1:0] result_entry_q;
  logic [GEN_W-1:0] result_gen_q;
  logic [INDEX_W-1:0] result_start_q;
  logic [OFFSET_W-1:0] result_drift_q;
  hoh_bw_e result_bw_q;
  logic [15:0] result_bias_code_q;
  logic result_extended_q;
  logic result_usable_q;
  logic signed [CP_HYPOTHESES-1:0][OFFSET_W-1:0] result_offset_q;
  logic signed [ACC_W-1:0] result_metric_q;
  logic [CP_HYPOTHESES-1:0][15:0] result_angle_q;
  logic [CP_HYPOTHESES-1:0][RESULT_LOW_W+1:0] result_low_q;
  // the bias product is registered as partials of the code's high and low byte
  logic [1:0][ACC_W/2+7:0] result_bias_hi_q;
  logic [1:0][ACC_W/2+7:0] result_bias_lo_q;
  logic [ACC_W-1:0] result_bias_q;
  logic signed [ACC_W:0] result_gap_q;
  logic signed [ACC_W:0] result_margin_q;
  logic result_stale;
  logic [ACC_W-1:0] result_bias;

  always_comb begin
    logic [ACC_W-1:0] high;
    logic [ACC_W-1:0] low;
    high = ACC_W'(result_bias_hi_q[0]) + {result_bias_hi_q[1], 8'd0};
    low = ACC_W'(result_bias_lo_q[0]) + {result_bias_lo_q[1], 8'd0};
    result_bias = high + (low >> 16);
  end

  assign result_stale = result_gen_q != entry_gen_i[entry_index(result_carrier_q, result_entry_q)];

  logic [15:0] invalid_count_q;
  logic [15:0] drop_count_q;
  logic [15:0] stale_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_state_q <= RESULT_IDLE;
      result_done_q <= '0;
      result_carrier_q <= '0;
      result_entry_q <= '0;
      result_gen_q <= '0;
      result_start_q <= '0;
      result_drift_q <= '0;
      result_bw_q <= BW_20M;
      result_bias_code_q <= '0;
      result_extended_q <= 1'b0;
      result_usable_q <= 1'b0;
      result_offset_q <= '0;
      result_metric_q <= '0;
      result_angle_q <= '0;
      result_low_q <= '0;
      result_bias_hi_q <= '0;
      result_bias_lo_q <= '0;
      result_bias_q <= '0;
      result_gap_q <= '0;
      result_margin_q <= '0;
      cp_result_valid_o <= 1'b0;
      cp_result_o <= '0;
    end else begin
      cp_result_valid_o <= 1'b0;
      case (result_state_q)
        RESULT_IDLE: begin
          if (complete) begin
            result_state_q <= RESULT_WAIT;
            result_done_q <= '0;
            result_carrier_q <= pair_q.tag.carrier;
            result_entry_q <= pair_q.tag.entry;
            result_gen_q <= pair_q.tag.gen;
            result_usable_q <= !invalid;
            result_start_q <= pair_q.tag.start_index;
            result_drift_q <= cp_steps(job_bw_q, 9'(job_symbols_before_q) * EXTENDED_DRIFT_STEPS);
            result_bw_q <= job_bw_q;
            result_bias_code_q <= job_bias_q;
          end
        end
        // The bias partials are taken in the cycle the last average ends, from the energy
        // registered with its done, so that the join has a state of its own ahead of the margin.
        RESULT_WAIT: begin
          result_done_q <= result_done_q | prefix_done;
          if (&(result_done_q | prefix_done)) begin
            for (int part = 0; part < 2; part++) begin
              result_bias_hi_q[part] <=
                  result_bias_code_q[8*part+:8] * prefix_energy[CP_EXTENDED][ACC_W-1:16];
              result_bias_lo_q[part] <=
                  result_bias_code_q[8*part+:8] * prefix_energy[CP_EXTENDED][15:0];
            end
            result_state_q <= RESULT_WEIGH;
          end
        end
        // the rule weighs the extended average against the tdd-aligned normal one
        RESULT_WEIGH: begin
          result_bias_q <= result_bias;
          result_gap_q <= (ACC_W + 1)'(signed'(prefix_metric[CP_EXTENDED])) -
              (ACC_W + 1)'(signed'(prefix_metric[CP_NORMAL_TDD]));
          result_state_q <= RESULT_COMPARE;
        end
        RESULT_COMPARE: begin
          result_margin_q <= result_gap_q + (ACC_W + 1)'(result_bias_q >> 1);
          result_state_q  <= RESULT_CHOOSE;
        end
        RESULT_CHOOSE: begin
          logic extended;
          extended = prefix_found[CP_EXTENDED] &&
              (!prefix_found[CP_NORMAL_TDD] || result_margin_q > 0);
          result_extended_q <= extended;
          // the fft start of the job's own symbol, for the extended prefix i symbols back
          for (int hypothesis = 0; hypothesis < CP_HYPOTHESES; hypothesis++) begin
            result_offset_q[hypothesis] <= $signed(OFFSET_W'(prefix_index[hypothesis])) +
                $signed(cp_steps(result_bw_q, FFT_START_STEPS)) -
                ((hypothesis == int'(CP_EXTENDED)) ? $signed(result_drift_q) : '0);
          end
          result_metric_q <= extended ? prefix_metric[CP_EXTENDED] : prefix_metric[CP_NORMAL_TDD];
          result_angle_q  <= prefix_angle;
          result_state_q  <= RESULT_LOW;
        end
        RESULT_LOW: begin
          for (int hypothesis = 0; hypothesis < CP_HYPOTHESES; hypothesis++) begin
            result_low_q[hypothesis] <= (RESULT_LOW_W + 2)'(result_start_q[RESULT_LOW_W-1:0]) +
                (RESULT_LOW_W + 2)'($signed(result_offset_q[hypothesis]));
          end
          result_state_q <= RESULT_HIGH;
        end
        RESULT_HIGH: begin
          result_state_q <= RESULT_IDLE;
          if (!result_stale) begin
            cp_result_valid_o <= 1'b1;
            cp_result_o.carrier <= result_carrier_q;
            cp_result_o.entry <= result_entry_q;
            cp_result_o.gen <= result_gen_q;
            cp_result_o.valid <= result_usable_q;
            cp_result_o.extended_cp <= result_extended_q;
            for (int hypothesis = 0; hypothesis < CP_HYPOTHESES; hypothesis++) begin
              cp_result_o.timing[hypothesis] <= {
                result_start_q[INDEX_W-1:RESULT_LOW_W] + (INDEX_W - RESULT_LOW_W)'($signed(
                    result_low_q[hypothesis][RESULT_LOW_W+1:RESULT_LOW_W]
                )),
                result_low_q[hypothesis][RESULT_LOW_W-1:0]
              };
            end
            // -angle / 2 pi in subcarriers, wrapping +0.5 onto -0.5
            for (int hypothesis = 0; hypothesis < CP_HYPOTHESES; hypothesis++) begin
              cp_result_o.residual[hypothesis] <= -result_angle_q[hypothesis];
            end
            cp_result_o.metric <= (result_metric_q <= 0) ? '0 :
                (result_metric_q[ACC_W-1:7] > (ACC_W - 7)'(2 ** METRIC_W - 1)) ?
                METRIC_W'(2 ** METRIC_W - 1) : METRIC_W'(result_metric_q[ACC_W-1:7]);
          end
        end
        default: result_state_q <= RESULT_IDLE;
      endcase
    end
  end

  // counters
  logic count_invalid;
  logic count_drop;
  logic count_stale_job;
  logic count_stale_result;

  assign count_invalid = pair_valid_q && pair_q.last && job_active_q && owner_kept && invalid;
  assign count_drop = pair_valid_q && pair_q.first && job_current && !context_found;
  assign count_stale_job = pair_valid_q && pair_q.last && !(job_active_q && owner_kept) &&
      !job_dropped_q;
  assign count_stale_result = result_state_q == RESULT_HIGH && result_stale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      invalid_count_q <= '0;
      drop_count_q <= '0;
      stale_count_q <= '0;
    end else begin
      if (count_invalid) invalid_count_q <= invalid_count_q + 16'd1;
      if (count_drop) drop_count_q <= drop_count_q + 16'd1;
      stale_count_q <= stale_count_q + 16'(count_stale_job) + 16'(count_stale_result);
    end
  end

  assign cp_invalid_count_o = invalid_count_q;
  assign cp_drop_count_o = drop_count_q;
  assign cp_stale_count_o = stale_count_q;

endmodule
