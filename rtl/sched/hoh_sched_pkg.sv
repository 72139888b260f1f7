// a unit uses part of the package, and its functions read a few fields of whole descriptors
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off UNUSEDSIGNAL */
package hoh_sched_pkg;

  import hoh_pkg::*;

  localparam int unsigned FFT_SRC_LATENCY = 16;
  localparam int unsigned ROT_LATENCY = 7;

  // stride order of the 1536-point size: STRIDE sequences of STRIDE_BEATS beats, one after
  // the other, beat b of sequence r holding offsets r + 2 STRIDE b and r + 2 STRIDE b + STRIDE
  localparam int unsigned STRIDE = 3;
  localparam int unsigned STRIDE_BEATS = 256;
  localparam int unsigned STRIDE_BEAT_W = $clog2(STRIDE_BEATS);
  localparam int unsigned CAPTURE_GUARD = 64;
  localparam int unsigned CONFIRM_PLACES = 32;
  localparam int unsigned NUM_PAIRS = NUM_GRIDS / 2;
  localparam int unsigned SPAN_W = 14;
  localparam int unsigned BUSY_W = 14;
  localparam int unsigned FFT_LATENCY_MAX = 2_304;
  localparam int unsigned START_SAMPLES = 4;
  localparam int unsigned RECORD_TAIL = 2 * (FFT_SRC_LATENCY + FFT_LATENCY_MAX) + 512;

  typedef enum logic [1:0] {
    READ_LINEAR  = 2'd0,
    READ_STRIDE3 = 2'd1,
    READ_CP      = 2'd2
  } hoh_read_mode_e;

  // rotator parameter sets of one cell
  typedef struct packed {
    logic [PHASE_W-1:0] freq_old;
    logic [PHASE_W-1:0] offset_old;
    logic [PHASE_W-1:0] freq_new;
    logic [PHASE_W-1:0] offset_new;
    logic [INDEX_W-1:0] effective_index;
    logic [PARAM_SET_W-1:0] set_old;
    logic [PARAM_SET_W-1:0] set_new;
  } hoh_rot_params_t;

  // owner of a staging grid or pdp buffer
  typedef struct packed {
    logic [CARRIER_W-1:0] carrier;
    logic [ENTRY_W-1:0]   entry;
    logic [GEN_W-1:0]     gen;
    logic [SLOT_W-1:0]    slot;
    logic                 antenna;
  } hoh_owner_t;

  typedef struct packed {
    hoh_job_type_e        job_type;
    logic [CARRIER_W-1:0] carrier;
    logic                 antenna;
    logic [ENTRY_W-1:0]   entry;
    logic [GEN_W-1:0]     gen;
    logic [SLOT_W-1:0]    slot;
    logic [SYMBOL_W-1:0]  symbol;
    logic                 grid_valid;
    logic [GRID_W-1:0]    grid;
  } hoh_drop_t;

  function automatic logic [SPAN_W-1:0] sched_points(hoh_bw_e bw);
    case (bw)
      BW_1M4:  return SPAN_W'(128);
      BW_3M:   return SPAN_W'(256);
      BW_5M:   return SPAN_W'(512);
      BW_10M:  return SPAN_W'(1024);
      BW_15M:  return SPAN_W'(1536);
      default: return SPAN_W'(2048);
    endcase
  endfunction

  function automatic logic [SPAN_W-1:0] sched_cp_first(hoh_bw_e bw);
    case (bw)
      BW_1M4:  return SPAN_W'(10);
      BW_3M:   return SPAN_W'(20);
      BW_5M:   return SPAN_W'(40);
      BW_10M:  return SPAN_W'(80);
      BW_15M:  return SPAN_W'(120);
      default: return SPAN_W'(160);
    endcase
  endfunction

  function automatic logic [SPAN_W-1:0] sched_cp_other(hoh_bw_e bw);
    case (bw)
      BW_1M4:  return SPAN_W'(9);
      BW_3M:   return SPAN_W'(18);
      BW_5M:   return SPAN_W'(36);
      BW_10M:  return SPAN_W'(72);
      BW_15M:  return SPAN_W'(108);
      default: return SPAN_W'(144);
    endcase
  endfunction

  function automatic logic [SPAN_W-1:0] sched_cp_extended(hoh_bw_e bw);
    case (bw)
      BW_1M4:  return SPAN_W'(32);
      BW_3M:   return SPAN_W'(64);
      BW_5M:   return SPAN_W'(128);
      BW_10M:  return SPAN_W'(256);
      BW_15M:  return SPAN_W'(384);
      default: return SPAN_W'(512);
    endcase
  endfunction

  // whole cycles per sample, rounded down so the overwrite limit is never late
  function automatic logic [7:0] sched_cycles_per_sample(hoh_bw_e bw);
    case (bw)
      BW_1M4:  return 8'd176;
      BW_3M:   return 8'd88;
      BW_5M:   return 8'd44;
      BW_10M:  return 8'd22;
      BW_15M:  return 8'd14;
      default: return 8'd11;
    endcase
  endfunction

  // start budget of a window job from the cycle it is queued, so that its result and the
  // slot's cir jobs still meet the record release
  function automatic logic [CYCLE_W-1:0] sched_record_budget(hoh_bw_e bw);
    return bw_record_latency(bw) - RECORD_TAIL - CYCLE_W'(sched_points(bw) >> 1) -
        bw_cir_points(bw);
  endfunction

  function automatic logic [SPAN_W-1:0] size_points(hoh_fft_size_e size);
    case (size)
      FFT_128:  return SPAN_W'(128);
      FFT_256:  return SPAN_W'(256);
      FFT_512:  return SPAN_W'(512);
      FFT_1024: return SPAN_W'(1024);
      FFT_1536: return SPAN_W'(1536);
      default:  return SPAN_W'(2048);
    endcase
  endfunction

  // correlator pairs of a cp job: every timing candidate of one extended-prefix symbol
  function automatic logic [SPAN_W-1:0] cp_pairs(hoh_fft_size_e size);
    return size_points(size) + (size_points(size) >> 1);
  endfunction

  // capture samples a job reads, counted from its start index
  function automatic logic [SPAN_W-1:0] job_span(hoh_job_type_e job_type, hoh_fft_size_e size);
    if (job_type == JOB_CP) return cp_pairs(size) + size_points(size);
    return size_points(size);
  endfunction

  // cycles an executor is held by a job
  function automatic logic [BUSY_W-1:0] job_busy(hoh_job_type_e job_type, hoh_fft_size_e size);
    if (job_type == JOB_CP) return BUSY_W'({cp_pairs(size), 1'b0});
    return size_points(size) >> 1;
  endfunction

  function automatic logic is_capture_job(hoh_job_type_e job_type);
    return job_type inside {JOB_TRACK, JOB_DATA, JOB_SSS, JOB_PSS, JOB_CP};
  endfunction

  // replicas belong to no cell, so no soft reset or generation of a cell removes them
  function automatic logic is_cell_job(hoh_job_type_e job_type);
    return job_type != JOB_REPLICA;
  endfunction

  function automatic logic is_confirm_job(hoh_job_type_e job_type);
    return job_type inside {JOB_SSS, JOB_PSS, JOB_CP};
  endfunction

  // forward jobs of the last reference symbol of a slot fill cir grids
  function automatic logic is_grid_job(hoh_job_type_e job_type, logic extended_cp,
                                       logic [SYMBOL_W-1:0] symbol);
    return (job_type inside {JOB_TRACK, JOB_DATA}) &&
        (symbol == (extended_cp ? SYMBOL_W'(3) : SYMBOL_W'(4)));
  endfunction

  // identity modulo 6, from its residue modulo 3 (the sum of its base-4 digits) and its parity
  function automatic logic [PILOT_SHIFT_W-1:0] pilot_shift_of(logic [CELL_ID_W-1:0] cell_id);
    logic [3:0] digits;
    logic [2:0] folded;
    logic [1:0] third;
    digits = 4'(cell_id[1:0]) + 4'(cell_id[3:2]) + 4'(cell_id[5:4]) + 4'(cell_id[7:6]) +
        4'(cell_id[8]);
    folded = 3'(digits[1:0]) + 3'(digits[3:2]);
    if (folded >= 3'd6) third = 2'(folded - 3'd6);
    else if (folded >= 3'd3) third = 2'(folded - 3'd3);
    else third = folded[1:0];
    return PILOT_SHIFT_W'(third) + ((cell_id[0] ^ third[0]) ? PILOT_SHIFT_W'(3) : '0);
  endfunction

  function automatic hoh_owner_t job_owner(hoh_job_t job);
    hoh_owner_t owner;
    owner.carrier = job.carrier;
    owner.entry   = job.entry;
    owner.gen     = job.gen;
    owner.slot    = job.slot;
    owner.antenna = job.antenna;
    return owner;
  endfunction

  function automatic logic same_slot_owner(hoh_owner_t a, hoh_owner_t b);
    return a.carrier == b.carrier && a.entry == b.entry && a.gen == b.gen && a.slot == b.slot;
  endfunction

endpackage
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNUSEDPARAM */
