package hoh_pkg;

  // clock and build limits
  localparam int unsigned CLK_HZ = 337_920_000;
  localparam int unsigned NUM_CARRIERS_MAX = 2;
  localparam int unsigned NUM_ANTENNAS = 2;
  localparam int unsigned NUM_STREAMS_MAX = 4;
  localparam int unsigned ENTRIES_PER_CARRIER_MAX = 8;
  localparam int unsigned NUM_CELLS_MAX = 16;

  // common widths
  localparam int unsigned SAMPLE_W = 16;
  localparam int unsigned INDEX_W = 48;
  // index wraps of a window start, modulo 3
  localparam int unsigned WRAPS_W = 2;
  localparam int unsigned FRAC_W = 8;
  localparam int unsigned CYCLE_W = 32;
  localparam int unsigned PHASE_W = 32;
  localparam int unsigned CARRIER_W = 1;
  localparam int unsigned STREAM_W = 2;
  localparam int unsigned ENTRY_W = 3;
  localparam int unsigned CELL_W = CARRIER_W + ENTRY_W;
  localparam int unsigned GEN_W = 4;
  localparam int unsigned CELL_ID_W = 9;
  // reference-signal shift v_shift, the cell identity modulo 6
  localparam int unsigned PILOT_SHIFT_W = 3;
  localparam int unsigned GROUP_ID_W = 8;
  localparam int unsigned SLOT_W = 5;
  localparam int unsigned SYMBOL_W = 4;
  localparam int unsigned SUBFRAME_W = 4;
  localparam int unsigned BIN_W = 11;
  localparam int unsigned SUBC_W = 12;
  localparam int unsigned EXP_W = 6;
  localparam int unsigned IFO_W = 6;
  localparam int unsigned GRID_W = 3;
  localparam int unsigned PDP_W = 2;
  localparam int unsigned DB_W = 16;
  localparam int unsigned FREQ_W = 32;
  localparam int unsigned METRIC_W = 24;
  localparam int unsigned CONF_W = 16;
  localparam int unsigned RECORD_W = 512;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXIL_ADDR_W = 20;
  localparam int unsigned AXIL_DATA_W = 32;

  // capture store
  localparam int unsigned CAPTURE_DEPTH = 8192;
  localparam int unsigned CAPTURE_ADDR_W = 13;
  localparam int unsigned CAPTURE_BANKS = 4;

  // search grid at 1.92 Msps
  localparam int unsigned SEARCH_HALF_FRAME = 9600;
  localparam int unsigned SEARCH_POS_W = 14;
  localparam int unsigned SEARCH_HYP_W = 4;
  localparam int unsigned PEAK_LIST_LEN = 16;

  // scheduler and downstream buffers
  localparam int unsigned QUEUE_DEPTH = 64;
  localparam int unsigned QUEUE_SLOT_W = 6;
  localparam int unsigned NUM_GRIDS = 8;
  localparam int unsigned NUM_PDP = 4;

  typedef enum logic [2:0] {
    BW_1M4 = 3'd0,
    BW_3M  = 3'd1,
    BW_5M  = 3'd2,
    BW_10M = 3'd3,
    BW_15M = 3'd4,
    BW_20M = 3'd5
  } hoh_bw_e;

  typedef enum logic [2:0] {
    FFT_128  = 3'd0,
    FFT_256  = 3'd1,
    FFT_512  = 3'd2,
    FFT_1024 = 3'd3,
    FFT_2048 = 3'd4,
    FFT_1536 = 3'd5
  } hoh_fft_size_e;

  typedef enum logic [2:0] {
    JOB_TRACK   = 3'd0,
    JOB_DATA    = 3'd1,
    JOB_SSS     = 3'd2,
    JOB_PSS     = 3'd3,
    JOB_CP      = 3'd4,
    JOB_CIR     = 3'd5,
    JOB_REPLICA = 3'd6
  } hoh_job_type_e;

  typedef enum logic [2:0] {
    CELL_FREE    = 3'd0,
    CELL_CONFIRM = 3'd1,
    CELL_PENDING = 3'd2,
    CELL_TRACK   = 3'd3,
    CELL_LOST    = 3'd4
  } hoh_cell_state_e;

  typedef enum logic [1:0] {
    LOCK_ACQUIRING = 2'd0,
    LOCK_LOCKED    = 2'd1,
    LOCK_HOLDOVER  = 2'd2,
    LOCK_LOST      = 2'd3
  } hoh_lock_e;

  typedef enum logic [2:0] {
    ELEM_PSS   = 3'd0,
    ELEM_SSS   = 3'd1,
    ELEM_PILOT = 3'd2,
    ELEM_DATA  = 3'd3,
    ELEM_TAP   = 3'd4
  } hoh_elem_kind_e;

  // sss window positions relative to the pss symbol
  typedef enum logic [1:0] {
    SSS_FDD_NORMAL   = 2'd0,
    SSS_FDD_EXTENDED = 2'd1,
    SSS_TDD_NORMAL   = 2'd2,
    SSS_TDD_EXTENDED = 2'd3
  } hoh_sss_pos_e;

  // samples and elements
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] im;
    logic signed [SAMPLE_W-1:0] re;
  } hoh_cplx_t;

  typedef struct packed {
    logic      invalid;
    hoh_cplx_t value;
  } hoh_capture_word_t;

  // loop parameter set number, per cell
  localparam int unsigned PARAM_SET_W = 4;

  // fft job descriptor, built by the scheduler's sources and held in the edf queue
  typedef struct packed {
    hoh_job_type_e          job_type;
    logic [CARRIER_W-1:0]   carrier;
    logic                   antenna;
    logic [ENTRY_W-1:0]     entry;
    logic [GEN_W-1:0]       gen;
    logic [SLOT_W-1:0]      slot;
    logic [SYMBOL_W-1:0]    symbol;
    logic [1:0]             position;
    logic [INDEX_W-1:0]     start_index;
    logic [WRAPS_W-1:0]     start_wraps;
    hoh_fft_size_e          size;
    logic                   inverse;
    logic                   extended_cp;
    logic [PILOT_SHIFT_W-1:0] pilot_shift;
    logic signed [IFO_W-1:0] ifo;
    logic [PHASE_W-1:0]     ramp_step;
    logic                   grid_valid;
    logic [GRID_W-1:0]      grid;
    logic                   pdp_valid;
    logic [PDP_W-1:0]       pdp;
    logic [PARAM_SET_W-1:0] param_set;
    logic [CYCLE_W-1:0]     ready_time;
    logic [CYCLE_W-1:0]     deadline;
  } hoh_job_t;

  // what travels with the data through the fft and post-fft
  typedef struct packed {
    hoh_job_type_e          job_type;
    logic [CARRIER_W-1:0]   carrier;
    logic                   antenna;
    logic [ENTRY_W-1:0]     entry;
    logic [GEN_W-1:0]       gen;
    logic [SLOT_W-1:0]      slot;
    logic [SYMBOL_W-1:0]    symbol;
    logic [1:0]             position;
    logic [INDEX_W-1:0]     start_index;
    logic [WRAPS_W-1:0]     start_wraps;
    hoh_fft_size_e          size;
    logic                   inverse;
    logic                   extended_cp;
    logic [PILOT_SHIFT_W-1:0] pilot_shift;
    logic signed [IFO_W-1:0] ifo;
    logic [PHASE_W-1:0]     ramp_step;
    logic                   grid_valid;
    logic [GRID_W-1:0]      grid;
    logic                   pdp_valid;
    logic [PDP_W-1:0]       pdp;
    logic [PARAM_SET_W-1:0] param_set;
    logic                   invalid;
  } hoh_tag_t;

  // two samples per cycle into the fft, contiguous within a job
  typedef struct packed {
    logic      first;
    logic      last;
    hoh_tag_t  tag;
    hoh_cplx_t sample1;
    hoh_cplx_t sample0;
  } hoh_fft_in_t;

  // two bins per cycle out of the fft in natural order, bins 2j and 2j+1
  typedef struct packed {
    logic                    first;
    logic                    last;
    hoh_tag_t                tag;
    logic signed [EXP_W-1:0] exponent;
    hoh_cplx_t               bin1;
    hoh_cplx_t               bin0;
  } hoh_fft_out_t;

  // cp job pairs from the window reader, early = r(i), late = r(i + N)
  typedef struct packed {
    logic      first;
    logic      last;
    hoh_tag_t  tag;
    hoh_cplx_t late;
    hoh_cplx_t early;
  } hoh_cp_pair_t;

  typedef struct packed {
    hoh_elem_kind_e             kind;
    logic                       port;
    logic signed [SUBC_W-1:0]   k;
    hoh_cplx_t                  value;
  } hoh_elem_t;

  // up to two extracted elements per cycle from the post-fft unit
  typedef struct packed {
    logic                    first;
    logic                    last;
    hoh_tag_t                tag;
    logic signed [EXP_W-1:0] exponent;
    logic [1:0]              lane_valid;
    hoh_elem_t               elem1;
    hoh_elem_t               elem0;
  } hoh_elem_beat_t;

  // search results
  typedef struct packed {
    logic [1:0]                 root;
    logic [SEARCH_POS_W-1:0]    position;
    logic signed [SEARCH_HYP_W-1:0] hypothesis;
    logic [METRIC_W-1:0]        metric;
    logic [INDEX_W-1:0]         index;
  } hoh_peak_t;

  // cp averages: normal prefix aligned to a TDD or an FDD cell's slot starts, extended prefix
  localparam int unsigned CP_HYPOTHESES = 3;
  typedef enum logic [1:0] {
    CP_NORMAL_TDD = 2'd0,
    CP_NORMAL_FDD = 2'd1,
    CP_EXTENDED   = 2'd2
  } hoh_cp_hyp_e;

  typedef struct packed {
    logic [CARRIER_W-1:0]   carrier;
    logic [ENTRY_W-1:0]     entry;
    logic [GEN_W-1:0]       gen;
    logic                   valid;
    logic                   extended_cp;
    logic [CP_HYPOTHESES-1:0][INDEX_W-1:0] timing;
    logic [CP_HYPOTHESES-1:0][15:0] residual;
    logic [METRIC_W-1:0]    metric;
  } hoh_cp_result_t;

  typedef struct packed {
    logic [CARRIER_W-1:0]   carrier;
    logic [ENTRY_W-1:0]     entry;
    logic [GEN_W-1:0]       gen;
    logic                   valid;
    logic [GROUP_ID_W-1:0]  group;
    logic                   half_frame;
    logic                   extended_cp;
    logic                   tdd;
    logic signed [IFO_W-1:0] ifo;
    logic [CONF_W-1:0]      confidence;
  } hoh_sss_result_t;

  // one channel-estimator measurement per cell and slot
  typedef struct packed {
    logic [CARRIER_W-1:0]   carrier;
    logic [ENTRY_W-1:0]     entry;
    logic [GEN_W-1:0]       gen;
    logic [SLOT_W-1:0]      slot;
    logic                   invalid;
    logic                   dropped;
    logic                   timing_valid;
    logic signed [15:0]     timing_error;
    logic                   freq_valid;
    logic signed [15:0]     freq_angle;
    logic [SYMBOL_W+7:0]    freq_span;
    logic signed [DB_W-1:0] rs_power;
    logic signed [DB_W-1:0] noise;
    logic signed [DB_W-1:0] sinr;
    logic [15:0]            delay_spread;
    logic [PARAM_SET_W-1:0] param_set;
  } hoh_meas_t;

  // loop update, effective from sample index m onward
  typedef struct packed {
    logic [CARRIER_W-1:0]   carrier;
    logic [ENTRY_W-1:0]     entry;
    logic [GEN_W-1:0]       gen;
    logic                   set_timing;
    logic                   set_freq;
    logic [INDEX_W-1:0]     frame_start;
    logic [FRAC_W-1:0]      frame_frac;
    logic [PHASE_W-1:0]     freq_word;
    logic [PHASE_W-1:0]     phase_offset;
    logic [INDEX_W-1:0]     effective_index;
    logic [PARAM_SET_W-1:0] param_set;
  } hoh_loop_cmd_t;

  // per-cell view the scheduler needs from the cell table
  typedef struct packed {
    hoh_cell_state_e        state;
    logic [GEN_W-1:0]       gen;
    logic [CELL_ID_W-1:0]   cell_id;
    logic                   serving;
    logic                   extended_cp;
    logic                   tdd;
    logic [9:0]             dl_subframe_mask;
    logic signed [IFO_W-1:0] ifo;
  } hoh_cell_cfg_t;

  // record words, word 0 at the lowest address
  typedef struct packed {
    logic [4:0]             reserved1;
    hoh_bw_e                bw;
    logic [7:0]             flags;
    logic [3:0]             reserved0;
    logic                   tdd;
    logic                   extended_cp;
    hoh_lock_e              lock;
    logic [2:0]             reserved_slot;
    logic [SLOT_W-1:0]      slot;
    logic [2:0]             reserved_cell;
    logic [ENTRY_W-1:0]     entry;
    logic [CARRIER_W-1:0]   carrier;
    logic [CELL_ID_W-1:0]   cell_id;
    logic [15:0]            seq_number;
  } hoh_rec_w0_t;

  typedef struct packed {
    logic [7:0]             reserved;
    logic [FRAC_W-1:0]      frame_frac;
    logic [INDEX_W-1:0]     frame_start;
  } hoh_rec_w1_t;

  typedef struct packed {
    logic [23:0]            reserved;
    logic [7:0]             pps_phase;
    logic [31:0]            pps_count;
  } hoh_rec_w2_t;

  typedef struct packed {
    logic [15:0]            reserved;
    logic signed [INDEX_W-1:0] pps_offset;
  } hoh_rec_w3_t;

  typedef struct packed {
    logic [PHASE_W-1:0]     freq_word;
    logic signed [FREQ_W-1:0] freq_offset;
  } hoh_rec_w4_t;

  typedef struct packed {
    logic [15:0]            delay_spread;
    logic signed [DB_W-1:0] sinr;
    logic signed [DB_W-1:0] noise;
    logic signed [DB_W-1:0] rs_power;
  } hoh_rec_w5_t;

  typedef struct packed {
    logic [31:0]            reserved;
    logic signed [15:0]     freq_error;
    logic signed [15:0]     timing_error;
  } hoh_rec_w6_t;

  typedef struct packed {
    logic [15:0]            reserved;
    logic [INDEX_W-1:0]     last_index;
  } hoh_rec_w7_t;

  typedef struct packed {
    hoh_rec_w7_t w7;
    hoh_rec_w6_t w6;
    hoh_rec_w5_t w5;
    hoh_rec_w4_t w4;
    hoh_rec_w3_t w3;
    hoh_rec_w2_t w2;
    hoh_rec_w1_t w1;
    hoh_rec_w0_t w0;
  } hoh_record_t;

  // record flag bits within w0.flags
  localparam int unsigned REC_FLAG_INVALID = 0;
  localparam int unsigned REC_FLAG_DEADLINE = 1;
  localparam int unsigned REC_FLAG_NO_MEAS = 2;
  localparam int unsigned REC_FLAG_TIMING_VALID = 3;
  localparam int unsigned REC_FLAG_FREQ_VALID = 4;
  localparam int unsigned REC_FLAG_PPS_VALID = 5;
  localparam int unsigned REC_FLAG_EARLIER_SET = 6;

  // bandwidth table
  function automatic int unsigned bw_fft_points(hoh_bw_e bw);
    case (bw)
      BW_1M4:  return 128;
      BW_3M:   return 256;
      BW_5M:   return 512;
      BW_10M:  return 1024;
      BW_15M:  return 1536;
      default: return 2048;
    endcase
  endfunction

  function automatic hoh_fft_size_e bw_fft_size(hoh_bw_e bw);
    case (bw)
      BW_1M4:  return FFT_128;
      BW_3M:   return FFT_256;
      BW_5M:   return FFT_512;
      BW_10M:  return FFT_1024;
      BW_15M:  return FFT_1536;
      default: return FFT_2048;
    endcase
  endfunction

  function automatic int unsigned bw_resource_blocks(hoh_bw_e bw);
    case (bw)
      BW_1M4:  return 6;
      BW_3M:   return 15;
      BW_5M:   return 25;
      BW_10M:  return 50;
      BW_15M:  return 75;
      default: return 100;
    endcase
  endfunction

  // nominal cycles per sample; 15 MHz alternates 15, 15, 14
  function automatic int unsigned bw_cycles_per_sample(hoh_bw_e bw);
    case (bw)
      BW_1M4:  return 176;
      BW_3M:   return 88;
      BW_5M:   return 44;
      BW_10M:  return 22;
      BW_15M:  return 15;
      default: return 11;
    endcase
  endfunction

  function automatic int unsigned bw_cp_first(hoh_bw_e bw);
    return bw_fft_points(bw) * 10 / 128;
  endfunction

  function automatic int unsigned bw_cp_other(hoh_bw_e bw);
    return bw_fft_points(bw) * 9 / 128;
  endfunction

  function automatic int unsigned bw_cp_extended(hoh_bw_e bw);
    return bw_fft_points(bw) / 4;
  endfunction

  function automatic int unsigned bw_slot_samples(hoh_bw_e bw);
    return bw_fft_points(bw) * 15 / 2;
  endfunction

  // last downlink subframe of a mask, subframe 9 for an empty mask
  function automatic logic [SUBFRAME_W-1:0] last_downlink_subframe(logic [9:0] mask);
    logic [SUBFRAME_W-1:0] last;
    last = SUBFRAME_W'(9);
    for (int subframe = 0; subframe < 10; subframe++) begin
      if (mask[subframe]) last = SUBFRAME_W'(subframe);
    end
    return last;
  endfunction

  function automatic int unsigned bw_cir_points(hoh_bw_e bw);
    case (bw)
      BW_10M:  return 256;
      BW_15M:  return 512;
      BW_20M:  return 512;
      default: return 128;
    endcase
  endfunction

  function automatic int unsigned bw_cir_step(hoh_bw_e bw);
    case (bw)
      BW_1M4:  return 1;
      BW_3M:   return 2;
      BW_15M:  return 3;
      default: return 4;
    endcase
  endfunction

  // record release delay after the nominal tick of the last sample used
  function automatic int unsigned bw_record_latency(hoh_bw_e bw);
    case (bw)
      BW_1M4:  return 54_272;
      BW_3M:   return 55_296;
      BW_5M:   return 57_856;
      BW_10M:  return 62_976;
      BW_15M:  return 74_240;
      default: return 82_432;
    endcase
  endfunction

  function automatic int unsigned fft_size_points(hoh_fft_size_e size);
    case (size)
      FFT_128:  return 128;
      FFT_256:  return 256;
      FFT_512:  return 512;
      FFT_1024: return 1024;
      FFT_1536: return 1536;
      default:  return 2048;
    endcase
  endfunction

  function automatic hoh_tag_t job_to_tag(hoh_job_t job, logic invalid);
    hoh_tag_t tag;
    tag.job_type    = job.job_type;
    tag.carrier     = job.carrier;
    tag.antenna     = job.antenna;
    tag.entry       = job.entry;
    tag.gen         = job.gen;
    tag.slot        = job.slot;
    tag.symbol      = job.symbol;
    tag.position    = job.position;
    tag.start_index = job.start_index;
    tag.start_wraps = job.start_wraps;
    tag.size        = job.size;
    tag.inverse     = job.inverse;
    tag.extended_cp = job.extended_cp;
    tag.pilot_shift = job.pilot_shift;
    tag.ifo         = job.ifo;
    tag.ramp_step   = job.ramp_step;
    tag.grid_valid  = job.grid_valid;
    tag.grid        = job.grid;
    tag.pdp_valid   = job.pdp_valid;
    tag.pdp         = job.pdp;
    tag.param_set   = job.param_set;
    tag.invalid     = invalid;
    return tag;
  endfunction

endpackage
