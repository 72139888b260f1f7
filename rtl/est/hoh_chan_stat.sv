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

  logic                         c_valid_q;
  logic signed [2*SAMPLE_W-1:0] c_rr_q;
  logic signed [2*SAMPLE_W-1:0] c_ii_q;
  logic signed [2*SAMPLE_W-1:0] c_ir_q;
  logic signed [2*SAMPLE_W-1:0] c_ri_q;
  logic signed [2*SAMPLE_W-1:0] c_pr_q;
  logic signed [2*SAMPLE_W-1:0] c_pi_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid_q <= 1'b0;
      c_rr_q <= '0;
      c_ii_q <= '0;
      c_ir_q <= '0;
      c_ri_q <= '0;
      c_pr_q <= '0;
      c_pi_q <= '0;
    end else begin
      c_valid_q <= b_valid_q;
      if (b_valid_q) begin
        c_rr_q <= b_current_q.re * b_previous_q.re;
        c_ii_q <= b_current_q.im * b_previous_q.im;
        c_ir_q <= b_current_q.im * b_previous_q.re;
        c_ri_q <= b_current_q.re * b_previous_q.im;
        c_pr_q <= b_current_q.re * b_current_q.re;
        c_pi_q <= b_current_q.im * b_current_q.im;
      end
    end
  end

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
        product_re = (2 * SAMPLE_W + 1)'(c_rr_q) + (2 * SAMPLE_W + 1)'(c_ii_q);
        product_im = (2 * SAMPLE_W + 1)'(c_ir_q) - (2 * SAMPLE_W + 1)'(c_ri_q);
        power = (2 * SAMPLE_W + 1)'(unsigned'(c_pr_q)) + (2 * SAMPLE_W + 1)'(unsigned'(c_pi_q));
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
