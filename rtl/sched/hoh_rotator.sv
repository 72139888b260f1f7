module hoh_rotator
  import hoh_pkg::*;
  import hoh_sched_pkg::*;
  import hoh_rotator_table_pkg::*;
#(
    parameter int unsigned SIDE_W = 1
) (
    input logic clk,
    input logic rst_n,

    // job start
    input logic                          start_valid_i,
    input logic            [INDEX_W-1:0] start_index_i,
    input hoh_read_mode_e                start_mode_i,
    input logic            [ SPAN_W-1:0] start_points_i,
    input hoh_rot_params_t               start_params_i,

    // samples in read order, lane 1 idle in cp mode
    input logic      [       1:0] in_valid_i,
    input logic                   in_first_i,
    input hoh_cplx_t [       1:0] in_sample_i,
    input logic      [SIDE_W-1:0] in_side_i,

    output logic      [       1:0]              out_valid_o,
    output hoh_cplx_t [       1:0]              out_sample_o,
    output logic      [       1:0][PHASE_W-1:0] out_phase_o,
    output logic      [SIDE_W-1:0]              out_side_o
);

  localparam int unsigned HALF = PHASE_W / 2;
  localparam int unsigned BYTE = HALF / 2;
  localparam int unsigned REL_W = SPAN_W;

  typedef struct packed {
    logic [PHASE_W-1:0] lane0;
    logic [PHASE_W-1:0] lane1;
    logic [PHASE_W-1:0] next0;
    logic [PHASE_W-1:0] next1;
  } phase_set_t;

  // r0: start registered
  logic r0_valid_q;
  logic [PHASE_W-1:0] r0_index_q;
  logic [INDEX_W-1:0] r0_index_full_q;
  // the set numbers are for the reader's tag
  /* verilator lint_off UNUSEDSIGNAL */
  hoh_rot_params_t r0_params_q;
  /* verilator lint_on UNUSEDSIGNAL */
  hoh_read_mode_e r0_mode_q;
  logic [SPAN_W-1:0] r0_points_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r0_valid_q <= 1'b0;
      r0_index_q <= '0;
      r0_index_full_q <= '0;
      r0_params_q <= '0;
      r0_mode_q <= READ_LINEAR;
      r0_points_q <= '0;
    end else begin
      r0_valid_q <= start_valid_i;
      if (start_valid_i) begin
        r0_index_q <= start_index_i[PHASE_W-1:0];
        r0_index_full_q <= start_index_i;
        r0_params_q <= start_params_i;
        r0_mode_q <= start_mode_i;
        r0_points_q <= start_points_i;
      end
    end
  end

  // r1: partial products of fw * n over the bytes of n, low half only
  logic r1_valid_q;
  logic [1:0][HALF+BYTE-1:0] r1_low_lo_q;
  logic [1:0][HALF+BYTE-1:0] r1_low_hi_q;
  logic [1:0][HALF-1:0] r1_cross_a_lo_q;
  logic [1:0][BYTE-1:0] r1_cross_a_hi_q;
  logic [1:0][HALF-1:0] r1_cross_b_lo_q;
  logic [1:0][BYTE-1:0] r1_cross_b_hi_q;
  logic [1:0][PHASE_W-1:0] r1_freq_q;
  logic [1:0][PHASE_W-1:0] r1_freq_stride_q;
  logic [1:0][PHASE_W-1:0] r1_offset_q;
  logic [CYCLE_W:0] r1_switch_lo_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_q <= 1'b0;
      r1_low_lo_q <= '0;
      r1_low_hi_q <= '0;
      r1_cross_a_lo_q <= '0;
      r1_cross_a_hi_q <= '0;
      r1_cross_b_lo_q <= '0;
      r1_cross_b_hi_q <= '0;
      r1_freq_q <= '0;
      r1_freq_stride_q <= '0;
      r1_offset_q <= '0;
      r1_switch_lo_q <= '0;
    end else begin
      logic [1:0][PHASE_W-1:0] freq;
      freq[0] = r0_params_q.freq_old;
      freq[1] = r0_params_q.freq_new;
      r1_valid_q <= r0_valid_q;
      for (int set = 0; set < 2; set++) begin
        r1_low_lo_q[set] <= freq[set][HALF-1:0] * r0_index_q[BYTE-1:0];
        r1_low_hi_q[set] <= freq[set][HALF-1:0] * r0_index_q[HALF-1:BYTE];
        r1_cross_a_lo_q[set] <= freq[set][HALF-1:0] * r0_index_q[HALF+:BYTE];
        r1_cross_a_hi_q[set] <= freq[set][BYTE-1:0] * r0_index_q[PHASE_W-1-:BYTE];
        r1_cross_b_lo_q[set] <= freq[set][PHASE_W-1:HALF] * r0_index_q[BYTE-1:0];
        r1_cross_b_hi_q[set] <= freq[set][HALF+:BYTE] * r0_index_q[HALF-1:BYTE];
        r1_freq_q[set] <= freq[set];
        r1_freq_stride_q[set] <= freq[set] * STRIDE;
      end
      r1_offset_q[0] <= r0_params_q.offset_old;
      r1_offset_q[1] <= r0_params_q.offset_new;
      r1_switch_lo_q <= {1'b0, r0_params_q.effective_index[CYCLE_W-1:0]} -
          {1'b0, r0_index_full_q[CYCLE_W-1:0]};
    end
  end

  // r2: product and multiples of fw
  logic r2_valid_q;
  logic [1:0][PHASE_W-1:0] r2_product_q;
  logic [1:0][PHASE_W-1:0] r2_freq_q;
  logic [1:0][PHASE_W-1:0] r2_freq_stride_q;
  logic [1:0][PHASE_W-1:0] r2_freq_points_q;
  logic [1:0][PHASE_W-1:0] r2_offset_q;
  logic [INDEX_W-1:0] r2_switch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r2_valid_q <= 1'b0;
      r2_product_q <= '0;
      r2_freq_q <= '0;
      r2_freq_stride_q <= '0;
      r2_freq_points_q <= '0;
      r2_offset_q <= '0;
      r2_switch_q <= '0;
    end else begin
      r2_valid_q <= r1_valid_q;
      for (int set = 0; set < 2; set++) begin
        r2_product_q[set] <= PHASE_W'(r1_low_lo_q[set]) + {r1_low_hi_q[set], BYTE'(0)} +
            {r1_cross_a_lo_q[set] + r1_cross_b_lo_q[set] +
                 {r1_cross_a_hi_q[set] + r1_cross_b_hi_q[set], BYTE'(0)}, HALF'(0)};
        r2_freq_q[set] <= r1_freq_q[set];
        r2_freq_stride_q[set] <= r1_freq_stride_q[set];
        case (r0_points_q)
          SPAN_W'(128): r2_freq_points_q[set] <= r1_freq_q[set] << 7;
          SPAN_W'(256): r2_freq_points_q[set] <= r1_freq_q[set] << 8;
          SPAN_W'(512): r2_freq_points_q[set] <= r1_freq_q[set] << 9;
          SPAN_W'(1024): r2_freq_points_q[set] <= r1_freq_q[set] << 10;
          SPAN_W'(1536): r2_freq_points_q[set] <= (r1_freq_q[set] << 10) + (r1_freq_q[set] << 9);
          default: r2_freq_points_q[set] <= r1_freq_q[set] << 11;
        endcase
      end
      r2_offset_q <= r1_offset_q;
      r2_switch_q <= {
        r0_params_q.effective_index[INDEX_W-1:CYCLE_W] - r0_index_full_q[INDEX_W-1:CYCLE_W] -
            (INDEX_W - CYCLE_W)'(r1_switch_lo_q[CYCLE_W]),
        r1_switch_lo_q[CYCLE_W-1:0]
      };
    end
  end

  // r3: start phase, switch point relative to the first sample
  logic r3_valid_q;
  logic [1:0][PHASE_W-1:0] r3_start_q;
  logic [1:0][PHASE_W-1:0] r3_freq_q;
  logic [1:0][PHASE_W-1:0] r3_freq_stride_q;
  logic [1:0][PHASE_W-1:0] r3_freq_points_q;
  logic [REL_W:0] r3_switch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r3_valid_q <= 1'b0;
      r3_start_q <= '0;
      r3_freq_q <= '0;
      r3_freq_stride_q <= '0;
      r3_freq_points_q <= '0;
      r3_switch_q <= '0;
    end else begin
      r3_valid_q <= r2_valid_q;
      for (int set = 0; set < 2; set++) begin
        r3_start_q[set] <= r2_product_q[set] + r2_offset_q[set];
      end
      r3_freq_q <= r2_freq_q;
      r3_freq_stride_q <= r2_freq_stride_q;
      r3_freq_points_q <= r2_freq_points_q;
      // m at or before the first sample selects the new set everywhere
      if (r2_switch_q[INDEX_W-1] || r2_switch_q == '0) r3_switch_q <= '0;
      else if (r2_switch_q[INDEX_W-2:REL_W] != '0) r3_switch_q <= {1'b1, REL_W'(0)};
      else r3_switch_q <= {1'b0, r2_switch_q[REL_W-1:0]};
    end
  end

  // phase accumulators, old and new sets; a new job's set waits for its first beat
  typedef struct packed {
    phase_set_t [1:0]         sets;
    logic [1:0][PHASE_W-1:0]  step;
    logic [1:0][PHASE_W-1:0]  freq;
    logic [REL_W-1:0]         rel0;
    logic [REL_W-1:0]         rel1;
    logic [REL_W-1:0]         rel_next0;
    logic [REL_W:0]           switch_at;
    hoh_read_mode_e           mode;
    logic                     cp_late;
    logic [STRIDE_BEAT_W-1:0] stride_beat;
  } acc_t;

  function automatic acc_t advance(acc_t acc);
    acc_t next;
    next = acc;
    case (acc.mode)
      READ_STRIDE3: begin
        if (acc.stride_beat == STRIDE_BEAT_W'(STRIDE_BEATS - 1)) begin
          for (int set = 0; set < 2; set++) begin
            next.sets[set].lane0 = acc.sets[set].next0;
            next.sets[set].lane1 = acc.sets[set].next1;
            next.sets[set].next0 = acc.sets[set].next0 + acc.freq[set];
            next.sets[set].next1 = acc.sets[set].next1 + acc.freq[set];
          end
          next.rel0 = acc.rel_next0;
          next.rel1 = acc.rel_next0 + REL_W'(STRIDE);
          next.rel_next0 = acc.rel_next0 + 1'b1;
          next.stride_beat = '0;
        end else begin
          for (int set = 0; set < 2; set++) begin
            next.sets[set].lane0 = acc.sets[set].lane0 + acc.step[set];
            next.sets[set].lane1 = acc.sets[set].lane1 + acc.step[set];
          end
          next.rel0 = acc.rel0 + REL_W'(2 * STRIDE);
          next.rel1 = acc.rel1 + REL_W'(2 * STRIDE);
          next.stride_beat = acc.stride_beat + 1'b1;
        end
      end
      READ_CP: begin
        next.cp_late = !acc.cp_late;
        if (acc.cp_late) begin
          for (int set = 0; set < 2; set++) begin
            next.sets[set].lane0 = acc.sets[set].lane0 + acc.step[set];
            next.sets[set].lane1 = acc.sets[set].lane1 + acc.step[set];
          end
          next.rel0 = acc.rel0 + 1'b1;
          next.rel1 = acc.rel1 + 1'b1;
        end
      end
      default: begin
        for (int set = 0; set < 2; set++) begin
          next.sets[set].lane0 = acc.sets[set].lane0 + acc.step[set];
          next.sets[set].lane1 = acc.sets[set].lane1 + acc.step[set];
        end
        next.rel0 = acc.rel0 + REL_W'(2);
        next.rel1 = acc.rel1 + REL_W'(2);
      end
    endcase
    return next;
  endfunction

  acc_t pending_q;
  acc_t acc_q;
  acc_t acc_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (r3_valid_q) begin
      pending_q.mode <= r0_mode_q;
      pending_q.switch_at <= r3_switch_q;
      pending_q.cp_late <= 1'b0;
      pending_q.stride_beat <= '0;
      pending_q.rel0 <= '0;
      pending_q.freq <= r3_freq_q;
      for (int set = 0; set < 2; set++) begin
        pending_q.sets[set].lane0 <= r3_start_q[set];
        case (r0_mode_q)
          READ_STRIDE3: begin
            pending_q.sets[set].lane1 <= r3_start_q[set] + r3_freq_stride_q[set];
            pending_q.sets[set].next0 <= r3_start_q[set] + r3_freq_q[set];
            pending_q.sets[set].next1 <= r3_start_q[set] + r3_freq_q[set] + r3_freq_stride_q[set];
            pending_q.step[set] <= {r3_freq_stride_q[set][PHASE_W-2:0], 1'b0};
          end
          READ_CP: begin
            pending_q.sets[set].lane1 <= r3_start_q[set] + r3_freq_points_q[set];
            pending_q.sets[set].next0 <= '0;
            pending_q.sets[set].next1 <= '0;
            pending_q.step[set] <= r3_freq_q[set];
          end
          default: begin
            pending_q.sets[set].lane1 <= r3_start_q[set] + r3_freq_q[set];
            pending_q.sets[set].next0 <= '0;
            pending_q.sets[set].next1 <= '0;
            pending_q.step[set] <= {r3_freq_q[set][PHASE_W-2:0], 1'b0};
          end
        endcase
      end
      pending_q.rel1 <= (r0_mode_q == READ_STRIDE3) ? REL_W'(STRIDE) :
          (r0_mode_q == READ_CP) ? r0_points_q : REL_W'(1);
      pending_q.rel_next0 <= REL_W'(1);
    end
  end

  assign acc_now = in_first_i ? pending_q : acc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) acc_q <= '0;
    else if (in_valid_i != '0) acc_q <= advance(acc_now);
  end

  // s0: phase of each lane, old set before m
  logic [1:0] s0_valid_q;
  logic [1:0][PHASE_W-1:0] s0_phase_q;
  hoh_cplx_t [1:0] s0_sample_q;
  logic [SIDE_W-1:0] s0_side_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid_q  <= '0;
      s0_phase_q  <= '0;
      s0_sample_q <= '0;
      s0_side_q   <= '0;
    end else begin
      logic late;
      logic [REL_W-1:0] rel_lane0;
      logic [PHASE_W-1:0] old_lane0;
      logic [PHASE_W-1:0] new_lane0;
      late = acc_now.mode == READ_CP && acc_now.cp_late;
      rel_lane0 = late ? acc_now.rel1 : acc_now.rel0;
      old_lane0 = late ? acc_now.sets[0].lane1 : acc_now.sets[0].lane0;
      new_lane0 = late ? acc_now.sets[1].lane1 : acc_now.sets[1].lane0;
      s0_valid_q <= in_valid_i;
      s0_side_q  <= in_side_i;
      if (in_valid_i != '0) begin
        s0_sample_q <= in_sample_i;
        s0_phase_q[0] <= ({1'b0, rel_lane0} >= acc_now.switch_at) ? new_lane0 : old_lane0;
        s0_phase_q[1] <= ({1'b0, acc_now.rel1} >= acc_now.switch_at) ?
            acc_now.sets[1].lane1 : acc_now.sets[0].lane1;
      end
    end
  end

  // s1: table look-up
  logic [1:0] s1_valid_q;
  logic [1:0][1:0] s1_quadrant_q;
  logic [1:0][12:0] s1_fraction_q;
  logic [1:0][15:0] s1_sine_q;
  logic [1:0][15:0] s1_cosine_q;
  logic [1:0][15:0] s1_sine_slope_q;
  logic [1:0][15:0] s1_cosine_slope_q;
  hoh_cplx_t [1:0] s1_sample_q;
  logic [1:0][PHASE_W-1:0] s1_phase_q;
  logic [SIDE_W-1:0] s1_side_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= '0;
      s1_quadrant_q <= '0;
      s1_fraction_q <= '0;
      s1_sine_q <= '0;
      s1_cosine_q <= '0;
      s1_sine_slope_q <= '0;
      s1_cosine_slope_q <= '0;
      s1_sample_q <= '0;
      s1_phase_q <= '0;
      s1_side_q <= '0;
    end else begin
      s1_valid_q  <= s0_valid_q;
      s1_side_q   <= s0_side_q;
      s1_sample_q <= s0_sample_q;
      s1_phase_q  <= s0_phase_q;
      for (int lane = 0; lane < 2; lane++) begin
        logic [ROT_INDEX_W-1:0] index;
        index = s0_phase_q[lane][PHASE_W-3-:ROT_INDEX_W];
        s1_quadrant_q[lane] <= s0_phase_q[lane][PHASE_W-1-:2];
        // odd offset from the step centre, -4095 to 4095
        s1_fraction_q[lane] <= {s0_phase_q[lane][PHASE_W-3-ROT_INDEX_W-:12], 1'b1} - 13'd4096;
        s1_sine_q[lane] <= rot_sine(index);
        s1_cosine_q[lane] <= rot_sine(~index);
        s1_sine_slope_q[lane] <= rot_slope(index);
        s1_cosine_slope_q[lane] <= rot_slope(~index);
      end
    end
  end

  // s2: first-order correction products
  logic [1:0] s2_valid_q;
  logic [1:0][1:0] s2_quadrant_q;
  logic [1:0][15:0] s2_sine_q;
  logic [1:0][15:0] s2_cosine_q;
  logic signed [1:0][29:0] s2_sine_fix_q;
  logic signed [1:0][29:0] s2_cosine_fix_q;
  hoh_cplx_t [1:0] s2_sample_q;
  logic [1:0][PHASE_W-1:0] s2_phase_q;
  logic [SIDE_W-1:0] s2_side_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= '0;
      s2_quadrant_q <= '0;
      s2_sine_q <= '0;
      s2_cosine_q <= '0;
      s2_sine_fix_q <= '0;
      s2_cosine_fix_q <= '0;
      s2_sample_q <= '0;
      s2_phase_q <= '0;
      s2_side_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_side_q <= s1_side_q;
      s2_sample_q <= s1_sample_q;
      s2_phase_q <= s1_phase_q;
      s2_quadrant_q <= s1_quadrant_q;
      s2_sine_q <= s1_sine_q;
      s2_cosine_q <= s1_cosine_q;
      for (int lane = 0; lane < 2; lane++) begin
        s2_sine_fix_q[lane] <= $signed(
            s1_fraction_q[lane]
        ) * $signed(
            {1'b0, s1_cosine_slope_q[lane]}
        );
        s2_cosine_fix_q[lane] <= $signed(
            s1_fraction_q[lane]
        ) * $signed(
            {1'b0, s1_sine_slope_q[lane]}
        );
      end
    end
  end

  // s3: sine and cosine over the full turn
  localparam int unsigned FIX_SHIFT = 13 + ROT_SLOPE_FRAC;

  logic [1:0] s3_valid_q;
  logic signed [1:0][15:0] s3_cos_q;
  logic signed [1:0][15:0] s3_sin_q;
  hoh_cplx_t [1:0] s3_sample_q;
  logic [1:0][PHASE_W-1:0] s3_phase_q;
  logic [SIDE_W-1:0] s3_side_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= '0;
      s3_cos_q <= '0;
      s3_sin_q <= '0;
      s3_sample_q <= '0;
      s3_phase_q <= '0;
      s3_side_q <= '0;
    end else begin
      s3_valid_q  <= s2_valid_q;
      s3_side_q   <= s2_side_q;
      s3_sample_q <= s2_sample_q;
      s3_phase_q  <= s2_phase_q;
      for (int lane = 0; lane < 2; lane++) begin
        logic signed [17:0] sine;
        logic signed [17:0] cosine;
        logic signed [17:0] sine_fix;
        logic signed [17:0] cosine_fix;
        sine_fix = 18'(($signed(s2_sine_fix_q[lane]) + 30'sd524288) >>> FIX_SHIFT);
        cosine_fix = 18'(($signed(s2_cosine_fix_q[lane]) + 30'sd524288) >>> FIX_SHIFT);
        sine = $signed({2'b00, s2_sine_q[lane]}) + sine_fix;
        cosine = $signed({2'b00, s2_cosine_q[lane]}) - cosine_fix;
        case (s2_quadrant_q[lane])
          2'd0: begin
            s3_cos_q[lane] <= 16'(cosine);
            s3_sin_q[lane] <= 16'(sine);
          end
          2'd1: begin
            s3_cos_q[lane] <= 16'(-sine);
            s3_sin_q[lane] <= 16'(cosine);
          end
          2'd2: begin
            s3_cos_q[lane] <= 16'(-cosine);
            s3_sin_q[lane] <= 16'(-sine);
          end
          default: begin
            s3_cos_q[lane] <= 16'(sine);
            s3_sin_q[lane] <= 16'(-cosine);
          end
        endcase
      end
    end
  end

  // s4: complex products, each as the partials of the sample's high and low byte, because a
  // whole 16 x 16 product missed the clock in the receiver
  typedef struct packed {
    logic signed [23:0] high;
    logic signed [24:0] low;
  } partials_t;

  function automatic partials_t byte_partials(logic signed [15:0] sample,
                                              logic signed [15:0] factor);
    partials_t result;
    result.high = $signed(sample[15:8]) * factor;
    result.low  = $signed({1'b0, sample[7:0]}) * factor;
    return result;
  endfunction

  function automatic logic signed [32:0] join_partials(partials_t value);
    return (33'(value.high) <<< 8) + 33'(value.low);
  endfunction

  logic [1:0] s4_valid_q;
  partials_t [1:0] s4_rr_q;
  partials_t [1:0] s4_ii_q;
  partials_t [1:0] s4_ri_q;
  partials_t [1:0] s4_ir_q;
  logic [1:0][PHASE_W-1:0] s4_phase_q;
  logic [SIDE_W-1:0] s4_side_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid_q <= '0;
      s4_rr_q <= '0;
      s4_ii_q <= '0;
      s4_ri_q <= '0;
      s4_ir_q <= '0;
      s4_phase_q <= '0;
      s4_side_q <= '0;
    end else begin
      s4_valid_q <= s3_valid_q;
      s4_side_q  <= s3_side_q;
      s4_phase_q <= s3_phase_q;
      for (int lane = 0; lane < 2; lane++) begin
        s4_rr_q[lane] <= byte_partials(s3_sample_q[lane].re, s3_cos_q[lane]);
        s4_ii_q[lane] <= byte_partials(s3_sample_q[lane].im, s3_sin_q[lane]);
        s4_ri_q[lane] <= byte_partials(s3_sample_q[lane].re, s3_sin_q[lane]);
        s4_ir_q[lane] <= byte_partials(s3_sample_q[lane].im, s3_cos_q[lane]);
      end
    end
  end

  // s5: sums
  logic [1:0] s5_valid_q;
  logic signed [1:0][32:0] s5_re_q;
  logic signed [1:0][32:0] s5_im_q;
  logic [1:0][PHASE_W-1:0] s5_phase_q;
  logic [SIDE_W-1:0] s5_side_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid_q <= '0;
      s5_re_q <= '0;
      s5_im_q <= '0;
      s5_phase_q <= '0;
      s5_side_q <= '0;
    end else begin
      s5_valid_q <= s4_valid_q;
      s5_side_q  <= s4_side_q;
      s5_phase_q <= s4_phase_q;
      for (int lane = 0; lane < 2; lane++) begin
        s5_re_q[lane] <= join_partials(s4_rr_q[lane]) - join_partials(s4_ii_q[lane]);
        s5_im_q[lane] <= join_partials(s4_ri_q[lane]) + join_partials(s4_ir_q[lane]);
      end
    end
  end

  // s6: round and saturate
  function automatic logic signed [SAMPLE_W-1:0] round_saturate(logic signed [32:0] value);
    logic signed [33:0] rounded;
    logic signed [18:0] scaled;
    rounded = 34'(value) + 34'sd16384;
    scaled  = 19'(rounded >>> 15);
    if (scaled > 19'sd32767) return 16'sd32767;
    if (scaled < -19'sd32768) return -16'sd32768;
    return 16'(scaled);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_o  <= '0;
      out_sample_o <= '0;
      out_phase_o  <= '0;
      out_side_o   <= '0;
    end else begin
      out_valid_o <= s5_valid_q;
      out_side_o  <= s5_side_q;
      out_phase_o <= s5_phase_q;
      for (int lane = 0; lane < 2; lane++) begin
        out_sample_o[lane].re <= round_saturate($signed(s5_re_q[lane]));
        out_sample_o[lane].im <= round_saturate($signed(s5_im_q[lane]));
      end
    end
  end

endmodule
