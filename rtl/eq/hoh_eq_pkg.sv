package hoh_eq_pkg;

  import hoh_pkg::*;

  localparam int unsigned NUM_BUFS = 6;
  localparam int unsigned BUF_W = 3;
  localparam int unsigned NUM_PBUFS = 3;
  localparam int unsigned PBUF_W = 2;
  localparam int unsigned RE_MAX = 1200;
  localparam int unsigned RE_W = 11;
  localparam int unsigned PILOT_MAX = 200;
  localparam int unsigned M_W = 8;
  localparam int unsigned DATA_DEPTH = RE_MAX;
  localparam int unsigned DATA_ADDR_W = $clog2(DATA_DEPTH);
  localparam int unsigned PILOT_DEPTH = NUM_PBUFS * PILOT_MAX / 2;
  localparam int unsigned PILOT_ADDR_W = $clog2(PILOT_DEPTH);
  localparam int unsigned HEXP_W = 8;
  localparam int unsigned SIGMA_W = 44;
  // fraction bits of sigma^2 and of the gram matrix below one channel code squared
  localparam int unsigned GRAM_FRAC = 8;
  localparam int unsigned FIFO_DEPTH = RE_MAX;
  localparam int unsigned FIFO_LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned TDATA_W = 128;
  localparam logic signed [DB_W-1:0] SINR_DEFAULT = DB_W'(7680);

  typedef logic signed [HEXP_W-1:0] hoh_eq_exp_t;

  // one symbol to equalize, queued in time order
  typedef struct packed {
    logic [BUF_W-1:0]    buffer;
    logic [PBUF_W-1:0]   earlier;
    logic [PBUF_W-1:0]   later;
    logic [15:0]         weight;
    logic [SLOT_W-1:0]   slot;
    logic [SYMBOL_W-1:0] symbol;
    logic                invalid;
  } hoh_eq_job_t;

  // what a pilot buffer holds besides its values
  typedef struct packed {
    logic [1:0][2:0]        offset;
    hoh_eq_exp_t [1:0]      exponent;
    logic signed [DB_W-1:0] power_db;
    logic signed [DB_W-1:0] sinr_db;
  } hoh_eq_pbuf_t;

  // last two measured records of the serving cell
  typedef struct packed {
    logic                                  newest_valid;
    logic                                  newest_settled;
    logic signed [DB_W-1:0]                newest_sinr;
    logic [INDEX_W-1:0]                    newest_index;
    logic                                  older_valid;
    logic signed [DB_W-1:0]                older_sinr;
  } hoh_eq_sinr_hist_t;

  // Whole samples from the nominal tick of a record's last_index to its release, the record
  // latency in samples rounded down. None of them is a whole number, so a record is out by the
  // end of a window exactly when its last_index plus this lag is at most the window's last
  // sample.
  function automatic logic [15:0] eq_record_lag(hoh_bw_e bw);
    case (bw)
      BW_1M4:  return 16'd308;
      BW_3M:   return 16'd628;
      BW_5M:   return 16'd1314;
      BW_10M:  return 16'd2862;
      BW_15M:  return 16'd5061;
      default: return 16'd7493;
    endcase
  endfunction

  // per element, travels with it to the stream
  typedef struct packed {
    logic                     last;
    logic                     mrc;
    logic                     invalid;
    logic [SLOT_W-1:0]        slot;
    logic [SYMBOL_W-1:0]      symbol;
    logic signed [SUBC_W-1:0] k;
    logic [RE_W-1:0]          count;
    logic signed [HEXP_W-1:0] shift;
    logic [SIGMA_W-1:0]       sigma;
  } hoh_eq_meta_t;

  typedef struct packed {
    hoh_eq_meta_t         meta;
    hoh_cplx_t [1:0][1:0] h;
    hoh_cplx_t [1:0]      y;
  } hoh_eq_elem_t;

  typedef struct packed {
    hoh_eq_meta_t           meta;
    hoh_cplx_t [1:0]        x;
    logic signed [DB_W-1:0] sinr0;
    logic signed [DB_W-1:0] sinr1;
  } hoh_eq_result_t;

  function automatic logic [RE_W-1:0] bw_elements(hoh_bw_e bw);
    case (bw)
      BW_1M4:  return RE_W'(72);
      BW_3M:   return RE_W'(180);
      BW_5M:   return RE_W'(300);
      BW_10M:  return RE_W'(600);
      BW_15M:  return RE_W'(900);
      default: return RE_W'(1200);
    endcase
  endfunction

  function automatic logic [M_W-1:0] bw_pilots(hoh_bw_e bw);
    case (bw)
      BW_1M4:  return M_W'(12);
      BW_3M:   return M_W'(30);
      BW_5M:   return M_W'(50);
      BW_10M:  return M_W'(100);
      BW_15M:  return M_W'(150);
      default: return M_W'(200);
    endcase
  endfunction

  function automatic logic [PILOT_ADDR_W-1:0] pbuf_base(logic [PBUF_W-1:0] pbuf);
    case (pbuf)
      2'd0: return PILOT_ADDR_W'(0);
      2'd1: return PILOT_ADDR_W'(PILOT_MAX / 2);
      default: return PILOT_ADDR_W'(PILOT_MAX);
    endcase
  endfunction

endpackage
