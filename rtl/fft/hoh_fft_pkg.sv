package hoh_fft_pkg;

  // internal word: 17 integer bits keep a full-scale input without overflow
  localparam int unsigned DATA_FRAC = 4;
  localparam int unsigned DATA_W = 17 + DATA_FRAC;

  // pipeline geometry
  localparam int unsigned LOG_POINTS_MAX = 11;
  localparam int unsigned LANE_STAGES = LOG_POINTS_MAX - 1;
  localparam int unsigned BEAT_W = LOG_POINTS_MAX - 1;
  localparam int unsigned LOG_POINTS_W = 4;
  localparam int unsigned PART_W = 2;

  // multiplier, twiddle and radix-3 latencies
  localparam int unsigned CMUL_LATENCY = 3;
  localparam int unsigned TWIDDLE_LATENCY = 3;
  localparam int unsigned RADIX3_LATENCY = TWIDDLE_LATENCY + CMUL_LATENCY + 1;

  // A job is read out of the reorder buffer exactly READ_DELAY cycles after its first beat was
  // written. The longest job writes for 1024 cycles and its block exponent settles three cycles
  // after that.
  localparam int unsigned READ_DELAY = 1032;
  localparam int unsigned REORDER_LATENCY = 1 + READ_DELAY + 2 + RADIX3_LATENCY + 2;

  typedef struct packed {
    logic signed [DATA_W-1:0] im;
    logic signed [DATA_W-1:0] re;
  } fft_cplx_t;

  // per-beat control carried beside the data
  typedef struct packed {
    logic                    valid;
    logic                    first;
    logic                    split;
    logic [PART_W-1:0]       part;
    logic                    inverse;
    logic [LOG_POINTS_W-1:0] log_points;
  } fft_ctrl_t;

  localparam int unsigned CTRL_W = $bits(fft_ctrl_t);

  function automatic logic [BEAT_W-1:0] reverse_beat(logic [BEAT_W-1:0] value);
    logic [BEAT_W-1:0] reversed;
    for (int i = 0; i < BEAT_W; i++) begin
      reversed[i] = value[BEAT_W-1-i];
    end
    return reversed;
  endfunction

endpackage
