// only the values and neighbour flags of an item are used here
/* verilator lint_off UNUSEDSIGNAL */
module hoh_chan_stat
  import hoh_pkg::*;
  import hoh_chan_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear_i,

    input logic           item_valid_i,
    input hoh_chan_item_t item_i,

    output logic signed [ACC_W-1:0] fll_re_o,
    output logic signed [ACC_W-1:0] fll_im_o,
    output logic        [ACC_W-1:0] power_o
);

  // previous symbol at the current pilot, then the products
  logic      b_valid_q;
  hoh_cplx_t b_current_q;
  hoh_cplx_t b_previous_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_current_q <= '0;
      b_previous_q <= '0;
    end else begin
      b_valid_q <= item_valid_i;
      if (item_valid_i) begin
        logic signed [SAMPLE_W:0] sum_re;
        logic signed [SAMPLE_W:0] sum_im;
        sum_re = (SAMPLE_W + 1)'(item_i.lower.re) + (SAMPLE_W + 1)'(item_i.upper.re);
        sum_im = (SAMPLE_W + 1)'(item_i.lower.im) + (SAMPLE_W + 1)'(item_i.upper.im);
        b_current_q <= item_i.current;
        if (item_i.lower_valid && item_i.upper_valid) begin
          b_previous_q.re <= SAMPLE_W'(sum_re >>> 1);
          b_previous_q.im <= SAMPLE_W'(sum_im >>> 1);
        end else if (item_i.lower_valid) begin
          b_previous_q <= item_i.lower;
        end else begin
          b_previous_q <= item_i.upper;
        end
      end
    end
  end

  // each product is registered as the partials of its second operand's high and low byte
  typedef enum int unsigned {
    RR,
    II,
    IR,
    RI,
    PR,
    PI,
    PRODUCTS
  } product_e;

  function automatic logic signed [SAMPLE_W+7:0] high_part(logic signed [SAMPLE_W-1:0] first,
                                                           logic signed [SAMPLE_W-1:0] second);
    return (SAMPLE_W + 8)'(first * $signed(second[SAMPLE_W-1:8]));
  endfunction

  function automatic logic signed [SAMPLE_W+8:0] low_part(logic signed [SAMPLE_W-1:0] first,
                                                          logic signed [SAMPLE_W-1:0] second);
    return (SAMPLE_W + 9)'(first * $signed({1'b0, second[7:0]}));
  endfunction

  function automatic logic signed [SAMPLE_W-1:0] first_of(product_e product, hoh_cplx_t current);
    return product inside {RR, RI, PR} ? current.re : current.im;
  endfunction

  function automatic logic signed [SAMPLE_W-1:0] second_of(product_e product, hoh_cplx_t current,
                                                           hoh_cplx_t previous);
    case (product)
      RR, IR:  return previous.re;
      II, RI:  return previous.im;
      PR:      return current.re;
      default: return current.im;
    endcase
  endfunction

  logic                       c_valid_q;
  logic signed [SAMPLE_W+7:0] c_high_q  [PRODUCTS];
  logic signed [SAMPLE_W+8:0] c_low_q   [PRODUCTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid_q <= 1'b0;
      c_high_q  <= '{default: '0};
      c_low_q   <= '{default: '0};
    end else begin
      c_valid_q <= b_valid_q;
      if (b_valid_q) begin
        for (int product = 0; product < PRODUCTS; product++) begin
          logic signed [SAMPLE_W-1:0] first;
          logic signed [SAMPLE_W-1:0] second;
          first  = first_of(product_e'(product), b_current_q);
          second = second_of(product_e'(product), b_current_q, b_previous_q);
          c_high_q[product] <= high_part(first, second);
          c_low_q[product]  <= low_part(first, second);
        end
      end
    end
  end

  function automatic logic signed [2*SAMPLE_W:0] joined(product_e product);
    return ((2 * SAMPLE_W + 1)'(c_high_q[product]) <<< 8) + (2 * SAMPLE_W + 1)'(c_low_q[product]);
  endfunction

  logic                    d_valid_q;
  logic signed [ACC_W-1:0] d_re_q;
  logic signed [ACC_W-1:0] d_im_q;
  logic        [ACC_W-1:0] d_power_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid_q <= 1'b0;
      d_re_q <= '0;
      d_im_q <= '0;
      d_power_q <= '0;
    end else begin
      d_valid_q <= c_valid_q;
      if (c_valid_q) begin
        logic signed [2*SAMPLE_W:0] product_re;
        logic signed [2*SAMPLE_W:0] product_im;
        logic [2*SAMPLE_W:0] power;
        product_re = joined(RR) + joined(II);
        product_im = joined(IR) - joined(RI);
        power = joined(PR) + joined(PI);
        d_re_q <= ACC_W'(product_re >>> PRODUCT_SHIFT);
        d_im_q <= ACC_W'(product_im >>> PRODUCT_SHIFT);
        d_power_q <= ACC_W'(power >> PRODUCT_SHIFT);
      end
    end
  end

  // job sums
  logic signed [ACC_W-1:0] fll_re_q;
  logic signed [ACC_W-1:0] fll_im_q;
  logic        [ACC_W-1:0] power_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fll_re_q <= '0;
      fll_im_q <= '0;
      power_q  <= '0;
    end else if (clear_i) begin
      fll_re_q <= '0;
      fll_im_q <= '0;
      power_q  <= '0;
    end else if (d_valid_q) begin
      fll_re_q <= fll_re_q + d_re_q;
      fll_im_q <= fll_im_q + d_im_q;
      power_q  <= power_q + d_power_q;
    end
  end

  assign fll_re_o = fll_re_q;
  assign fll_im_o = fll_im_q;
  assign power_o  = power_q;

endmodule
/* verilator lint_on UNUSEDSIGNAL */
