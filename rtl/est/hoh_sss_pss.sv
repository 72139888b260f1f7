module hoh_sss_pss
  import hoh_pkg::*;
  import hoh_sss_pkg::*;
  import hoh_sss_rom_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             clear_i,
    input  logic                             abort_i,
    input  logic           [      1:0]       root_i,
    input  logic                             joint_i,
    input  logic                             beat_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input  hoh_elem_beat_t                   elem_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic signed    [EXP_W-1:0]       exponent_i     [2],
    output logic                             check_busy_o,
    input  logic                             shift_start_i,
    output logic                             shift_valid_o,
    output logic signed    [      1:0]       shift_o,
    input  logic                             channel_start_i,
    output logic                             channel_ready_o,
    output hoh_cplx_t      [ HELD-1:0]       channel0_o,
    output hoh_cplx_t      [ HELD-1:0]       channel1_o,
    output logic           [      1:0][15:0] magnitude_o
);

  localparam int unsigned PIPE = 3;
  localparam int unsigned RAMP_PIPE = 4;
  localparam int unsigned SLOTS = 6;
  localparam int unsigned SLOPE_W = PRODUCT_W + 3;
  localparam int unsigned SLOPE_STEPS = 4;
  localparam int unsigned ROTATION_SHIFT = 14;
  // input width of hoh_chan_angle
  localparam int unsigned ANGLE_IN_W = 32;
  localparam int unsigned SHIFT_STEPS = 10;
  localparam int unsigned SQUARE_SHIFT = 4;
  localparam int unsigned HIGH_PART_W = 24;
  localparam int unsigned LOW_PART_W = 25;
  localparam int unsigned TERM_W = PRODUCT_W - ACC_SHIFT;

  // channel passes: a fit per group (or per element), and for the joint estimate the slope
  // between groups, its angle, a second fit with the ramp removed and the ramp put back per element
  typedef enum logic [2:0] {
    CH_IDLE,
    CH_FIT,
    CH_SLOPE,
    CH_ANGLE,
    CH_REFIT,
    CH_EXPAND,
    CH_DONE
  } channel_pass_e;

  logic shift_busy_q;
  logic [3:0] shift_step_q;
  logic signed [1:0] shift_q;
  logic shift_valid_q;

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic lane_held(hoh_elem_t elem);
    return elem.k != 0 && elem.k <= SUBC_W'(31) && elem.k >= -SUBC_W'(31) && elem.kind == ELEM_PSS;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // pss datapath: six complex products per cycle, two lanes by three shifts while the pss
  // arrives, then the chosen shift of both antennas for the channel
  channel_pass_e pass_q;
  logic issue_q;
  logic [5:0] issue_n_q;
  // six times the subcarrier of issue_n_q, kept beside it to take the lookup off the ramp product
  logic signed [8:0] issue_factor_q;
  logic [RAMP_PIPE-1:0] ramp_valid_q;
  logic [RAMP_PIPE-1:0][5:0] ramp_n_q;
  channel_pass_e ramp_pass_q[RAMP_PIPE];
  logic [PIPE-1:0] pipe_valid_q;
  logic [PIPE-1:0][5:0] pipe_n_q;
  channel_pass_e pipe_pass_q[PIPE];
  // group decode of stage 2, taken from stage 1 to keep it off the group sums' path
  logic group_first_q;
  logic group_last_fit_q;
  logic [2:0] group_index_q;
  logic [PIPE-1:0] check_valid_q;
  logic [PIPE-1:0] check_antenna_q;
  hoh_cplx_t [SLOTS-1:0] operand_q;
  logic signed [15:0] reference_re_q[SLOTS];
  logic signed [15:0] reference_im_q[SLOTS];
  // each product of a slot as the partials of its reference's high and low byte
  logic signed [HIGH_PART_W-1:0] partial_high_q[SLOTS][4];
  logic signed [LOW_PART_W-1:0] partial_low_q[SLOTS][4];
  logic signed [PRODUCT_W-1:0] product_re_q[SLOTS];
  logic signed [PRODUCT_W-1:0] product_im_q[SLOTS];
  logic [2:0] slot_group_q[PIPE][SLOTS];
  logic signed [ACC_W-1:0] acc_re_q[2][3][CHANNEL_GROUPS];
  logic signed [ACC_W-1:0] acc_im_q[2][3][CHANNEL_GROUPS];
  logic [1:0][15:0] pss_magnitude_q;
  // two spare rows keep every 6-bit index inside the arrays
  hoh_cplx_t [HELD-1:0] pss0_q;
  hoh_cplx_t [HELD-1:0] pss1_q;
  hoh_cplx_t [HELD-1:0] channel0_q;
  hoh_cplx_t [HELD-1:0] channel1_q;
  hoh_cplx_t [CHANNEL_GROUPS-1:0] group0_q;
  hoh_cplx_t [CHANNEL_GROUPS-1:0] group1_q;
  // ramp of the second fit and the expand pass, in 2^-16 turn between adjacent groups
  logic signed [15:0] angle_q;
  logic signed [8:0] ramp_step_q;
  logic [5:0] ramp_index_q;
  hoh_cplx_t ramp_base_q[2];
  hoh_cplx_t ramp_turn_q;
  // each ramp product as the partials of the turn's high and low byte
  logic signed [HIGH_PART_W-1:0] ramp_high_q[4];
  logic signed [LOW_PART_W-1:0] ramp_low_q[4];
  logic signed [15:0] rotated_re;
  logic signed [15:0] rotated_im;

  function automatic logic signed [8:0] ramp_factor(logic [5:0] n);
    return 9'(27'(sss_subcarrier(int'(n))) * 27'sd6);
  endfunction

  function automatic hoh_cplx_t held_pss(logic antenna, logic signed [SUBC_W-1:0] k,
                                         hoh_cplx_t [HELD-1:0] pss0, hoh_cplx_t [HELD-1:0] pss1);
    if (k == 0 || k > SUBC_W'(31) || k < -SUBC_W'(31)) return '0;
    return antenna ? pss1[sss_held_index(k)] : pss0[sss_held_index(k)];
  endfunction

  // weight set of the chosen shift, -1, 0 or +1
  logic [1:0] weight_set;
  assign weight_set = shift_q == -2'sd1 ? 2'd0 : shift_q == 2'sd1 ? 2'd2 : 2'd1;

  always_ff @(posedge clk) begin
    if (beat_valid_i) begin
      for (int lane = 0; lane < 2; lane++) begin
        hoh_elem_t elem;
        elem = lane == 0 ? elem_i.elem0 : elem_i.elem1;
        for (int s = 0; s < 3; s++) begin
          logic signed [SUBC_W-1:0] k;
          logic [5:0] n;
          logic take;
          k = elem.k - SUBC_W'(s) + SUBC_W'(1);
          take = elem_i.lane_valid[lane] && lane_held(elem) && k != 0 && k <= SUBC_W'(31) &&
              k >= -SUBC_W'(31);
          n = sss_held_index(k) - 6'd1;
          operand_q[3*lane+s] <= take ? elem.value : '0;
          slot_group_q[0][3*lane+s] <= GROUP_OF[n];
          reference_re_q[3*lane+s] <= UNIT_RE[PSS_INDEX[root_i][n]];
          reference_im_q[3*lane+s] <= UNIT_IM[PSS_INDEX[root_i][n]];
        end
      end
    end else if (ramp_valid_q[RAMP_PIPE-1]) begin
      logic signed [SUBC_W-1:0] label;
      logic [5:0] n;
      logic [2:0] pair;
      n = ramp_n_q[RAMP_PIPE-1];
      label = sss_subcarrier(int'(n)) + SUBC_W'(shift_q);
      pair = n[1] ? 3'(n[1:0]) + 3'd1 : 3'(n[1:0]);
      operand_q <= '0;
      case (ramp_pass_q[RAMP_PIPE-1])
        CH_SLOPE: begin
          operand_q[0] <= group0_q[pair+3'd1];
          operand_q[1] <= group1_q[pair+3'd1];
        end
        CH_EXPAND: begin
          operand_q[0] <= group0_q[GROUP_OF[n]];
          operand_q[1] <= group1_q[GROUP_OF[n]];
        end
        default: begin
          operand_q[0] <= held_pss(1'b0, label, pss0_q, pss1_q);
          operand_q[1] <= held_pss(1'b1, label, pss0_q, pss1_q);
        end
      endcase
      for (int a = 0; a < 2; a++) begin
        if (ramp_pass_q[RAMP_PIPE-1] == CH_SLOPE) begin
          reference_re_q[a] <= a == 0 ? group0_q[pair].re : group1_q[pair].re;
          reference_im_q[a] <= a == 0 ? group0_q[pair].im : group1_q[pair].im;
        end else begin
          reference_re_q[a] <= rotated_re;
          reference_im_q[a] <= rotated_im;
        end
      end
    end
    slot_group_q[1] <= slot_group_q[0];
    slot_group_q[2] <= slot_group_q[1];
    if (pipe_valid_q[0] || check_valid_q[0]) begin
      for (int j = 0; j < SLOTS; j++) begin
        // re re, im im, im re and re im
        for (int part = 0; part < 4; part++) begin
          logic signed [15:0] value;
          logic signed [15:0] reference;
          value = part == 0 || part == 3 ? operand_q[j].re : operand_q[j].im;
          reference = part == 0 || part == 2 ? reference_re_q[j] : reference_im_q[j];
          partial_high_q[j][part] <= HIGH_PART_W'(value * $signed(reference[15:8]));
          partial_low_q[j][part]  <= LOW_PART_W'(value * $signed({1'b0, reference[7:0]}));
        end
      end
    end
    if (pipe_valid_q[1] || check_valid_q[1]) begin
      for (int j = 0; j < SLOTS; j++) begin
        logic signed [HIGH_PART_W:0] high_re;
        logic signed [HIGH_PART_W:0] high_im;
        logic signed [ LOW_PART_W:0] low_re;
        logic signed [ LOW_PART_W:0] low_im;
        high_re = (HIGH_PART_W + 1)'(partial_high_q[j][0]) + (HIGH_PART_W + 1)'(partial_high_q[j][1]);
        high_im = (HIGH_PART_W + 1)'(partial_high_q[j][2]) - (HIGH_PART_W + 1)'(partial_high_q[j][3]);
        low_re = (LOW_PART_W + 1)'(partial_low_q[j][0]) + (LOW_PART_W + 1)'(partial_low_q[j][1]);
        low_im = (LOW_PART_W + 1)'(partial_low_q[j][2]) - (LOW_PART_W + 1)'(partial_low_q[j][3]);
        product_re_q[j] <= (PRODUCT_W'(high_re) <<< 8) + PRODUCT_W'(low_re);
        product_im_q[j] <= (PRODUCT_W'(high_im) <<< 8) + PRODUCT_W'(low_im);
      end
    end
  end

  // terms of the check sums: both lanes of one shift apart and together, with each slot's group
  // as a one-hot mask, so that every check sum takes at most one registered term
  typedef struct packed {
    logic signed [TERM_W:0]   both;
    logic signed [TERM_W-1:0] second;
    logic signed [TERM_W-1:0] first;
  } check_term_t;

  function automatic check_term_t check_term(logic signed [PRODUCT_W-1:0] first,
                                             logic signed [PRODUCT_W-1:0] second);
    check_term_t term;
    term.first  = TERM_W'(first >>> ACC_SHIFT);
    term.second = TERM_W'(second >>> ACC_SHIFT);
    term.both   = (TERM_W + 1)'(term.first) + (TERM_W + 1)'(term.second);
    return term;
  endfunction

  function automatic logic signed [TERM_W:0] group_term(check_term_t term, logic first,
                                                        logic second);
    if (first && second) return term.both;
    if (first) return (TERM_W + 1)'(term.first);
    if (second) return (TERM_W + 1)'(term.second);
    return '0;
  endfunction

  logic check_term_valid_q;
  logic check_term_antenna_q;
  check_term_t check_term_re_q[3];
  check_term_t check_term_im_q[3];
  logic [CHANNEL_GROUPS-1:0] slot_member_q[SLOTS];

  always_ff @(posedge clk) begin
    if (check_valid_q[2]) begin
      for (int j = 0; j < SLOTS; j++) begin
        for (int g = 0; g < CHANNEL_GROUPS; g++) slot_member_q[j][g] <= slot_group_q[2][j] == 3'(g);
      end
      for (int s = 0; s < 3; s++) begin
        check_term_re_q[s] <= check_term(product_re_q[s], product_re_q[3+s]);
        check_term_im_q[s] <= check_term(product_im_q[s], product_im_q[3+s]);
      end
    end
  end

  // check sums per antenna, shift and group, and the magnitude bound of the pss
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_re_q <= '{default: '0};
      acc_im_q <= '{default: '0};
      pss_magnitude_q <= '0;
    end else if (clear_i) begin
      acc_re_q <= '{default: '0};
      acc_im_q <= '{default: '0};
      pss_magnitude_q <= '0;
    end else begin
      if (check_term_valid_q) begin
        for (int s = 0; s < 3; s++) begin
          for (int g = 0; g < CHANNEL_GROUPS; g++) begin
            logic signed [TERM_W:0] term_re;
            logic signed [TERM_W:0] term_im;
            term_re = group_term(check_term_re_q[s], slot_member_q[s][g], slot_member_q[3+s][g]);
            term_im = group_term(check_term_im_q[s], slot_member_q[s][g], slot_member_q[3+s][g]);
            acc_re_q[check_term_antenna_q][s][g] <= acc_re_q[check_term_antenna_q][s][g] +
                ACC_W'(term_re);
            acc_im_q[check_term_antenna_q][s][g] <= acc_im_q[check_term_antenna_q][s][g] +
                ACC_W'(term_im);
          end
        end
      end
      if (beat_valid_i) begin
        for (int lane = 0; lane < 2; lane++) begin
          hoh_elem_t elem;
          elem = lane == 0 ? elem_i.elem0 : elem_i.elem1;
          if (elem_i.lane_valid[lane] && lane_held(elem)) begin
            pss_magnitude_q[elem_i.tag.antenna] <= pss_magnitude_q[elem_i.tag.antenna] |
                part_magnitude(elem.value);
          end
        end
      end
    end
  end

  // ramp of the channel passes: the step r(n) = 6 angle k / 2^16 rounded, modulo 63, and the
  // reference turned by it, four stages ahead of the operand stage

  always_ff @(posedge clk) begin
    if (issue_q) begin
      logic signed [26:0] scaled;
      scaled = 27'(pass_q == CH_FIT ? 16'sd0 : angle_q) * 27'(issue_factor_q) + 27'sd32768;
      ramp_step_q <= 9'(scaled >>> 16);
    end
    if (ramp_valid_q[0]) begin
      logic [7:0] wrapped;
      logic [5:0] n;
      n = ramp_n_q[0];
      wrapped = 8'(ramp_step_q + 9'sd126);
      if (wrapped >= 8'd189) wrapped = wrapped - 8'd189;
      else if (wrapped >= 8'd126) wrapped = wrapped - 8'd126;
      else if (wrapped >= 8'd63) wrapped = wrapped - 8'd63;
      // the expand pass turns forward, the fits backward
      ramp_index_q <= ramp_pass_q[0] == CH_EXPAND && wrapped != '0 ? 6'(8'd63 - wrapped) : 6'(wrapped);
      if (ramp_pass_q[0] == CH_EXPAND) begin
        ramp_base_q[0] <= {16'sd0, 16'sd16384};
      end else if (joint_i) begin
        ramp_base_q[0] <= {WEIGHT_IM[weight_set][root_i][n], WEIGHT_RE[weight_set][root_i][n]};
      end else begin
        ramp_base_q[0] <= {UNIT_IM[PSS_INDEX[root_i][n]], UNIT_RE[PSS_INDEX[root_i][n]]};
      end
    end
    if (ramp_valid_q[1]) begin
      ramp_turn_q <= {UNIT_IM[ramp_index_q], UNIT_RE[ramp_index_q]};
      ramp_base_q[1] <= ramp_base_q[0];
    end
    if (ramp_valid_q[2]) begin
      // re re, im im, im re and re im
      for (int part = 0; part < 4; part++) begin
        logic signed [15:0] base;
        logic signed [15:0] turn;
        base = part == 0 || part == 3 ? ramp_base_q[1].re : ramp_base_q[1].im;
        turn = part == 0 || part == 2 ? ramp_turn_q.re : ramp_turn_q.im;
        ramp_high_q[part] <= HIGH_PART_W'(base * $signed(turn[15:8]));
        ramp_low_q[part]  <= LOW_PART_W'(base * $signed({1'b0, turn[7:0]}));
      end
    end
  end

  // base times conj(turn), rounded back to Q1.14 turns or weight scale, with the four partials
  // of each part in one sum
  always_comb begin
    logic signed [PRODUCT_W-1:0] re;
    logic signed [PRODUCT_W-1:0] im;
    re = (PRODUCT_W'(ramp_high_q[0]) <<< 8) + (PRODUCT_W'(ramp_high_q[1]) <<< 8) +
        PRODUCT_W'(ramp_low_q[0]) + PRODUCT_W'(ramp_low_q[1]) +
        PRODUCT_W'(1 << (ROTATION_SHIFT - 1));
    im = (PRODUCT_W'(ramp_high_q[2]) <<< 8) - (PRODUCT_W'(ramp_high_q[3]) <<< 8) +
        PRODUCT_W'(ramp_low_q[2]) - PRODUCT_W'(ramp_low_q[3]) +
        PRODUCT_W'(1 << (ROTATION_SHIFT - 1));
    rotated_re = saturate_part(re >>> ROTATION_SHIFT);
    rotated_im = saturate_part(im >>> ROTATION_SHIFT);
  end

  // The fits sum each group into a group register (joint) or write every element to its own
  // entry. The expand pass writes each element's channel from its group, turned by the ramp.
  logic signed [GROUP_ACC_W-1:0] group_re_q[2];
  logic signed [GROUP_ACC_W-1:0] group_im_q[2];
  logic signed [SLOPE_W-1:0] slope_re_q;
  logic signed [SLOPE_W-1:0] slope_im_q;
  logic channel_write;
  logic [4:0] channel_shift;

  assign channel_write = pipe_valid_q[2] &&
      (pipe_pass_q[2] == CH_EXPAND || (pipe_pass_q[2] == CH_FIT && !joint_i));
  assign channel_shift = pipe_pass_q[2] == CH_EXPAND ? 5'(ROTATION_SHIFT) : 5'(CHANNEL_SHIFT);

  always_ff @(posedge clk) begin
    if (pipe_valid_q[2]) begin
      logic signed [GROUP_ACC_W-1:0] sum_re[2];
      logic signed [GROUP_ACC_W-1:0] sum_im[2];
      logic [5:0] n;
      n = pipe_n_q[2];
      for (int a = 0; a < 2; a++) begin
        sum_re[a] = (group_first_q ? '0 : group_re_q[a]) +
            GROUP_ACC_W'(product_re_q[a] >>> ACC_SHIFT);
        sum_im[a] = (group_first_q ? '0 : group_im_q[a]) +
            GROUP_ACC_W'(product_im_q[a] >>> ACC_SHIFT);
        group_re_q[a] <= sum_re[a];
        group_im_q[a] <= sum_im[a];
      end
      if (channel_write) begin
        channel0_q[n] <= {
          saturate_part(product_im_q[0] >>> channel_shift),
          saturate_part(product_re_q[0] >>> channel_shift)
        };
        channel1_q[n] <= {
          saturate_part(product_im_q[1] >>> channel_shift),
          saturate_part(product_re_q[1] >>> channel_shift)
        };
      end
      if (joint_i && group_last_fit_q) begin
        group0_q[group_index_q] <= {
          saturate_part(PRODUCT_W'(sum_im[0] >>> GROUP_SHIFT)),
          saturate_part(PRODUCT_W'(sum_re[0] >>> GROUP_SHIFT))
        };
        group1_q[group_index_q] <= {
          saturate_part(PRODUCT_W'(sum_im[1] >>> GROUP_SHIFT)),
          saturate_part(PRODUCT_W'(sum_re[1] >>> GROUP_SHIFT))
        };
      end
    end
  end

  // held pss elements
  always_ff @(posedge clk) begin
    if (beat_valid_i) begin
      for (int lane = 0; lane < 2; lane++) begin
        hoh_elem_t elem;
        elem = lane == 0 ? elem_i.elem0 : elem_i.elem1;
        if (elem_i.lane_valid[lane] && lane_held(elem)) begin
          if (elem_i.tag.antenna) pss1_q[sss_held_index(elem.k)] <= elem.value;
          else pss0_q[sss_held_index(elem.k)] <= elem.value;
        end
      end
    end
  end

  // best shift from the check, the energy of the group sums over antennas and groups, so that a
  // timing slope across the band does not cancel the sum
  logic [4:0] check_shift_q;
  logic signed [15:0] check_re_q[2][3];
  logic signed [15:0] check_im_q[2][3];
  logic [1:0][2:0][31:0] check_square_q;
  logic [2:0][31:0] check_score_q;
  logic select_valid_q;
  logic square_valid_q;
  logic [4:0] pss_align_q;
  logic pss_align_first_q;
  logic [4:0] sum_align_q[2];
  logic [ACC_W-1:0] combined_q;
  logic [2:0] select_group;

  // Alignment and the bound of the sums run freely ahead of the shift pass. The exponents settle
  // in the cycle after the check drains, and the sums a cycle later, in the cycle in which the
  // pass starts, because check_busy_o leaves out the term stage. The bound registered at the end
  // of that cycle is the first that the pass reads, so it is that of the final sums.
  always_ff @(posedge clk) begin
    logic signed [EXP_W:0] difference;
    logic [4:0] align;
    logic [ACC_W-1:0] combined;
    difference = (EXP_W + 1)'(exponent_i[0]) - (EXP_W + 1)'(exponent_i[1]);
    if (difference > 30 || difference < -30) align = 5'd30;
    else align = difference < 0 ? 5'(-difference) : 5'(difference);
    pss_align_first_q <= difference < 0;
    pss_align_q <= align;
    sum_align_q[0] <= difference < 0 ? align : 5'd0;
    sum_align_q[1] <= difference < 0 ? 5'd0 : align;

    // Only the leading one of the bound is used. A negative sum enters as its shifted ones'
    // complement, with the increment of the negation kept only where it makes a new leading one,
    // which is when the shifted complement is a run of ones. That leaves no carry chain.
    combined = '0;
    for (int a = 0; a < 2; a++) begin
      for (int s = 0; s < 3; s++) begin
        for (int g = 0; g < CHANNEL_GROUPS; g++) begin
          for (int part = 0; part < 2; part++) begin
            logic signed [ACC_W-1:0] sum;
            logic [ACC_W-1:0] folded;
            sum = part == 0 ? acc_re_q[a][s][g] : acc_im_q[a][s][g];
            folded = (sum < 0 ? ~sum : sum) >> sum_align_q[a];
            if (sum < 0 && (folded[ACC_W-1:1] & ~folded[ACC_W-2:0]) == '0) begin
              combined = combined | {folded[ACC_W-2:0], 1'b1};
            end else begin
              combined = combined | folded;
            end
          end
        end
      end
    end
    combined_q <= combined;
  end

  assign select_group = shift_step_q >= 4'd1 && shift_step_q <= 4'(CHANNEL_GROUPS) ?
      3'(shift_step_q - 4'd1) : 3'd0;

  always_ff @(posedge clk) begin
    logic [4:0] lead;
    if (shift_busy_q) begin
      lead = 5'd0;
      for (int bit_index = 0; bit_index < 31; bit_index++) begin
        if (combined_q[bit_index]) lead = 5'(bit_index);
      end
      check_shift_q <= lead > 5'd14 ? lead - 5'd14 : 5'd0;
      for (int a = 0; a < 2; a++) begin
        for (int s = 0; s < 3; s++) begin
          logic [5:0] total;
          total = 6'(check_shift_q) + ((a == 0) == pss_align_first_q ? 6'(pss_align_q) : 6'd0);
          check_re_q[a][s] <= 16'(acc_re_q[a][s][select_group] >>> total);
          check_im_q[a][s] <= 16'(acc_im_q[a][s][select_group] >>> total);
          check_square_q[a][s] <= (32'(check_re_q[a][s] * check_re_q[a][s]) +
                                   32'(check_im_q[a][s] * check_im_q[a][s])) >> SQUARE_SHIFT;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_valid_q <= 1'b0;
      square_valid_q <= 1'b0;
      check_score_q  <= '0;
    end else begin
      select_valid_q <= shift_busy_q && shift_step_q >= 4'd1 && shift_step_q <= 4'(CHANNEL_GROUPS);
      square_valid_q <= select_valid_q;
      if (shift_start_i) begin
        check_score_q <= '0;
      end else if (square_valid_q) begin
        for (int s = 0; s < 3; s++) begin
          check_score_q[s] <= check_score_q[s] + check_square_q[0][s] + check_square_q[1][s];
        end
      end
    end
  end

  // slope between adjacent groups, both antennas on the exponent of the larger one (each product
  // holds two channel values, so it moves by twice the exponent difference)
  logic [5:0] slope_align_q[2];
  logic signed [SLOPE_W-1:0] slope_term_re_q[2];
  logic signed [SLOPE_W-1:0] slope_term_im_q[2];
  logic slope_term_valid_q;

  // aligned terms
  always_ff @(posedge clk) begin
    for (int a = 0; a < 2; a++) begin
      slope_align_q[a] <= (a == 0) == pss_align_first_q ?
          (pss_align_q > 5'd20 ? 6'd40 : {pss_align_q, 1'b0}) : 6'd0;
    end
    if (pipe_valid_q[2] && pipe_pass_q[2] == CH_SLOPE) begin
      for (int a = 0; a < 2; a++) begin
        slope_term_re_q[a] <= SLOPE_W'(product_re_q[a]) >>> slope_align_q[a];
        slope_term_im_q[a] <= SLOPE_W'(product_im_q[a]) >>> slope_align_q[a];
      end
    end
  end

  // slope sum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slope_term_valid_q <= 1'b0;
      slope_re_q <= '0;
      slope_im_q <= '0;
    end else begin
      slope_term_valid_q <= pipe_valid_q[2] && pipe_pass_q[2] == CH_SLOPE && !(abort_i || clear_i);
      if (channel_start_i) begin
        slope_re_q <= '0;
        slope_im_q <= '0;
      end else if (slope_term_valid_q) begin
        slope_re_q <= slope_re_q + slope_term_re_q[0] + slope_term_re_q[1];
        slope_im_q <= slope_im_q + slope_term_im_q[0] + slope_term_im_q[1];
      end
    end
  end

  // angle of the slope, shifted into the angle unit's 32 bits only when it does not fit them
  logic angle_start_q;
  logic signed [ANGLE_IN_W-1:0] angle_re_q;
  logic signed [ANGLE_IN_W-1:0] angle_im_q;
  logic angle_valid;
  logic signed [15:0] angle;

  always_ff @(posedge clk) begin
    logic narrow;
    narrow = slope_re_q[SLOPE_W-1:ANGLE_IN_W-1] inside {'0, '1} &&
        slope_im_q[SLOPE_W-1:ANGLE_IN_W-1] inside {'0, '1};
    angle_re_q <= ANGLE_IN_W'(narrow ? slope_re_q : slope_re_q >>> (SLOPE_W - ANGLE_IN_W));
    angle_im_q <= ANGLE_IN_W'(narrow ? slope_im_q : slope_im_q >>> (SLOPE_W - ANGLE_IN_W));
  end

  hoh_chan_angle u_angle (
      .clk    (clk),
      .rst_n  (rst_n),
      .start_i(angle_start_q),
      .re_i   (angle_re_q),
      .im_i   (angle_im_q),
      .valid_o(angle_valid),
      .angle_o(angle)
  );

  always_ff @(posedge clk) begin
    if (angle_valid) angle_q <= angle;
  end

  // sequencing: the shift pipeline takes one group per cycle, then the best score is taken and
  // the channel passes run at that shift, each one after the previous one has drained
  logic drained;
  logic groups_due;
  assign drained = !issue_q && ramp_valid_q == '0 && pipe_valid_q == '0 && !slope_term_valid_q;
  // The slope pass reads the groups four stages after its issue, so it starts while the last
  // group of the fit is still in the final stage. That cycle makes up for the slope's own stage.
  assign groups_due = !issue_q && ramp_valid_q == '0 && pipe_valid_q[PIPE-2:0] == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_busy_q <= 1'b0;
      shift_step_q <= '0;
      shift_q <= '0;
      shift_valid_q <= 1'b0;
      pass_q <= CH_IDLE;
      issue_q <= 1'b0;
      issue_n_q <= '0;
      issue_factor_q <= ramp_factor(6'd0);
      ramp_valid_q <= '0;
      ramp_n_q <= '0;
      ramp_pass_q <= '{default: CH_IDLE};
      pipe_valid_q <= '0;
      pipe_n_q <= '0;
      pipe_pass_q <= '{default: CH_IDLE};
      group_first_q <= 1'b0;
      group_last_fit_q <= 1'b0;
      group_index_q <= '0;
      check_valid_q <= '0;
      check_antenna_q <= '0;
      check_term_valid_q <= 1'b0;
      check_term_antenna_q <= 1'b0;
      angle_start_q <= 1'b0;
    end else begin
      ramp_valid_q <= {ramp_valid_q[RAMP_PIPE-2:0], issue_q};
      ramp_n_q <= {ramp_n_q[RAMP_PIPE-2:0], issue_n_q};
      ramp_pass_q[0] <= pass_q;
      for (int s = 1; s < RAMP_PIPE; s++) ramp_pass_q[s] <= ramp_pass_q[s-1];
      pipe_valid_q <= {pipe_valid_q[PIPE-2:0], ramp_valid_q[RAMP_PIPE-1]};
      pipe_n_q <= {pipe_n_q[PIPE-2:0], ramp_n_q[RAMP_PIPE-1]};
      pipe_pass_q[0] <= ramp_pass_q[RAMP_PIPE-1];
      for (int s = 1; s < PIPE; s++) pipe_pass_q[s] <= pipe_pass_q[s-1];
      group_first_q <= pipe_n_q[1] == '0 || GROUP_LAST[pipe_n_q[1]-6'd1];
      group_last_fit_q <= (pipe_pass_q[1] == CH_FIT || pipe_pass_q[1] == CH_REFIT) &&
          GROUP_LAST[pipe_n_q[1]];
      group_index_q <= GROUP_OF[pipe_n_q[1]];
      check_valid_q <= {check_valid_q[PIPE-2:0], beat_valid_i};
      check_antenna_q <= {check_antenna_q[PIPE-2:0], elem_i.tag.antenna};
      check_term_valid_q <= check_valid_q[PIPE-1];
      check_term_antenna_q <= check_antenna_q[PIPE-1];
      shift_valid_q <= 1'b0;
      angle_start_q <= 1'b0;
      if (shift_start_i) begin
        shift_busy_q <= 1'b1;
        shift_step_q <= '0;
      end else if (shift_busy_q) begin
        shift_step_q <= shift_step_q + 1'b1;
        if (shift_step_q == 4'(SHIFT_STEPS - 1)) begin
          logic [1:0] best;
          logic above_1_0;
          logic above_2_0;
          logic above_2_1;
          above_1_0 = check_score_q[1] > check_score_q[0];
          above_2_0 = check_score_q[2] > check_score_q[0];
          above_2_1 = check_score_q[2] > check_score_q[1];
          best = (above_1_0 ? above_2_1 : above_2_0) ? 2'd2 : above_1_0 ? 2'd1 : 2'd0;
          shift_q <= best - 2'sd1;
          shift_valid_q <= 1'b1;
          shift_busy_q <= 1'b0;
        end
      end

      if (issue_q) begin
        issue_n_q <= issue_n_q + 1'b1;
        issue_factor_q <= ramp_factor(issue_n_q + 6'd1);
        if (issue_n_q == (pass_q == CH_SLOPE ? 6'(SLOPE_STEPS - 1) : 6'(SSS_LEN - 1)))
          issue_q <= 1'b0;
      end
      case (pass_q)
        CH_FIT: begin
          if (joint_i ? groups_due : drained) begin
            pass_q <= joint_i ? CH_SLOPE : CH_DONE;
            issue_q <= joint_i;
            issue_n_q <= '0;
            issue_factor_q <= ramp_factor(6'd0);
          end
        end
        CH_SLOPE: begin
          if (drained) begin
            pass_q <= CH_ANGLE;
            angle_start_q <= 1'b1;
          end
        end
        CH_ANGLE: begin
          if (angle_valid) begin
            pass_q <= CH_REFIT;
            issue_q <= 1'b1;
            issue_n_q <= '0;
            issue_factor_q <= ramp_factor(6'd0);
          end
        end
        CH_REFIT: begin
          if (drained) begin
            pass_q <= CH_EXPAND;
            issue_q <= 1'b1;
            issue_n_q <= '0;
            issue_factor_q <= ramp_factor(6'd0);
          end
        end
        CH_EXPAND: begin
          if (drained) pass_q <= CH_DONE;
        end
        default: ;
      endcase
      if (channel_start_i) begin
        pass_q <= CH_FIT;
        issue_q <= 1'b1;
        issue_n_q <= '0;
        issue_factor_q <= ramp_factor(6'd0);
      end

      if (abort_i || clear_i) begin
        shift_busy_q <= 1'b0;
        pass_q <= CH_IDLE;
        issue_q <= 1'b0;
        ramp_valid_q <= '0;
        pipe_valid_q <= '0;
        check_valid_q <= '0;
        check_term_valid_q <= 1'b0;
      end
    end
  end

  // The products read element n of the last pass CHANNEL_LEAD elements after it is issued, more
  // than the eight cycles from its issue to its write.
  assign channel_ready_o = pass_q == CH_DONE ||
      (pass_q == (joint_i ? CH_EXPAND : CH_FIT) && issue_q && issue_n_q >= 6'(CHANNEL_LEAD));
  assign check_busy_o = check_valid_q != '0;
  assign shift_valid_o = shift_valid_q;
  assign shift_o = shift_q;
  assign channel0_o = channel0_q;
  assign channel1_o = channel1_q;
  assign magnitude_o = pss_magnitude_q;

endmodule
