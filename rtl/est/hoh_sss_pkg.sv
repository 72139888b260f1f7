// A lint pass over another top sees constants of this package unused.
// verilator lint_off UNUSEDPARAM
package hoh_sss_pkg;

  import hoh_pkg::*;

  localparam int unsigned SSS_LEN = 62;
  localparam int unsigned CANDIDATES = 336;
  localparam int unsigned CAND_ADDR_W = 9;
  localparam int unsigned POSITIONS = 4;
  localparam int unsigned HELD = 64;
  localparam int unsigned BANK_DEPTH = POSITIONS * HELD / 2;
  localparam int unsigned BANK_ADDR_W = 7;
  localparam int unsigned Z_W = 16;
  localparam int unsigned SUM_SHIFT = 2;
  localparam int unsigned SSS_METRIC_W = 40;
  localparam int unsigned PRODUCT_W = 33;
  localparam int unsigned ACC_W = 31;
  localparam int unsigned ACC_SHIFT = 8;
  localparam int unsigned CHANNEL_SHIFT = 15;
  localparam int unsigned GROUP_ACC_W = 29;
  localparam int unsigned GROUP_SHIFT = 10;
  // elements the products trail the last channel pass, so that every element read is written
  localparam int unsigned CHANNEL_LEAD = 14;

  typedef struct packed {
    logic signed [Z_W-1:0] im;
    logic signed [Z_W-1:0] re;
  } hoh_sss_z_t;

  // element n sits on subcarrier n - 31 below DC and n - 30 above it
  function automatic logic signed [SUBC_W-1:0] sss_subcarrier(int unsigned n);
    return n < 31 ? SUBC_W'(n) - SUBC_W'(31) : SUBC_W'(n) - SUBC_W'(30);
  endfunction

  // place of a held label k, -32..32 without 0, as a 6-bit index
  function automatic logic [5:0] sss_held_index(logic signed [SUBC_W-1:0] k);
    return k < 0 ? 6'(k + SUBC_W'(32)) : 6'(k + SUBC_W'(31));
  endfunction

  // bank and address within the bank, split by the parity of k
  function automatic logic [4:0] sss_bank_index(logic signed [SUBC_W-1:0] k);
    logic signed [SUBC_W-1:0] shifted;
    if (k[0]) begin
      shifted = (k + SUBC_W'(31)) >>> 1;
    end else if (k < 0) begin
      shifted = (k + SUBC_W'(32)) >>> 1;
    end else begin
      shifted = (k >>> 1) + SUBC_W'(15);
    end
    return 5'(shifted);
  endfunction

  function automatic logic signed [15:0] saturate_part(logic signed [PRODUCT_W-1:0] value);
    if (value > PRODUCT_W'(32767)) return 16'sd32767;
    if (value < -PRODUCT_W'(32768)) return -16'sd32768;
    return 16'(value);
  endfunction

  // bound of a complex value, the or of its part magnitudes
  function automatic logic [15:0] part_magnitude(hoh_cplx_t value);
    logic [15:0] re;
    logic [15:0] im;
    re = value.re < 0 ? -value.re : value.re;
    im = value.im < 0 ? -value.im : value.im;
    if (value.re == 16'sh8000) re = 16'h7fff;
    if (value.im == 16'sh8000) im = 16'h7fff;
    return re | im;
  endfunction

  function automatic logic [4:0] leading_one(logic [15:0] value);
    for (int bit_index = 15; bit_index >= 0; bit_index--) begin
      if (value[bit_index]) return 5'(bit_index);
    end
    return '0;
  endfunction

endpackage
