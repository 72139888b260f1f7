package hoh_ctrl_pkg;

  import hoh_pkg::*;

  localparam int unsigned IRQ_W = 12;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned RING_PTR_W = 16;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned RECORD_QUEUE_DEPTH = 32;
  localparam int unsigned RECORD_BEATS = 8;
  localparam int unsigned SNAP_BURSTS = 17;
  localparam int unsigned TIMEOUT_W = 8;
  localparam int unsigned LATENCY_W = 17;
  localparam int unsigned FRAME_W = 19;
  localparam int unsigned STAMPS = 4;

  // interrupt bits
  localparam int unsigned IRQ_RECORD = 0;
  localparam int unsigned IRQ_RING_FULL = 1;
  localparam int unsigned IRQ_DMA_ERROR = 2;
  localparam int unsigned IRQ_SNAPSHOT = 3;
  localparam int unsigned IRQ_CELL_PENDING = 4;
  localparam int unsigned IRQ_CELL_LOST = 5;
  localparam int unsigned IRQ_PENDING_TIMEOUT = 6;
  localparam int unsigned IRQ_DEADLINE_DROP = 7;
  localparam int unsigned IRQ_PPS0 = 8;
  localparam int unsigned IRQ_PPS1 = 9;
  localparam int unsigned IRQ_EQ_DROP = 10;
  localparam int unsigned IRQ_REPLICA_READY = 11;

  // shadowed carrier registers, index into the active copies
  localparam int unsigned SHADOW_SEARCH_CFG = 0;
  localparam int unsigned SHADOW_DETECT_THRESHOLD = 1;
  localparam int unsigned SHADOW_CONFIRM_CFG = 2;
  localparam int unsigned SHADOW_SSS_THRESHOLD = 3;
  localparam int unsigned SHADOW_BACKOFF = 4;
  localparam int unsigned SHADOW_DL_MASK = 5;
  localparam int unsigned SHADOW_DLL_ACQ = 6;
  localparam int unsigned SHADOW_DLL_TRK = 7;
  localparam int unsigned SHADOW_FLL_ACQ = 8;
  localparam int unsigned SHADOW_FLL_TRK = 9;
  localparam int unsigned SHADOW_LOCK_WINDOWS = 10;
  localparam int unsigned SHADOW_LOCK_ERRORS = 11;
  localparam int unsigned SHADOW_LOCK_SINR = 12;
  localparam int unsigned SHADOW_FIRSTPATH_CFG = 13;
  localparam int unsigned SHADOW_NOISE_CFG = 14;
  localparam int unsigned SHADOW_EQ_CTRL = 15;
  localparam int unsigned SHADOWS = 16;

  // cycles from the assembly start to the release cycle
  localparam int unsigned ASM_LEAD = 8;

  typedef enum logic [1:0] {
    OP_NONE        = 2'd0,
    OP_SEED        = 2'd1,
    OP_TABLE_READY = 2'd2,
    OP_DROP        = 2'd3
  } hoh_cmd_op_e;

  typedef enum logic [1:0] {
    RESULT_NONE     = 2'd0,
    RESULT_ACCEPTED = 2'd1,
    RESULT_REJECTED = 2'd2
  } hoh_cmd_result_e;

  typedef enum logic [2:0] {
    REASON_NONE       = 3'd0,
    REASON_GENERATION = 3'd1,
    REASON_STATE      = 3'd2,
    REASON_IDENTITY   = 3'd3,
    REASON_STOPPED    = 3'd4
  } hoh_cmd_reason_e;

  // hardware transitions through the command pipeline
  typedef enum logic [2:0] {
    HW_NONE    = 3'd0,
    HW_TAKE    = 3'd1,
    HW_PASS    = 3'd2,
    HW_FAIL    = 3'd3,
    HW_TIMEOUT = 3'd4,
    HW_LOST    = 3'd5,
    HW_REGAIN  = 3'd6
  } hoh_hw_op_e;

  // what a seed or a confirmation writes into an entry
  typedef struct packed {
    logic [CELL_ID_W-1:0]     cell_id;
    logic                     extended_cp;
    logic                     tdd;
    logic [9:0]               dl_mask;
    logic [INDEX_W-1:0]       frame_start;
    logic [FRAC_W-1:0]        frame_frac;
    logic signed [FREQ_W-1:0] freq;
  } hoh_cell_params_t;

  typedef struct packed {
    logic [CELL_W-1:0] target;
    hoh_cmd_op_e       op;
    logic [GEN_W-1:0]  gen;
    hoh_cell_params_t  params;
  } hoh_fw_cmd_t;

  typedef struct packed {
    hoh_cmd_result_e result;
    hoh_cmd_op_e     op;
    hoh_cmd_reason_e reason;
  } hoh_cmd_status_t;

  typedef struct packed {
    hoh_hw_op_e        op;
    logic [CELL_W-1:0] target;
    logic [GEN_W-1:0]  gen;
    hoh_cell_params_t  params;
  } hoh_hw_req_t;

  // one cell table entry as the other units see it
  typedef struct packed {
    hoh_cell_state_e         state;
    logic [GEN_W-1:0]        gen;
    hoh_lock_e               lock;
    logic [1:0]              root;
    hoh_cell_params_t        params;
    logic signed [IFO_W-1:0] ifo;
  } hoh_entry_t;

  // record queue word
  typedef struct packed {
    logic        snapshot;
    hoh_record_t record;
  } hoh_rec_entry_t;

  // ring and snapshot settings from the registers
  typedef struct packed {
    logic [AXI_ADDR_W-7:0] base;
    logic [RING_PTR_W-1:0] size;
    logic [RING_PTR_W-1:0] rd;
    logic                  enable;
    logic [AXI_ADDR_W-7:0] snap_addr;
  } hoh_ring_cfg_t;

  typedef struct packed {
    logic [RING_PTR_W-1:0] wr;
    logic                  stopped;
    logic [1:0]            bresp;
    logic                  busy;
    logic                  full;
  } hoh_ring_status_t;

  // integer part of a frequency in 1/65,536 subcarrier, rounded half up
  function automatic logic signed [IFO_W-1:0] freq_ifo(logic signed [FREQ_W-1:0] freq);
    logic signed [FREQ_W-1:0] rounded;
    rounded = freq + 32'sd32768;
    return IFO_W'(rounded >>> 16);
  endfunction

  // samples in a 10 ms frame
  function automatic logic [FRAME_W-1:0] frame_samples(hoh_bw_e bw);
    return FRAME_W'(20 * bw_slot_samples(bw));
  endfunction

  // last sample of the last reference symbol window within its slot
  function automatic logic [13:0] slot_last_offset(hoh_bw_e bw, logic extended_cp,
                                                   logic [7:0] backoff);
    int unsigned points;
    int unsigned start;
    points = bw_fft_points(bw);
    start  = extended_cp ? 4 * points : (points * 558) / 128;
    return 14'(start + points - 1) - 14'(backoff);
  endfunction

  function automatic logic [7:0] backoff_limit(hoh_bw_e bw);
    return 8'(bw_cp_other(bw) / 2);
  endfunction

endpackage
