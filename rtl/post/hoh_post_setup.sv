module hoh_post_setup
  import hoh_pkg::*;
  import hoh_post_pkg::*;
#(
    localparam int unsigned STAGES = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                  in_valid_i,
    input logic                  in_first_i,
    input logic                  in_last_i,
    input logic                  in_job_sel_i,
    input logic      [BIN_W-1:0] in_bin_i,
    // only the fields that set the phase and the extraction are read
    // verilator lint_off UNUSEDSIGNAL
    input hoh_tag_t              in_tag_i,
    // verilator lint_on UNUSEDSIGNAL
    input hoh_cplx_t [      1:0] in_value_i,

    output logic        out_valid_o,
    output post_beat_t  out_beat_o,
    output post_phase_t out_phase_o
);

  localparam int unsigned KW = SUBC_W + 1;

  // beat that travels the whole setup pipeline
  typedef struct packed {
    logic             first;
    logic             last;
    logic             job_sel;
    logic             inverse;
    hoh_job_type_e    job_type;
    logic             reference_symbol;
    logic             symbol_zero;
    hoh_cplx_t [1:0]  value;
    logic [BIN_W-1:0] bin;
  } beat_t;

  logic  [STAGES-1:0] valid_q;
  beat_t [STAGES-1:0] beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[STAGES-2:0], in_valid_i};
  end

  // stage 1: size and window start
  logic [SYMBOL_W-1:0] second_reference;
  logic [WRAPS_W-1:0] wrap_digit;
  logic [INDEX_W-1:0] start_blocks;
  logic [POINTS_W-1:0] points_s1_q;
  logic [HALF_BAND_W-1:0] half_band_s1_q;
  logic [3:0] log2_s1_q;
  logic is_1536_s1_q;
  logic [BIN_W-1:0] start_low_s1_q;
  logic [DIGIT_SUM_W-1:0] start_digits_s1_q;
  logic [PILOT_SHIFT_W-1:0] pilot_shift_s1_q;
  logic signed [KW-1:0] lane_k_raw_s1_q[2];
  logic signed [IFO_W:0] ifo_neg_s1_q;
  logic [PHASE_W-1:0] step_s1_q;

  assign second_reference = in_tag_i.extended_cp ? SYMBOL_W'(3) : SYMBOL_W'(4);

  // 2^48 is 2^39 blocks of 512 and 2^39 is 2 modulo 3, so every index wrap adds 2 to
  // (n0 >> 9) mod 3. The wrap count with its bits swapped is 2 w mod 3, summed as one more digit.
  assign wrap_digit = {in_tag_i.start_wraps[0], in_tag_i.start_wraps[1]};
  assign start_blocks = {6'd0, wrap_digit, 1'b0, in_tag_i.start_index[INDEX_W-1:9]};

  always_ff @(posedge clk) begin
    if (in_valid_i) begin
      beat_q[0].first <= in_first_i;
      beat_q[0].last <= in_last_i;
      beat_q[0].job_sel <= in_job_sel_i;
      beat_q[0].inverse <= in_tag_i.inverse;
      beat_q[0].job_type <= in_tag_i.job_type;
      beat_q[0].reference_symbol <= (in_tag_i.symbol == '0) || (in_tag_i.symbol == second_reference);
      beat_q[0].symbol_zero <= in_tag_i.symbol == '0;
      beat_q[0].value <= in_value_i;
      beat_q[0].bin <= in_bin_i;

      points_s1_q <= POINTS_W'(fft_size_points(in_tag_i.size));
      half_band_s1_q <= post_half_band(in_tag_i.size);
      log2_s1_q <= post_log2(in_tag_i.size);
      is_1536_s1_q <= in_tag_i.size == FFT_1536;
      start_low_s1_q <= in_tag_i.start_index[BIN_W-1:0];
      start_digits_s1_q <= digit_sum_48(start_blocks);
      pilot_shift_s1_q <= in_tag_i.pilot_shift;
      lane_k_raw_s1_q[0] <= KW'({1'b0, in_bin_i}) - KW'(in_tag_i.ifo);
      lane_k_raw_s1_q[1] <= KW'({1'b0, in_bin_i}) + KW'(1) - KW'(in_tag_i.ifo);
      ifo_neg_s1_q <= -(IFO_W + 1)'(in_tag_i.ifo);
      step_s1_q <= in_tag_i.ramp_step;
    end
  end

  // stage 2: window start modulo N, subcarrier wrap
  logic [BIN_W-1:0] start_mod_s2_q;
  logic [1:0] start_third_s2_q;
  logic is_1536_s2_q;
  logic [3:0] log2_s2_q;
  logic [HALF_BAND_W-1:0] half_band_s2_q;
  logic signed [KW-1:0] lane_k_s2_q[2];
  logic [1:0] lane_wrap_s2_q;
  logic [PILOT_SHIFT_W-1:0] pilot_shift_s2_q;
  logic signed [IFO_W:0] ifo_neg_s2_q;
  logic [PHASE_W-1:0] step_s2_q;
  logic [PHASE_W-1:0] wrap_step_s2_q;

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      logic [1:0] third;
      beat_q[1] <= beat_q[0];
      third = mod3_small(start_digits_s1_q);
      start_third_s2_q <= third;
      if (is_1536_s1_q) start_mod_s2_q <= {third, start_low_s1_q[8:0]};
      else start_mod_s2_q <= start_low_s1_q & BIN_W'((32'd1 << log2_s1_q) - 1);
      is_1536_s2_q <= is_1536_s1_q;
      log2_s2_q <= log2_s1_q;
      half_band_s2_q <= half_band_s1_q;
      for (int lane = 0; lane < 2; lane++) begin
        logic signed [KW-1:0] half;
        logic wrap;
        half = signed'(KW'(points_s1_q >> 1));
        wrap = lane_k_raw_s1_q[lane] >= half;
        lane_wrap_s2_q[lane] <= wrap;
        lane_k_s2_q[lane] <= wrap ? lane_k_raw_s1_q[lane] - signed'(KW'(points_s1_q)) :
            lane_k_raw_s1_q[lane];
      end
      pilot_shift_s2_q <= pilot_shift_s1_q;
      ifo_neg_s2_q <= ifo_neg_s1_q;
      step_s2_q <= step_s1_q;
      if (is_1536_s1_q) wrap_step_s2_q <= (step_s1_q << 10) + (step_s1_q << 9);
      else wrap_step_s2_q <= step_s1_q << log2_s1_q;
    end
  end

  // stage 3: start phase products, subcarrier residues
  logic [23:0] start_lo_s3_q;
  logic [23:0] start_hi_s3_q;
  logic [PHASE_W-1:0] start_third_phase_s3_q;
  logic [PHASE_W-1:0] start_shift_s3_q;
  logic is_1536_s3_q;
  logic signed [KW-1:0] lane_k_s3_q[2];
  logic [1:0] lane_wrap_s3_q;
  logic [4:0] lane_digits_s3_q[2];
  logic [1:0] lane_parity_s3_q;
  logic [1:0] lane_in_band_s3_q;
  logic [2:0] port0_residue_s3_q;
  logic signed [IFO_W:0] ifo_neg_s3_q;
  logic [PHASE_W-1:0] step_s3_q;
  logic [PHASE_W-1:0] wrap_step_s3_q;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      beat_q[2] <= beat_q[1];
      start_lo_s3_q <= 24'(start_mod_s2_q[8:0]) * 24'(STEP_1536_LO) + 24'd128;
      start_hi_s3_q <= 24'(start_mod_s2_q[8:0]) * 24'(STEP_1536_HI);
      case (start_third_s2_q)
        2'd1: start_third_phase_s3_q <= THIRD_TURN;
        2'd2: start_third_phase_s3_q <= TWO_THIRD_TURN;
        default: start_third_phase_s3_q <= '0;
      endcase
      start_shift_s3_q <= PHASE_W'(start_mod_s2_q) << (6'd32 - 6'(log2_s2_q));
      is_1536_s3_q <= is_1536_s2_q;
      for (int lane = 0; lane < 2; lane++) begin
        logic signed [KW-1:0] below;
        logic signed [KW-1:0] band;
        logic positive;
        logic [11:0] offset;
        band = signed'(KW'(half_band_s2_q));
        positive = !lane_k_s2_q[lane][KW-1] && (lane_k_s2_q[lane] != '0);
        below = positive ? lane_k_s2_q[lane] - KW'(1) : lane_k_s2_q[lane];
        offset = 12'(below + KW'(3072));
        lane_digits_s3_q[lane] <= digit_sum_12(offset);
        lane_parity_s3_q[lane] <= offset[0];
        lane_in_band_s3_q[lane] <= (lane_k_s2_q[lane] != 0) &&
            (lane_k_s2_q[lane] <= band) && (lane_k_s2_q[lane] >= -band);
      end
      lane_k_s3_q <= lane_k_s2_q;
      lane_wrap_s3_q <= lane_wrap_s2_q;
      // port 0 sits on v_shift in symbol 0 and three subcarriers on in the second reference symbol
      port0_residue_s3_q <= beat_q[1].symbol_zero ? pilot_shift_s2_q : mod6_add3(pilot_shift_s2_q);
      ifo_neg_s3_q <= ifo_neg_s2_q;
      step_s3_q <= step_s2_q;
      wrap_step_s3_q <= wrap_step_s2_q;
    end
  end

  // stage 4: start phase sum, residues, extraction
  logic [PHASE_W-1:0] start_part_s4_q;
  logic [PHASE_W-1:0] start_third_phase_s4_q;
  logic [PHASE_W-1:0] start_shift_s4_q;
  logic is_1536_s4_q;
  logic signed [IFO_W:0] ifo_neg_s4_q;
  logic [PHASE_W-1:0] step_s4_q;
  logic [PHASE_W-1:0] wrap_step_s4_q;
  post_lane_t [1:0] lane_s4_q;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      logic [2:0] port0;
      logic [2:0] port1;
      beat_q[3] <= beat_q[2];
      start_part_s4_q <= (PHASE_W'(start_hi_s3_q) << 7) + PHASE_W'(start_lo_s3_q >> 8);
      start_third_phase_s4_q <= start_third_phase_s3_q;
      start_shift_s4_q <= start_shift_s3_q;
      is_1536_s4_q <= is_1536_s3_q;
      ifo_neg_s4_q <= ifo_neg_s3_q;
      step_s4_q <= step_s3_q;
      wrap_step_s4_q <= wrap_step_s3_q;

      port0 = port0_residue_s3_q;
      port1 = mod6_add3(port0);
      for (int lane = 0; lane < 2; lane++) begin
        logic [2:0] residue;
        logic pilot0;
        logic pilot1;
        logic signed [KW-1:0] k;
        residue = mod6_join(mod3_small(6'(lane_digits_s3_q[lane])), lane_parity_s3_q[lane]);
        k = lane_k_s3_q[lane];
        pilot0 = beat_q[2].reference_symbol && lane_in_band_s3_q[lane] && (residue == port0);
        pilot1 = beat_q[2].reference_symbol && lane_in_band_s3_q[lane] && (residue == port1);
        lane_s4_q[lane].port <= 1'b0;
        lane_s4_q[lane].kind <= ELEM_DATA;
        lane_s4_q[lane].valid <= 1'b0;
        lane_s4_q[lane].k <= SUBC_W'(k);
        if (beat_q[2].inverse) begin
          lane_s4_q[lane].valid <= 1'b1;
          lane_s4_q[lane].kind <= ELEM_TAP;
          lane_s4_q[lane].k <= SUBC_W'(beat_q[2].bin) + SUBC_W'(lane);
        end else begin
          case (beat_q[2].job_type)
            JOB_PSS: begin
              lane_s4_q[lane].valid <= (k != 0) && (k <= KW'(31)) && (k >= -KW'(31));
              lane_s4_q[lane].kind  <= ELEM_PSS;
            end
            JOB_SSS: begin
              lane_s4_q[lane].valid <= (k != 0) && (k <= KW'(32)) && (k >= -KW'(32));
              lane_s4_q[lane].kind  <= ELEM_SSS;
            end
            JOB_TRACK: begin
              lane_s4_q[lane].valid <= pilot0 || pilot1;
              lane_s4_q[lane].kind  <= ELEM_PILOT;
              lane_s4_q[lane].port  <= pilot1;
            end
            JOB_DATA: begin
              lane_s4_q[lane].valid <= lane_in_band_s3_q[lane];
              lane_s4_q[lane].kind  <= (pilot0 || pilot1) ? ELEM_PILOT : ELEM_DATA;
              lane_s4_q[lane].port  <= pilot1;
            end
            default: lane_s4_q[lane].valid <= 1'b0;
          endcase
        end
      end
      for (int lane = 0; lane < 2; lane++) lane_s4_q[lane].wrap <= lane_wrap_s3_q[lane];
    end
  end

  // stage 5: phase of the window start
  logic [PHASE_W-1:0] start_phase_s5_q;
  logic signed [IFO_W:0] ifo_neg_s5_q;
  logic [PHASE_W-1:0] step_s5_q;
  logic [PHASE_W-1:0] wrap_step_s5_q;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      beat_q[4] <= beat_q[3];
      start_phase_s5_q <= is_1536_s4_q ? start_third_phase_s4_q + start_part_s4_q : start_shift_s4_q;
      ifo_neg_s5_q <= ifo_neg_s4_q;
      step_s5_q <= step_s4_q;
      wrap_step_s5_q <= wrap_step_s4_q;
    end
  end

  // stage 6: add the ramp step, since bin 0 sits on k = -IFO
  logic [PHASE_W-1:0] sum_phase_s6_q;
  logic signed [IFO_W:0] ifo_neg_s6_q;
  logic [PHASE_W-1:0] step_s6_q;
  logic [PHASE_W-1:0] wrap_step_s6_q;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      beat_q[5] <= beat_q[4];
      sum_phase_s6_q <= start_phase_s5_q + step_s5_q;
      ifo_neg_s6_q <= ifo_neg_s5_q;
      step_s6_q <= step_s5_q;
      wrap_step_s6_q <= wrap_step_s5_q;
    end
  end

  // stage 7: products with -IFO, split in halves
  logic signed [23:0] product_lo_s7_q;
  logic signed [23:0] product_hi_s7_q;
  logic [PHASE_W-1:0] step_s7_q;
  logic [PHASE_W-1:0] wrap_step_s7_q;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      beat_q[6] <= beat_q[5];
      product_lo_s7_q <= 24'(signed'({1'b0, sum_phase_s6_q[15:0]})) * 24'(ifo_neg_s6_q);
      product_hi_s7_q <= 24'(signed'({1'b0, sum_phase_s6_q[31:16]})) * 24'(ifo_neg_s6_q);
      step_s7_q <= step_s6_q;
      wrap_step_s7_q <= wrap_step_s6_q;
    end
  end

  // stage 8: phase of bin 0
  logic [PHASE_W-1:0] phase_start_s8_q;
  logic [PHASE_W-1:0] step_s8_q;
  logic [PHASE_W-1:0] wrap_step_s8_q;

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      beat_q[7] <= beat_q[6];
      phase_start_s8_q <= (PHASE_W'(product_hi_s7_q) << 16) + PHASE_W'(product_lo_s7_q);
      step_s8_q <= step_s7_q;
      wrap_step_s8_q <= wrap_step_s7_q;
    end
  end

  // element fields ride beside the phase stages
  post_lane_t [1:0] lane_q[4:7];

  always_ff @(posedge clk) begin
    if (valid_q[3]) lane_q[4] <= lane_s4_q;
  end

  for (genvar s = 5; s <= 7; s++) begin : g_side
    always_ff @(posedge clk) begin
      if (valid_q[s-1]) lane_q[s] <= lane_q[s-1];
    end
  end

  assign out_valid_o = valid_q[7];
  assign out_beat_o.first = beat_q[7].first;
  assign out_beat_o.last = beat_q[7].last;
  assign out_beat_o.job_sel = beat_q[7].job_sel;
  assign out_beat_o.inverse = beat_q[7].inverse;
  assign out_beat_o.value = beat_q[7].value;
  assign out_beat_o.lane = lane_q[7];
  assign out_phase_o.start = phase_start_s8_q;
  assign out_phase_o.step = step_s8_q;
  assign out_phase_o.wrap_step = wrap_step_s8_q;

endmodule
