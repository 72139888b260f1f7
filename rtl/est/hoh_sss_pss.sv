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
    output logic                             channel_issue_o,
    output logic           [      5:0]       channel_n_o,
    output hoh_cplx_t      [ HELD-1:0]       channel0_o,
    output hoh_cplx_t      [ HELD-1:0]       channel1_o,
    output logic           [      1:0][15:0] magnitude_o
);

  localparam int unsigned PIPE = 3;
  localparam int unsigned SLOTS = 6;
  localparam int unsigned SHIFT_STEPS = 10;
  localparam int unsigned SQUARE_SHIFT = 4;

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
  logic issue_q;
  logic [5:0] issue_n_q;
  logic [PIPE-1:0] pipe_valid_q;
  logic [PIPE-1:0][5:0] pipe_n_q;
  logic [PIPE-1:0] check_valid_q;
  logic [PIPE-1:0] check_antenna_q;
  hoh_cplx_t [SLOTS-1:0] operand_q;
  logic signed [15:0] reference_re_q[SLOTS];
  logic signed [15:0] reference_im_q[SLOTS];
  logic signed [31:0] partial_q[SLOTS][4];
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
    end else if (issue_q) begin
      logic signed [SUBC_W-1:0] label;
      label = sss_subcarrier(int'(issue_n_q)) + SUBC_W'(shift_q);
      operand_q <= '0;
      operand_q[0] <= held_pss(1'b0, label, pss0_q, pss1_q);
      operand_q[1] <= held_pss(1'b1, label, pss0_q, pss1_q);
      for (int a = 0; a < 2; a++) begin
        reference_re_q[a] <= joint_i ? WEIGHT_RE[weight_set][root_i][issue_n_q] :
            UNIT_RE[PSS_INDEX[root_i][issue_n_q]];
        reference_im_q[a] <= joint_i ? WEIGHT_IM[weight_set][root_i][issue_n_q] :
            UNIT_IM[PSS_INDEX[root_i][issue_n_q]];
      end
    end
    slot_group_q[1] <= slot_group_q[0];
    slot_group_q[2] <= slot_group_q[1];
    if (pipe_valid_q[0] || check_valid_q[0]) begin
      for (int j = 0; j < SLOTS; j++) begin
        partial_q[j][0] <= operand_q[j].re * reference_re_q[j];
        partial_q[j][1] <= operand_q[j].im * reference_im_q[j];
        partial_q[j][2] <= operand_q[j].im * reference_re_q[j];
        partial_q[j][3] <= operand_q[j].re * reference_im_q[j];
      end
    end
    if (pipe_valid_q[1] || check_valid_q[1]) begin
      for (int j = 0; j < SLOTS; j++) begin
        product_re_q[j] <= PRODUCT_W'(partial_q[j][0]) + PRODUCT_W'(partial_q[j][1]);
        product_im_q[j] <= PRODUCT_W'(partial_q[j][2]) - PRODUCT_W'(partial_q[j][3]);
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
      if (check_valid_q[2]) begin
        for (int s = 0; s < 3; s++) begin
          for (int g = 0; g < CHANNEL_GROUPS; g++) begin
            logic first;
            logic second;
            first  = slot_group_q[2][s] == 3'(g);
            second = slot_group_q[2][3+s] == 3'(g);
            acc_re_q[check_antenna_q[2]][s][g] <= acc_re_q[check_antenna_q[2]][s][g] +
                (first ? ACC_W'(product_re_q[s] >>> ACC_SHIFT) : '0) +
                (second ? ACC_W'(product_re_q[3+s] >>> ACC_SHIFT) : '0);
            acc_im_q[check_antenna_q[2]][s][g] <= acc_im_q[check_antenna_q[2]][s][g] +
                (first ? ACC_W'(product_im_q[s] >>> ACC_SHIFT) : '0) +
                (second ? ACC_W'(product_im_q[3+s] >>> ACC_SHIFT) : '0);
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

  // the joint estimate sums each group and writes it to the entry of the group, the other one
  // writes every element to its own entry
  logic signed [GROUP_ACC_W-1:0] group_re_q[2];
  logic signed [GROUP_ACC_W-1:0] group_im_q[2];

  always_ff @(posedge clk) begin
    if (pipe_valid_q[2]) begin
      logic first;
      logic signed [GROUP_ACC_W-1:0] sum_re[2];
      logic signed [GROUP_ACC_W-1:0] sum_im[2];
      first = pipe_n_q[2] == '0 || GROUP_LAST[pipe_n_q[2]-6'd1];
      for (int a = 0; a < 2; a++) begin
        sum_re[a] = (first ? '0 : group_re_q[a]) + GROUP_ACC_W'(product_re_q[a] >>> ACC_SHIFT);
        sum_im[a] = (first ? '0 : group_im_q[a]) + GROUP_ACC_W'(product_im_q[a] >>> ACC_SHIFT);
        group_re_q[a] <= sum_re[a];
        group_im_q[a] <= sum_im[a];
      end
      if (!joint_i) begin
        channel0_q[pipe_n_q[2]] <= {
          saturate_part(product_im_q[0] >>> CHANNEL_SHIFT),
          saturate_part(product_re_q[0] >>> CHANNEL_SHIFT)
        };
        channel1_q[pipe_n_q[2]] <= {
          saturate_part(product_im_q[1] >>> CHANNEL_SHIFT),
          saturate_part(product_re_q[1] >>> CHANNEL_SHIFT)
        };
      end else if (GROUP_LAST[pipe_n_q[2]]) begin
        channel0_q[GROUP_OF[pipe_n_q[2]]] <= {
          saturate_part(PRODUCT_W'(sum_im[0] >>> GROUP_SHIFT)),
          saturate_part(PRODUCT_W'(sum_re[0] >>> GROUP_SHIFT))
        };
        channel1_q[GROUP_OF[pipe_n_q[2]]] <= {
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
  logic [ACC_W-1:0] combined_q;
  logic [2:0] select_group;

  // Alignment and the bound of the sums run freely two cycles ahead of the shift pass. The sums
  // and exponents settle in the cycle after the check drains, and the pass starts two cycles
  // later, so the bound it reads is already that of the final sums.
  always_ff @(posedge clk) begin
    logic signed [EXP_W:0] difference;
    logic [ACC_W-1:0] combined;
    difference = (EXP_W + 1)'(exponent_i[0]) - (EXP_W + 1)'(exponent_i[1]);
    pss_align_first_q <= difference < 0;
    if (difference > 30 || difference < -30) pss_align_q <= 5'd30;
    else pss_align_q <= difference < 0 ? 5'(-difference) : 5'(difference);

    combined = '0;
    for (int a = 0; a < 2; a++) begin
      for (int s = 0; s < 3; s++) begin
        for (int g = 0; g < CHANNEL_GROUPS; g++) begin
          logic [4:0] align;
          logic signed [ACC_W-1:0] re;
          logic signed [ACC_W-1:0] im;
          align = (a == 0) == pss_align_first_q ? pss_align_q : 5'd0;
          re = acc_re_q[a][s][g] >>> align;
          im = acc_im_q[a][s][g] >>> align;
          combined = combined | (re < 0 ? -re : re) | (im < 0 ? -im : im);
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

  // sequencing: the shift pipeline takes one group per cycle, then the best score is taken and
  // the channel pass runs at that shift

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_busy_q <= 1'b0;
      shift_step_q <= '0;
      shift_q <= '0;
      shift_valid_q <= 1'b0;
      issue_q <= 1'b0;
      issue_n_q <= '0;
      pipe_valid_q <= '0;
      pipe_n_q <= '0;
      check_valid_q <= '0;
      check_antenna_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[PIPE-2:0], issue_q};
      pipe_n_q <= {pipe_n_q[PIPE-2:0], issue_n_q};
      check_valid_q <= {check_valid_q[PIPE-2:0], beat_valid_i};
      check_antenna_q <= {check_antenna_q[PIPE-2:0], elem_i.tag.antenna};
      shift_valid_q <= 1'b0;
      if (shift_start_i) begin
        shift_busy_q <= 1'b1;
        shift_step_q <= '0;
      end else if (shift_busy_q) begin
        shift_step_q <= shift_step_q + 1'b1;
        if (shift_step_q == 4'(SHIFT_STEPS - 1)) begin
          logic [1:0] best;
          best = 2'd0;
          if (check_score_q[1] > check_score_q[best]) best = 2'd1;
          if (check_score_q[2] > check_score_q[best]) best = 2'd2;
          shift_q <= best - 2'sd1;
          shift_valid_q <= 1'b1;
          shift_busy_q <= 1'b0;
        end
      end
      if (channel_start_i) begin
        issue_q   <= 1'b1;
        issue_n_q <= '0;
      end else if (issue_q) begin
        issue_n_q <= issue_n_q + 1'b1;
        if (issue_n_q == 6'(SSS_LEN - 1)) issue_q <= 1'b0;
      end
      if (abort_i || clear_i) begin
        shift_busy_q <= 1'b0;
        issue_q <= 1'b0;
        pipe_valid_q <= '0;
        check_valid_q <= '0;
      end
    end
  end

  assign check_busy_o = check_valid_q != '0;
  assign shift_valid_o = shift_valid_q;
  assign shift_o = shift_q;
  assign channel_issue_o = issue_q;
  assign channel_n_o = issue_n_q;
  assign channel0_o = channel0_q;
  assign channel1_o = channel1_q;
  assign magnitude_o = pss_magnitude_q;

endmodule
