module hoh_fft_cmul
  import hoh_fft_pkg::*;
  import hoh_fft_twiddle_pkg::*;
(
    input  logic         clk,
    input  fft_cplx_t    in_data_i,
    input  fft_twiddle_t in_twiddle_i,
    output fft_cplx_t    out_data_o
);

  // The data word is split into a signed high and two unsigned 7-bit slices, and the twiddle
  // into a signed high and an unsigned low half, so each partial product stays near 8 x 9 and the
  // six are added in the next stage. Products are kept in units of 2^-PRODUCT_SHIFT of the
  // twiddle scale.
  localparam int unsigned SLICE_W = 7;
  localparam int unsigned HIGH_W = DATA_W - 2 * SLICE_W;
  localparam int unsigned FACTOR_LOW_W = TWIDDLE_W / 2;
  localparam int unsigned FACTOR_HIGH_W = TWIDDLE_W - FACTOR_LOW_W;
  localparam int unsigned FULL_W = DATA_W + TWIDDLE_W;
  localparam int unsigned PRODUCT_SHIFT = 10;
  localparam int unsigned PRODUCT_W = FULL_W - PRODUCT_SHIFT + 1;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned DROP = TWIDDLE_FRAC - PRODUCT_SHIFT;
  localparam logic signed [SUM_W-1:0] ROUND = SUM_W'(2 ** (DROP - 1));

  typedef struct packed {
    logic signed [HIGH_W+FACTOR_HIGH_W-1:0]    high_high;
    logic signed [HIGH_W+FACTOR_LOW_W:0]       high_low;
    logic signed [SLICE_W+FACTOR_HIGH_W:0]     middle_high;
    logic signed [SLICE_W+FACTOR_LOW_W+1:0]    middle_low;
    logic signed [SLICE_W+FACTOR_HIGH_W:0]     low_high;
    logic signed [SLICE_W+FACTOR_LOW_W+1:0]    low_low;
  } partial_t;

  function automatic partial_t partial(logic signed [DATA_W-1:0] data,
                                       logic signed [TWIDDLE_W-1:0] factor);
    partial_t result;
    logic signed [HIGH_W-1:0] high;
    logic signed [SLICE_W:0] middle;
    logic signed [SLICE_W:0] low;
    logic signed [FACTOR_HIGH_W-1:0] factor_high;
    logic signed [FACTOR_LOW_W:0] factor_low;
    high = data[DATA_W-1:2*SLICE_W];
    middle = {1'b0, data[2*SLICE_W-1:SLICE_W]};
    low = {1'b0, data[SLICE_W-1:0]};
    factor_high = factor[TWIDDLE_W-1:FACTOR_LOW_W];
    factor_low = {1'b0, factor[FACTOR_LOW_W-1:0]};
    result.high_high = ($bits(result.high_high))'(high * factor_high);
    result.high_low = ($bits(result.high_low))'(high * factor_low);
    result.middle_high = ($bits(result.middle_high))'(middle * factor_high);
    result.middle_low = ($bits(result.middle_low))'(middle * factor_low);
    result.low_high = ($bits(result.low_high))'(low * factor_high);
    result.low_low = ($bits(result.low_low))'(low * factor_low);
    return result;
  endfunction

  function automatic logic signed [PRODUCT_W-1:0] combine(partial_t value);
    logic signed [FULL_W-1:0] full;
    full = (FULL_W'(value.high_high) <<< (2 * SLICE_W + FACTOR_LOW_W)) +
        (FULL_W'(value.high_low) <<< (2 * SLICE_W)) +
        (FULL_W'(value.middle_high) <<< (SLICE_W + FACTOR_LOW_W)) +
        (FULL_W'(value.middle_low) <<< SLICE_W) + (FULL_W'(value.low_high) <<< FACTOR_LOW_W) +
        FULL_W'(value.low_low);
    return PRODUCT_W'(full >>> PRODUCT_SHIFT);
  endfunction

  // partial products
  partial_t re_cos_q;
  partial_t im_sin_q;
  partial_t re_sin_q;
  partial_t im_cos_q;

  always_ff @(posedge clk) begin
    re_cos_q <= partial(in_data_i.re, in_twiddle_i.cos);
    im_sin_q <= partial(in_data_i.im, in_twiddle_i.sin);
    re_sin_q <= partial(in_data_i.re, in_twiddle_i.sin);
    im_cos_q <= partial(in_data_i.im, in_twiddle_i.cos);
  end

  // products in units of 2^-PRODUCT_SHIFT
  logic signed [PRODUCT_W-1:0] re_cos_product_q;
  logic signed [PRODUCT_W-1:0] im_sin_product_q;
  logic signed [PRODUCT_W-1:0] re_sin_product_q;
  logic signed [PRODUCT_W-1:0] im_cos_product_q;

  always_ff @(posedge clk) begin
    re_cos_product_q <= combine(re_cos_q);
    im_sin_product_q <= combine(im_sin_q);
    re_sin_product_q <= combine(re_sin_q);
    im_cos_product_q <= combine(im_cos_q);
  end

  // sums with rounding
  logic signed [SUM_W-1:0] re_sum;
  logic signed [SUM_W-1:0] im_sum;
  fft_cplx_t               out_data_q;

  assign re_sum = SUM_W'(re_cos_product_q) - SUM_W'(im_sin_product_q) + ROUND;
  assign im_sum = SUM_W'(re_sin_product_q) + SUM_W'(im_cos_product_q) + ROUND;

  always_ff @(posedge clk) begin
    out_data_q.re <= DATA_W'(re_sum >>> DROP);
    out_data_q.im <= DATA_W'(im_sum >>> DROP);
  end

  assign out_data_o = out_data_q;

endmodule
