package hoh_confirm_pkg;

  import hoh_pkg::*;

  // phases of an entry in CONFIRM
  typedef enum logic [3:0] {
    PH_IDLE,
    PH_PLAN_CP,
    PH_ROT_CP,
    PH_CP_JOBS,
    PH_CP_WAIT,
    PH_PLAN_FD,
    PH_ROT_FD,
    PH_FD_JOBS,
    PH_SSS_WAIT,
    PH_REPORT,
    PH_REPORT_WAIT
  } hoh_confirm_phase_e;

  // signed sample offsets of the confirmation windows
  localparam int unsigned OFFSET_W = 24;

  function automatic logic signed [OFFSET_W-1:0] points_of(hoh_bw_e bw);
    return OFFSET_W'(bw_fft_points(bw));
  endfunction

  function automatic logic signed [OFFSET_W-1:0] half_frame(hoh_bw_e bw);
    return OFFSET_W'(75 * bw_fft_points(bw));
  endfunction

  // normal symbol spacing, prefix of symbols 1 to 6 plus the useful part
  function automatic logic signed [OFFSET_W-1:0] spacing(hoh_bw_e bw);
    return OFFSET_W'(bw_fft_points(bw) + bw_cp_other(bw));
  endfunction

  // sss window start before the pss window, earliest position first
  function automatic logic signed [OFFSET_W-1:0] sss_before(hoh_bw_e bw, logic [1:0] position);
    int unsigned points;
    points = bw_fft_points(bw);
    case (position)
      2'd0: return OFFSET_W'(points * 15 / 4);
      2'd1: return OFFSET_W'(points * 412 / 128);
      2'd2: return OFFSET_W'(points * 5 / 4);
      default: return OFFSET_W'(points * 137 / 128);
    endcase
  endfunction

  function automatic hoh_sss_pos_e sss_kind(logic [1:0] position);
    case (position)
      2'd0: return SSS_TDD_EXTENDED;
      2'd1: return SSS_TDD_NORMAL;
      2'd2: return SSS_FDD_EXTENDED;
      default: return SSS_FDD_NORMAL;
    endcase
  endfunction

  function automatic logic position_allowed(logic [1:0] position, logic [1:0] duplex_hint,
                                            logic [1:0] prefix_hint);
    logic tdd;
    logic extended;
    tdd = !position[1];
    extended = position == 2'd0 || position == 2'd2;
    return !(duplex_hint == 2'd1 && tdd) && !(duplex_hint == 2'd2 && !tdd) &&
        !(prefix_hint == 2'd1 && extended) && !(prefix_hint == 2'd2 && !extended);
  endfunction

  // offset of a cp hypothesis' pss estimate from the timing of that average: five symbols of its
  // prefix, and for a TDD cell with normal prefix the longer prefix of slot 2's symbol 0 on the way
  localparam int unsigned SHIFT_W = 12;

  function automatic logic [SHIFT_W-1:0] pss_tail(hoh_bw_e bw, hoh_cp_hyp_e hypothesis);
    int unsigned points;
    points = bw_fft_points(bw);
    case (hypothesis)
      CP_EXTENDED: return SHIFT_W'(5 * (points / 4));
      CP_NORMAL_FDD: return SHIFT_W'(5 * (points * 9 / 128));
      default: return SHIFT_W'(5 * (points * 9 / 128) + points / 128);
    endcase
  endfunction

  function automatic hoh_cp_hyp_e cp_hypothesis(logic tdd, logic extended_cp);
    if (extended_cp) return CP_EXTENDED;
    return tdd ? CP_NORMAL_TDD : CP_NORMAL_FDD;
  endfunction

  // pss start within the radio frame
  function automatic logic signed [OFFSET_W-1:0] pss_in_frame(hoh_bw_e bw, logic tdd,
                                                              logic extended_cp);
    int unsigned points;
    points = bw_fft_points(bw);
    if (!tdd) return OFFSET_W'(points * 13 / 2);
    if (extended_cp) return OFFSET_W'(points * 71 / 4);
    return OFFSET_W'(points * 2204 / 128);
  endfunction

endpackage
