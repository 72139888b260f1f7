// A lint pass over another top sees constants of this package unused.
// verilator lint_off UNUSEDPARAM
package hoh_cp_pkg;

  import hoh_pkg::*;

  localparam int unsigned PAIR_W = 12;
  localparam int unsigned TERM_W = 25;
  localparam int unsigned SUM_W = 30;
  localparam int unsigned ACC_W = 32;
  localparam int unsigned RHO_W = 16;
  localparam int unsigned CANDIDATES_MAX = 512;
  localparam int unsigned OFFSET_W = 14;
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
    logic [PAIR_W-1:0] normal_base;
    logic [PAIR_W-1:0] fdd_base;
    logic [PAIR_W-1:0] extended_base;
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

  // positions evaluated per prefix, N/4 around the expected one
  function automatic logic [PAIR_W-1:0] cp_range(hoh_bw_e bw);
    return cp_points(bw) >> 2;
  endfunction

  // a count of N/128 steps in samples, the search sample spacing
  function automatic logic [OFFSET_W-1:0] cp_steps(hoh_bw_e bw, logic [8:0] steps);
    case (bw)
      BW_1M4:  return OFFSET_W'(steps);
      BW_3M:   return OFFSET_W'(steps) << 1;
      BW_5M:   return OFFSET_W'(steps) << 2;
      BW_10M:  return OFFSET_W'(steps) << 3;
      BW_15M:  return (OFFSET_W'(steps) << 3) + (OFFSET_W'(steps) << 2);
      default: return OFFSET_W'(steps) << 4;
    endcase
  endfunction

  // The cell control places job j of K at p - (4 + K - j) S - 5N/16 (S = N + 9N/128), so the
  // normal-prefix symbol starts 40 steps into the window and the extended-prefix symbol, i = 4 +
  // K - j symbols before the pss, 40 - 23 i steps in. The first evaluated position of a prefix
  // lies 16 steps and one prefix length before that.
  localparam logic [8:0] NORMAL_BASE_STEPS = 9'd15;
  localparam logic [8:0] FFT_START_STEPS = 9'd24;
  localparam logic [8:0] EXTENDED_DRIFT_STEPS = 9'd23;

  // (-8 - 23 i) mod 160 steps, the first extended position of the window of symbol i
  function automatic logic [8:0] cp_extended_base_steps(logic [4:0] symbols_before);
    case (symbols_before)
      5'd0: return 9'd152;
      5'd1: return 9'd129;
      5'd2: return 9'd106;
      5'd3: return 9'd83;
      5'd4: return 9'd60;
      5'd5: return 9'd37;
      5'd6: return 9'd14;
      5'd7: return 9'd151;
      5'd8: return 9'd128;
      5'd9: return 9'd105;
      5'd10: return 9'd82;
      5'd11: return 9'd59;
      5'd12: return 9'd36;
      5'd13: return 9'd13;
      5'd14: return 9'd150;
      5'd15: return 9'd127;
      5'd16: return 9'd104;
      5'd17: return 9'd81;
      5'd18: return 9'd58;
      default: return 9'd35;
    endcase
  endfunction

  // A normal-prefix slot's symbol 0 is one step longer, so a symbol beyond a slot start, seen from
  // the last job (i = 5), starts early in its window by one step per slot start passed. The pss is
  // symbol 2 of slot 2 for TDD and symbol 6 of slot 0 for FDD.
  function automatic logic [8:0] cp_normal_base_steps(logic [4:0] symbols_before, logic fdd);
    logic [1:0] early;
    if (fdd) early = 2'(symbols_before >= 5'd7) + 2'(symbols_before >= 5'd14);
    else early = 2'(symbols_before >= 5'd10) + 2'(symbols_before >= 5'd17);
    return NORMAL_BASE_STEPS - 9'(early);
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
