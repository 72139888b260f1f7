// A lint pass over another top sees constants of this package unused.
// verilator lint_off UNUSEDPARAM
package hoh_cp_pkg;

  import hoh_pkg::*;

  localparam int unsigned PAIR_W = 12;
  localparam int unsigned TERM_W = 25;
  localparam int unsigned SUM_W = 30;
  localparam int unsigned ACC_W = 32;
  localparam int unsigned RHO_W = 16;
  localparam int unsigned CANDIDATES_MAX = 2560;
  localparam int unsigned SYMBOLS_W = 4;

  // correlation and energy terms of one pair, or their sums
  typedef struct packed {
    logic signed [TERM_W-1:0] energy;
    logic signed [TERM_W-1:0] im;
    logic signed [TERM_W-1:0] re;
  } hoh_cp_term_t;

  typedef struct packed {
    logic signed [SUM_W-1:0] energy;
    logic signed [SUM_W-1:0] im;
    logic signed [SUM_W-1:0] re;
  } hoh_cp_sum_t;

  typedef struct packed {
    logic signed [ACC_W-1:0] energy;
    logic signed [ACC_W-1:0] im;
    logic signed [ACC_W-1:0] re;
  } hoh_cp_acc_t;

  // job state that travels with every pair
  typedef struct packed {
    logic              first;
    logic              last;
    logic              active;
    logic              context_id;
    logic              read_bank;
    logic              zero_read;
    logic              score;
    logic [PAIR_W-1:0] pair;
    hoh_bw_e           bw;
    logic [RHO_W-1:0]  rho;
  } hoh_cp_side_t;

  function automatic logic [PAIR_W-1:0] cp_points(hoh_bw_e bw);
    case (bw)
      BW_1M4:  return PAIR_W'(128);
      BW_3M:   return PAIR_W'(256);
      BW_5M:   return PAIR_W'(512);
      BW_10M:  return PAIR_W'(1024);
      BW_15M:  return PAIR_W'(1536);
      default: return PAIR_W'(2048);
    endcase
  endfunction

  // prefix lengths, the normal one (9N/128) being that of symbols 1 to 6
  function automatic logic [PAIR_W-1:0] cp_normal_length(hoh_bw_e bw);
    return (cp_points(bw) >> 4) + (cp_points(bw) >> 7);
  endfunction

  function automatic logic [PAIR_W-1:0] cp_extended_length(hoh_bw_e bw);
    return cp_points(bw) >> 2;
  endfunction

  // candidate positions, one extended-prefix symbol period
  function automatic logic [PAIR_W-1:0] cp_candidates(hoh_bw_e bw);
    return cp_points(bw) + (cp_points(bw) >> 2);
  endfunction

  // right shift of each pair's terms, so that a sum over the extended prefix stays below 2^27
  function automatic logic [3:0] cp_term_shift(hoh_bw_e bw);
    case (bw)
      BW_1M4:  return 4'd9;
      BW_3M:   return 4'd10;
      BW_5M:   return 4'd11;
      BW_10M:  return 4'd12;
      default: return 4'd13;
    endcase
  endfunction

endpackage
// verilator lint_on UNUSEDPARAM
