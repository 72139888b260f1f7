package hoh_chan_pkg;

  import hoh_pkg::*;
  import hoh_sched_pkg::FFT_SRC_LATENCY;

  localparam int unsigned PILOTS_MAX = 2 * 100;
  localparam int unsigned PILOT_W = 8;
  localparam int unsigned PILOT_TABLE_WORDS = 1000;
  localparam int unsigned PILOT_ADDR_W = 10;
  localparam int unsigned CIR_MAX = 512;
  localparam int unsigned TAP_W = 9;
  localparam int unsigned BANK_ADDR_W = TAP_W - 1;
  localparam int unsigned PDP_WORD_W = 32;
  localparam int unsigned ACC_W = 32;
  localparam int unsigned SPAN_UNITS_W = SYMBOL_W + 8;
  localparam int unsigned STAMP_W = 24;
  localparam int unsigned PRODUCT_SHIFT = 10;
  localparam int unsigned FFT_LATENCY_BOUND = 2_304;
  localparam int unsigned MEAS_LATENCY_BOUND = 1_024;
  localparam int unsigned SNAP_TAPS = 64;
  localparam int unsigned SNAP_LEAD = 8;
  localparam int unsigned SNAP_WORDS = 136;

  // exponents inside the estimator are wider than the fft's
  localparam int unsigned XEXP_W = 8;

  typedef logic signed [XEXP_W-1:0] hoh_xexp_t;

  // one pilot after the ls multiply, in arrival order
  typedef struct packed {
    logic                     port;
    logic [PILOT_W-1:0]       m;
    logic [2:0]               offset;
    logic signed [SUBC_W-1:0] k;
    hoh_cplx_t                value;
  } hoh_chan_pilot_t;

  // job ctx that rides with its pilots
  typedef struct packed {
    logic [CARRIER_W-1:0]   carrier;
    hoh_bw_e                bw;
    logic                   antenna;
    logic [ENTRY_W-1:0]     entry;
    logic [GEN_W-1:0]       gen;
    logic [SLOT_W-1:0]      slot;
    logic                   second;
    logic                   extended_cp;
    logic [INDEX_W-1:0]     start_index;
    logic [PARAM_SET_W-1:0] param_set;
    logic                   invalid;
    logic                   grid_valid;
    logic [GRID_W-1:0]      grid;
    logic                   pdp_valid;
    logic [PDP_W-1:0]       pdp;
    hoh_xexp_t              exponent;
  } hoh_chan_job_t;

  // ls stream beat: job boundary markers and at most one pilot
  typedef struct packed {
    logic            first;
    logic            last;
    logic            pilot_valid;
    hoh_chan_job_t   job;
    hoh_chan_pilot_t pilot;
  } hoh_chan_ls_t;

  // pilot with its previous-symbol neighbours, aligned to one exponent
  typedef struct packed {
    logic                     marker;
    logic [CARRIER_W-1:0]     carrier;
    hoh_bw_e                  bw;
    logic [GRID_W-1:0]        grid;
    logic                     lower_valid;
    logic                     upper_valid;
    logic                     lowest;
    logic                     highest;
    logic signed [SUBC_W-1:0] k;
    hoh_cplx_t                current;
    hoh_cplx_t                lower;
    hoh_cplx_t                upper;
  } hoh_chan_item_t;

  // what the store hands on when a forward job has been processed
  typedef struct packed {
    hoh_chan_job_t           job;
    logic                    stale;
    logic                    paired;
    logic                    built;
    logic signed [ACC_W-1:0] fll_re;
    logic signed [ACC_W-1:0] fll_im;
    hoh_xexp_t               fll_exponent;
    logic [SPAN_UNITS_W-1:0] span;
    logic [ACC_W-1:0]        power;
    logic [ACC_W-1:0]        difference;
    hoh_xexp_t               difference_exponent;
    hoh_xexp_t               power_exponent;
    hoh_xexp_t               grid_exponent;
  } hoh_chan_summary_t;

  // one inverse transform finished or given up
  typedef struct packed {
    logic [CARRIER_W-1:0] carrier;
    logic [ENTRY_W-1:0]   entry;
    logic [GEN_W-1:0]     gen;
    logic [SLOT_W-1:0]    slot;
    logic                 bad;
    logic                 dropped;
  } hoh_chan_cir_done_t;

  // a finished cell_index and slot, handed to the measurement stage
  typedef struct packed {
    logic [CARRIER_W-1:0]    carrier;
    hoh_bw_e                 bw;
    logic [ENTRY_W-1:0]      entry;
    logic [GEN_W-1:0]        gen;
    logic [SLOT_W-1:0]       slot;
    logic                    discard;
    logic                    measured;
    logic [PARAM_SET_W-1:0]  param_set;
    logic                    invalid;
    logic                    dropped;
    logic                    pdp_valid;
    logic [PDP_W-1:0]        pdp;
    logic                    freq_valid;
    logic signed [ACC_W-1:0] fll_re;
    logic signed [ACC_W-1:0] fll_im;
    logic [SPAN_UNITS_W-1:0] span;
    logic [ACC_W-1:0]        power;
    hoh_xexp_t               power_exponent;
    logic [ACC_W-1:0]        difference;
    hoh_xexp_t               difference_exponent;
  } hoh_chan_slot_t;

  typedef struct packed {
    logic [7:0] peak_fraction;
    logic [7:0] noise_multiple;
    logic [7:0] spread_multiple;
  } hoh_chan_thresholds_t;

  function automatic logic [PILOT_W-1:0] chan_pilots(hoh_bw_e bw);
    return PILOT_W'(2 * bw_resource_blocks(bw));
  endfunction

  // bandwidth of a forward window from its transform size
  function automatic hoh_bw_e chan_size_bw(hoh_fft_size_e size);
    case (size)
      FFT_128:  return BW_1M4;
      FFT_256:  return BW_3M;
      FFT_512:  return BW_5M;
      FFT_1024: return BW_10M;
      FFT_1536: return BW_15M;
      default:  return BW_20M;
    endcase
  endfunction

  function automatic logic [SUBC_W-1:0] chan_half_band(hoh_bw_e bw);
    return SUBC_W'(6 * bw_resource_blocks(bw));
  endfunction

  function automatic logic [3:0] chan_log_points(hoh_fft_size_e size);
    case (size)
      FFT_128: return 4'd7;
      FFT_256: return 4'd8;
      default: return 4'd9;
    endcase
  endfunction

  function automatic hoh_fft_size_e chan_cir_size(hoh_bw_e bw);
    case (bw_cir_points(
        bw
    ))
      128: return FFT_128;
      256: return FFT_256;
      default: return FFT_512;
    endcase
  endfunction

  // cycles per sample in 1/256 cycle
  function automatic logic [15:0] chan_cycles_fixed(hoh_bw_e bw);
    case (bw)
      BW_1M4:  return 16'd45056;
      BW_3M:   return 16'd22528;
      BW_5M:   return 16'd11264;
      BW_10M:  return 16'd5632;
      BW_15M:  return 16'd3755;
      default: return 16'd2816;
    endcase
  endfunction

  // scheduling budget from the record release back to the latest cir start
  function automatic logic [CYCLE_W-1:0] chan_cir_budget(hoh_bw_e bw);
    return bw_record_latency(bw) - (FFT_SRC_LATENCY + FFT_LATENCY_BOUND + MEAS_LATENCY_BOUND) -
        bw_cir_points(bw) / 2;
  endfunction

  function automatic logic is_reference_symbol(logic extended_cp, logic [SYMBOL_W-1:0] symbol);
    return symbol == '0 || symbol == (extended_cp ? SYMBOL_W'(3) : SYMBOL_W'(4));
  endfunction

  // dB codes, -32,768 standing for zero, saturated to +-32,767
  function automatic logic signed [15:0] chan_db_less(logic signed [15:0] value,
                                                      logic signed [15:0] offset);
    logic signed [16:0] difference;
    if (value == -16'sd32768) return value;
    difference = 17'(value) - 17'(offset);
    if (difference < -17'sd32767) return -16'sd32767;
    if (difference > 17'sd32767) return 16'sd32767;
    return 16'(difference);
  endfunction

  function automatic logic signed [15:0] chan_db_add(logic signed [15:0] a, logic signed [15:0] b);
    logic signed [16:0] sum;
    sum = 17'(a) + 17'(b);
    if (sum < -17'sd32767) return -16'sd32767;
    if (sum > 17'sd32767) return 16'sd32767;
    return 16'(sum);
  endfunction

endpackage
