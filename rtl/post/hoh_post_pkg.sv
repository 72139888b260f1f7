// A lint pass over another top sees constants of this package unused.
// verilator lint_off UNUSEDPARAM
package hoh_post_pkg;

  import hoh_pkg::*;

  localparam int unsigned POINTS_W = 12;
  localparam int unsigned HALF_BAND_W = 10;
  localparam int unsigned DIGIT_SUM_W = 6;

  // 2^40 / 1536 rounded, the phase of one sample step at 1536 points with 8 extra bits
  localparam logic [29:0] STEP_1536 = 30'd715_827_883;
  localparam logic [14:0] STEP_1536_LO = STEP_1536[14:0];
  localparam logic [14:0] STEP_1536_HI = STEP_1536[29:15];

  // 2^32 / 3 and 2^33 / 3 rounded, the phase of 512 and 1024 samples at 1536 points
  localparam logic [PHASE_W-1:0] THIRD_TURN = 32'd1_431_655_765;
  localparam logic [PHASE_W-1:0] TWO_THIRD_TURN = 32'd2_863_311_531;

  // element fields of one lane, and a beat as it leaves the setup pipeline
  typedef struct packed {
    logic                     valid;
    hoh_elem_kind_e           kind;
    logic                     port;
    logic signed [SUBC_W-1:0] k;
    logic                     wrap;
  } post_lane_t;

  typedef struct packed {
    logic             first;
    logic             last;
    logic             job_sel;
    logic             inverse;
    hoh_cplx_t [1:0]  value;
    post_lane_t [1:0] lane;
  } post_beat_t;

  // phase of bin 0, ramp step and the step back at the subcarrier wrap
  typedef struct packed {
    logic [PHASE_W-1:0] start;
    logic [PHASE_W-1:0] step;
    logic [PHASE_W-1:0] wrap_step;
  } post_phase_t;

  // six times the resource blocks, the highest in-band subcarrier
  function automatic logic [HALF_BAND_W-1:0] post_half_band(hoh_fft_size_e size);
    case (size)
      FFT_128:  return HALF_BAND_W'(36);
      FFT_256:  return HALF_BAND_W'(90);
      FFT_512:  return HALF_BAND_W'(150);
      FFT_1024: return HALF_BAND_W'(300);
      FFT_1536: return HALF_BAND_W'(450);
      default:  return HALF_BAND_W'(600);
    endcase
  endfunction

  // log2 of the power-of-2 part of the size
  function automatic logic [3:0] post_log2(hoh_fft_size_e size);
    case (size)
      FFT_128:  return 4'd7;
      FFT_256:  return 4'd8;
      FFT_512:  return 4'd9;
      FFT_1024: return 4'd10;
      FFT_1536: return 4'd9;
      default:  return 4'd11;
    endcase
  endfunction

  // sum of base-4 digits, which keeps the value modulo 3
  function automatic logic [DIGIT_SUM_W-1:0] digit_sum_48(logic [47:0] value);
    logic [DIGIT_SUM_W+1:0] sum;
    sum = '0;
    for (int i = 0; i < 24; i++) sum += (DIGIT_SUM_W + 2)'(value[2*i+:2]);
    return sum[DIGIT_SUM_W-1:0] + DIGIT_SUM_W'(sum[DIGIT_SUM_W+1:DIGIT_SUM_W]);
  endfunction

  function automatic logic [4:0] digit_sum_12(logic [11:0] value);
    logic [4:0] sum;
    sum = '0;
    for (int i = 0; i < 6; i++) sum += 5'(value[2*i+:2]);
    return sum;
  endfunction

  // remainder modulo 3 of a small digit sum
  function automatic logic [1:0] mod3_small(logic [DIGIT_SUM_W-1:0] value);
    logic [3:0] folded;
    logic [2:0] again;
    folded = 4'(value[1:0]) + 4'(value[3:2]) + 4'(value[5:4]);
    again  = 3'(folded[1:0]) + 3'(folded[3:2]);
    if (again >= 3'd6) return 2'(again - 3'd6);
    if (again >= 3'd3) return 2'(again - 3'd3);
    return again[1:0];
  endfunction

  // residue modulo 6 from the residue modulo 3 and the parity
  function automatic logic [2:0] mod6_join(logic [1:0] residue3, logic parity);
    return 3'(residue3) + ((parity ^ residue3[0]) ? 3'd3 : 3'd0);
  endfunction

  function automatic logic [2:0] mod6_add3(logic [2:0] value);
    return (value >= 3'd3) ? value - 3'd3 : value + 3'd3;
  endfunction

endpackage
// verilator lint_on UNUSEDPARAM
