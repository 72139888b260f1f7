// A lint pass over another top sees constants of this package unused.
// verilator lint_off UNUSEDPARAM
package hoh_track_pkg;

  import hoh_pkg::*;

  // loop state formats
  localparam int unsigned TIMING_FRAC_W = 24;
  localparam int unsigned TIMING_W = INDEX_W + TIMING_FRAC_W;
  localparam int unsigned CHUNK_W = 24;
  localparam int unsigned RATE_W = 32;
  localparam int unsigned OFFSET_W = 40;
  localparam int unsigned OFFSET_FRAC_W = 32;
  localparam int unsigned ERROR_W = 16;
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned RUN_W = 8;
  localparam int unsigned SETTLED_W = 20;
  localparam int unsigned SETTLE_SHIFT = 3;
  localparam int unsigned SPAN_W = SYMBOL_W + 8;
  localparam int unsigned POINTS_W = 12;
  localparam int unsigned SLOT_SAMPLES_W = 14;
  localparam int unsigned FRAME_SAMPLES_W = 19;
  localparam int unsigned DIV_NUM_W = OFFSET_W;
  localparam int unsigned DIV_QUO_W = OFFSET_W + 1;
  localparam int unsigned MUL_W = 17;
  localparam int unsigned DUE_W = 32;

  // per-cell loop state, one register-file word
  typedef struct packed {
    logic [TIMING_W-1:0]         timing;
    logic signed [RATE_W-1:0]    timing_rate;
    logic signed [OFFSET_W-1:0]  freq;
    logic signed [RATE_W-1:0]    freq_rate;
    logic [PHASE_W-1:0]          freq_word;
    logic [PHASE_W-1:0]          phase_offset;
    logic signed [IFO_W-1:0]     ifo;
    hoh_lock_e                   lock;
    logic [RUN_W-1:0]            good_run;
    logic [RUN_W-1:0]            fail_run;
    logic signed [SETTLED_W-1:0] settled_timing;
    logic signed [SETTLED_W-1:0] settled_freq;
    logic                        timing_seen;
    logic                        freq_seen;
    logic [SLOT_W-1:0]           last_slot;
    logic                        stepped;
    logic [PARAM_SET_W-1:0]      param_set;
    logic signed [ERROR_W-1:0]   timing_step;
    logic signed [ERROR_W-1:0]   freq_step;
  } hoh_track_state_t;

  function automatic logic [POINTS_W-1:0] track_points(hoh_bw_e bw);
    return POINTS_W'(bw_fft_points(bw));
  endfunction

  function automatic logic [SLOT_SAMPLES_W-1:0] track_slot_samples(hoh_bw_e bw);
    return SLOT_SAMPLES_W'(bw_slot_samples(bw));
  endfunction

  function automatic logic [FRAME_SAMPLES_W-1:0] track_frame_samples(hoh_bw_e bw);
    return FRAME_SAMPLES_W'(20 * bw_slot_samples(bw));
  endfunction

  // A slot without forward jobs is stepped three quarters into the slot. That lies after the end
  // of its last reference window with either prefix, so the record schedule has taken the slot,
  // and before the record of the slot is released at every bandwidth.
  function automatic logic [DUE_W-1:0] coast_lead(hoh_bw_e bw);
    case (bw)
      BW_1M4:  return 720;
      BW_3M:   return 1440;
      BW_5M:   return 2880;
      BW_10M:  return 5760;
      BW_15M:  return 8640;
      default: return 11520;
    endcase
  endfunction

endpackage
