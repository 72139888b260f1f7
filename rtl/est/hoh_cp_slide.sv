module hoh_cp_slide
  import hoh_pkg::*;
  import hoh_cp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         in_valid_i,
    input hoh_cplx_t    in_early_i,
    input hoh_cplx_t    in_late_i,
    input hoh_cp_side_t in_side_i,

    output logic                      normal_valid_o,
    output logic                      normal_position_o,
    output logic         [PAIR_W-1:0] normal_index_o,
    output logic                      fdd_position_o,
    output logic         [PAIR_W-1:0] fdd_index_o,
    output hoh_cp_sum_t               normal_sum_o,
    output hoh_cp_side_t              normal_side_o,

    output logic                      extended_valid_o,
    output logic                      extended_position_o,
    output logic         [PAIR_W-1:0] extended_index_o,
    output hoh_cp_sum_t               extended_sum_o,
    output hoh_cp_side_t              extended_side_o
);

  localparam int unsigned STAGES = 10;
  localparam int unsigned NORMAL_DEPTH = 256;
  localparam int unsigned DELTA_DEPTH = 512;
  localparam int unsigned NORMAL_ADDR_W = $clog2(NORMAL_DEPTH);
  localparam int unsigned DELTA_ADDR_W = $clog2(DELTA_DEPTH);

  logic [STAGES:1] valid_q;
  hoh_cp_side_t side_q[STAGES:1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[STAGES-1:1], in_valid_i};
  end

  always_ff @(posedge clk) begin
    if (in_valid_i) side_q[1] <= in_side_i;
  end

  for (genvar s = 2; s <= STAGES; s++) begin : g_side
    always_ff @(posedge clk) begin
      if (valid_q[s-1]) side_q[s] <= side_q[s-1];
    end
  end

  // stage 1: products
  // Each 16 x 16 product is registered as two partial products of the first operand's signed
  // high byte and unsigned low byte, and stage 2 adds the four partials of each sum in one tree.
  typedef struct packed {
    logic signed [23:0] high;
    logic signed [24:0] low;
  } split_product_t;

  function automatic split_product_t split_product(logic signed [15:0] first,
                                                   logic signed [15:0] second);
    split_product_t result;
    logic signed [7:0] high;
    logic signed [8:0] low;
    high = first[15:8];
    low = {1'b0, first[7:0]};
    result.high = 24'(high * second);
    result.low = 25'(low * second);
    return result;
  endfunction

  function automatic logic signed [32:0] joined(split_product_t value);
    return (33'(value.high) <<< 8) + 33'(value.low);
  endfunction

  split_product_t early_late_re_q;
  split_product_t early_late_im_q;
  split_product_t early_late_cross_q;
  split_product_t late_early_cross_q;
  split_product_t early_re_square_q;
  split_product_t early_im_square_q;
  split_product_t late_re_square_q;
  split_product_t late_im_square_q;

  always_ff @(posedge clk) begin
    if (in_valid_i) begin
      early_late_re_q <= split_product(in_early_i.re, in_late_i.re);
      early_late_im_q <= split_product(in_early_i.im, in_late_i.im);
      early_late_cross_q <= split_product(in_early_i.im, in_late_i.re);
      late_early_cross_q <= split_product(in_early_i.re, in_late_i.im);
      early_re_square_q <= split_product(in_early_i.re, in_early_i.re);
      early_im_square_q <= split_product(in_early_i.im, in_early_i.im);
      late_re_square_q <= split_product(in_late_i.re, in_late_i.re);
      late_im_square_q <= split_product(in_late_i.im, in_late_i.im);
    end
  end

  // stage 2: r(i) r*(i + N) and the two energies
  logic signed [32:0] product_re_q;
  logic signed [32:0] product_im_q;
  logic [32:0] early_energy_q;
  logic [32:0] late_energy_q;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      product_re_q   <= joined(early_late_re_q) + joined(early_late_im_q);
      product_im_q   <= joined(early_late_cross_q) - joined(late_early_cross_q);
      early_energy_q <= joined(early_re_square_q) + joined(early_im_square_q);
      late_energy_q  <= joined(late_re_square_q) + joined(late_im_square_q);
    end
  end

  // stage 3: scale the correlation term, sum the energies
  logic [3:0] shift_s2;
  logic signed [TERM_W-1:0] term_re_q;
  logic signed [TERM_W-1:0] term_im_q;
  logic [33:0] energy_q;

  assign shift_s2 = cp_term_shift(side_q[2].bw);

  function automatic logic signed [TERM_W-1:0] round_shift(logic signed [32:0] value,
                                                           logic [3:0] shift);
    // the top bits are sign copies, the sum being at most 2^27
    // verilator lint_off UNUSEDSIGNAL
    logic signed [33:0] rounded;
    // verilator lint_on UNUSEDSIGNAL
    rounded = (34'(value) + (34'sd1 <<< (shift - 4'd1))) >>> shift;
    return TERM_W'(rounded);
  endfunction

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      term_re_q <= round_shift(product_re_q, shift_s2);
      term_im_q <= round_shift(product_im_q, shift_s2);
      energy_q  <= 34'(early_energy_q) + 34'(late_energy_q);
    end
  end

  // stage 4: half the energy sum, scaled like the correlation
  logic [3:0] shift_s3;
  hoh_cp_term_t term_q;

  assign shift_s3 = cp_term_shift(side_q[3].bw) + 4'd1;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      term_q.re <= term_re_q;
      term_q.im <= term_im_q;
      term_q.energy <= TERM_W'((energy_q + (34'd1 << (shift_s3 - 4'd1))) >> shift_s3);
    end
  end

  // stage 5: delay by the normal prefix
  logic [NORMAL_ADDR_W-1:0] normal_pointer_q;
  logic [NORMAL_ADDR_W-1:0] normal_pointer;
  hoh_cp_term_t normal_old;
  logic [PAIR_W-1:0] normal_length_s4;

  assign normal_length_s4 = cp_normal_length(side_q[4].bw);
  assign normal_pointer   = side_q[4].first ? '0 : normal_pointer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      normal_pointer_q <= '0;
    end else if (valid_q[4]) begin
      normal_pointer_q <= (PAIR_W'(normal_pointer) == normal_length_s4 - PAIR_W'(1)) ? '0 :
          normal_pointer + NORMAL_ADDR_W'(1);
    end
  end

  hoh_ram_1r1w #(
      .DEPTH(NORMAL_DEPTH),
      .WIDTH($bits(hoh_cp_term_t))
  ) u_normal_delay (
      .clk      (clk),
      .wr_en_i  (valid_q[4]),
      .wr_addr_i(normal_pointer),
      .wr_data_i(term_q),
      .rd_en_i  (valid_q[4]),
      .rd_addr_i(normal_pointer),
      .rd_data_o(normal_old)
  );

  hoh_cp_term_t term_s5_q;

  always_ff @(posedge clk) begin
    if (valid_q[4]) term_s5_q <= term_q;
  end

  // stage 6: register the delayed term
  hoh_cp_term_t term_s6_q;
  hoh_cp_term_t normal_old_q;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      term_s6_q <= term_s5_q;
      normal_old_q <= normal_old;
    end
  end

  // stage 7: delay on to the extended prefix, normal difference
  logic [DELTA_ADDR_W-1:0] delta_pointer_q;
  logic [DELTA_ADDR_W-1:0] delta_pointer;
  logic [PAIR_W-1:0] delta_length_s6;
  hoh_cp_term_t extended_old;
  hoh_cp_term_t normal_diff_q;
  hoh_cp_term_t term_s7_q;

  assign delta_length_s6 = cp_extended_length(side_q[6].bw) - cp_normal_length(side_q[6].bw);
  assign delta_pointer   = side_q[6].first ? '0 : delta_pointer_q;

  // terms from before this job are never used, so they are passed on as zero
  hoh_cp_term_t delta_data;
  assign delta_data = (side_q[6].pair >= cp_normal_length(side_q[6].bw)) ? normal_old_q : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delta_pointer_q <= '0;
    end else if (valid_q[6]) begin
      delta_pointer_q <= (PAIR_W'(delta_pointer) == delta_length_s6 - PAIR_W'(1)) ? '0 :
          delta_pointer + DELTA_ADDR_W'(1);
    end
  end

  hoh_ram_1r1w #(
      .DEPTH(DELTA_DEPTH),
      .WIDTH($bits(hoh_cp_term_t))
  ) u_extended_delay (
      .clk      (clk),
      .wr_en_i  (valid_q[6]),
      .wr_addr_i(delta_pointer),
      .wr_data_i(delta_data),
      .rd_en_i  (valid_q[6]),
      .rd_addr_i(delta_pointer),
      .rd_data_o(extended_old)
  );

  function automatic hoh_cp_term_t term_diff(hoh_cp_term_t now, hoh_cp_term_t old, logic use_old);
    hoh_cp_term_t diff;
    diff.re = now.re - (use_old ? old.re : '0);
    diff.im = now.im - (use_old ? old.im : '0);
    diff.energy = now.energy - (use_old ? old.energy : '0);
    return diff;
  endfunction

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      normal_diff_q <= term_diff(
          term_s6_q, normal_old_q, side_q[6].pair >= cp_normal_length(side_q[6].bw)
      );
      term_s7_q <= term_s6_q;
    end
  end

  // stage 8: normal sum, register the extended delay
  hoh_cp_sum_t  normal_sum_q;
  hoh_cp_term_t extended_old_q;
  hoh_cp_term_t term_s8_q;

  function automatic hoh_cp_sum_t sum_add(hoh_cp_sum_t sum, hoh_cp_term_t diff, logic restart);
    hoh_cp_sum_t next;
    next.re = (restart ? '0 : sum.re) + SUM_W'(diff.re);
    next.im = (restart ? '0 : sum.im) + SUM_W'(diff.im);
    next.energy = (restart ? '0 : sum.energy) + SUM_W'(diff.energy);
    return next;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      normal_sum_q <= '0;
    end else if (valid_q[7]) begin
      normal_sum_q <= sum_add(normal_sum_q, normal_diff_q, side_q[7].first);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      extended_old_q <= extended_old;
      term_s8_q <= term_s7_q;
    end
  end

  // stage 9: extended difference
  hoh_cp_term_t extended_diff_q;

  always_ff @(posedge clk) begin
    if (valid_q[8]) begin
      extended_diff_q <=
          term_diff(term_s8_q, extended_old_q, side_q[8].pair >= cp_extended_length(side_q[8].bw));
    end
  end

  // stage 10: extended sum
  hoh_cp_sum_t extended_sum_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      extended_sum_q <= '0;
    end else if (valid_q[9]) begin
      extended_sum_q <= sum_add(extended_sum_q, extended_diff_q, side_q[9].first);
    end
  end

  // A position is complete once its whole prefix has been summed. Only the range around the
  // expected symbol start is kept, and its positions are numbered from the first one. The
  // extended range is taken modulo one extended symbol, as it may wrap past the window's end.
  logic [PAIR_W-1:0] normal_start;
  logic [PAIR_W-1:0] normal_offset;
  logic [PAIR_W-1:0] fdd_offset;
  logic [PAIR_W-1:0] extended_start;
  logic [PAIR_W:0] extended_offset;
  logic [PAIR_W-1:0] extended_wrapped;

  always_comb begin
    normal_start = side_q[8].pair - (cp_normal_length(side_q[8].bw) - PAIR_W'(1));
    normal_offset = normal_start - side_q[8].normal_base;
    fdd_offset = normal_start - side_q[8].fdd_base;
    extended_start = side_q[10].pair - (cp_extended_length(side_q[10].bw) - PAIR_W'(1));
    extended_offset = {1'b0, extended_start} - {1'b0, side_q[10].extended_base};
    extended_wrapped = extended_offset[PAIR_W] ?
        extended_offset[PAIR_W-1:0] + cp_candidates(side_q[10].bw) : extended_offset[PAIR_W-1:0];
  end

  assign normal_valid_o = valid_q[8];
  assign normal_side_o = side_q[8];
  assign normal_sum_o = normal_sum_q;
  assign normal_position_o = side_q[8].pair >= cp_normal_length(side_q[8].bw) - PAIR_W'(1) &&
      normal_offset < cp_range(side_q[8].bw);
  assign normal_index_o = normal_offset;
  assign fdd_position_o = side_q[8].pair >= cp_normal_length(side_q[8].bw) - PAIR_W'(1) &&
      fdd_offset < cp_range(side_q[8].bw);
  assign fdd_index_o = fdd_offset;

  assign extended_valid_o = valid_q[10];
  assign extended_side_o = side_q[10];
  assign extended_sum_o = extended_sum_q;
  assign extended_position_o = side_q[10].pair >= cp_extended_length(side_q[10].bw) - PAIR_W'(1) &&
      extended_start < cp_candidates(side_q[10].bw) && extended_wrapped < cp_range(side_q[10].bw);
  assign extended_index_o = extended_wrapped;

endmodule
