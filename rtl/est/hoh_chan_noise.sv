module hoh_chan_noise
  import hoh_pkg::*;
  import hoh_chan_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear_i,

    input logic      pilot_valid_i,
    input logic      pilot_port_i,
    input logic      pilot_lowest_i,
    input hoh_cplx_t pilot_value_i,

    input logic               finish_i,
    input logic [PILOT_W-1:0] pilots_i,

    output logic [ACC_W-1:0] difference_o,
    output logic [      3:0] difference_shift_o
);

  localparam int unsigned FINISH_WAIT = 4;
  localparam int unsigned WIDE_W = SAMPLE_W + 2;
  localparam int unsigned SUM_W = ACC_W + 8;
  // terms keep eight more fraction bits than the power sums, because a clean channel
  // gives terms of a few units that the power sums' shift would round to zero
  localparam int unsigned TERM_SHIFT = PRODUCT_SHIFT - 8;

  // pilot history per port, in stream order
  logic      [        1:0]      wrapped_q;
  logic      [        1:0][1:0] run_q;
  logic      [        1:0][1:0] count_q;
  hoh_cplx_t [        1:0]      last_q;
  hoh_cplx_t [        1:0]      before_q;
  hoh_cplx_t [        1:0]      first_q;
  hoh_cplx_t [        1:0]      second_q;

  // closing triples, which straddle the wrap of the stream
  logic      [        3:0]      finish_q;
  logic      [        2:0]      closing_q;

  logic                         triple_valid;
  logic      [PILOT_W+1:0]      triples_q;
  hoh_cplx_t                    triple_before;
  hoh_cplx_t                    triple_centre;
  hoh_cplx_t                    triple_after;

  always_comb begin
    logic port;
    logic [1:0] run;
    logic [1:0] step;
    logic side;
    step = 2'(closing_q - 3'd1);
    side = step[1];
    port = pilot_port_i;
    run = pilot_lowest_i ? 2'd0 : run_q[port];
    triple_valid = pilot_valid_i && run == 2'd2;
    triple_before = before_q[port];
    triple_centre = last_q[port];
    triple_after = pilot_value_i;
    if (closing_q != '0) begin
      triple_valid = wrapped_q[side];
      if (!step[0]) begin
        triple_before = before_q[side];
        triple_centre = last_q[side];
        triple_after  = first_q[side];
      end else begin
        triple_before = last_q[side];
        triple_centre = first_q[side];
        triple_after  = second_q[side];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrapped_q <= '0;
      run_q <= '0;
      count_q <= '0;
      last_q <= '0;
      before_q <= '0;
      first_q <= '0;
      second_q <= '0;
      finish_q <= '0;
      closing_q <= '0;
      triples_q <= '0;
    end else if (clear_i) begin
      wrapped_q <= '0;
      run_q <= '0;
      count_q <= '0;
      finish_q <= '0;
      closing_q <= '0;
      triples_q <= '0;
    end else begin
      if (triple_valid) triples_q <= triples_q + 1'b1;
      finish_q <= {finish_q[2:0], finish_i};
      if (finish_q[FINISH_WAIT-1]) closing_q <= 3'b001;
      else if (closing_q != '0) closing_q <= closing_q == 3'd4 ? '0 : closing_q + 3'd1;

      if (pilot_valid_i) begin
        logic port;
        logic [1:0] run;
        port = pilot_port_i;
        run  = pilot_lowest_i ? 2'd0 : run_q[port];
        if (count_q[port] == 2'd0) first_q[port] <= pilot_value_i;
        if (count_q[port] == 2'd1) second_q[port] <= pilot_value_i;
        if (count_q[port] != 2'd2) count_q[port] <= count_q[port] + 2'd1;
        if (pilot_lowest_i && count_q[port] != 2'd0) wrapped_q[port] <= 1'b1;
        before_q[port] <= last_q[port];
        last_q[port] <= pilot_value_i;
        run_q[port] <= run == 2'd2 ? 2'd2 : run + 2'd1;
      end
    end
  end

  // quarter of 2 c - a - b, which is d / 2 and fits the sample width
  logic      d_valid_q;
  hoh_cplx_t d_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid_q <= 1'b0;
      d_q <= '0;
    end else begin
      logic signed [WIDE_W-1:0] re;
      logic signed [WIDE_W-1:0] im;
      re = (WIDE_W'(triple_centre.re) <<< 1) - WIDE_W'(triple_before.re) - WIDE_W'(triple_after.re);
      im = (WIDE_W'(triple_centre.im) <<< 1) - WIDE_W'(triple_before.im) - WIDE_W'(triple_after.im);
      d_valid_q <= triple_valid && !clear_i;
      d_q.re <= SAMPLE_W'(re >>> 2);
      d_q.im <= SAMPLE_W'(im >>> 2);
    end
  end

  // squares, registered on both sides
  logic                         square_valid_q;
  logic signed [2*SAMPLE_W-1:0] square_re_q;
  logic signed [2*SAMPLE_W-1:0] square_im_q;
  logic                         term_valid_q;
  logic        [     ACC_W-1:0] term_q;
  logic signed [     SUM_W-1:0] sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_valid_q <= 1'b0;
      square_re_q <= '0;
      square_im_q <= '0;
      term_valid_q <= 1'b0;
      term_q <= '0;
    end else begin
      square_valid_q <= d_valid_q && !clear_i;
      square_re_q <= d_q.re * d_q.re;
      square_im_q <= d_q.im * d_q.im;
      term_valid_q <= square_valid_q && !clear_i;
      term_q <= ACC_W'(((2 * SAMPLE_W + 1)'(unsigned'(square_re_q)) +
                        (2 * SAMPLE_W + 1)'(unsigned'(square_im_q))) >> TERM_SHIFT);
    end
  end

  hoh_chan_acc #(
      .WIDTH(SUM_W),
      .IN_W (ACC_W + 1)
  ) u_sum (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear_i(clear_i),
      .add_i  (term_valid_q),
      .value_i({1'b0, term_q}),
      .sum_o  (sum)
  );

  // the sum goes out in the power sums' width with the shift that fits it
  always_comb begin
    difference_shift_o = '0;
    for (int bit_index = ACC_W; bit_index < SUM_W; bit_index++) begin
      if (sum[bit_index]) difference_shift_o = 4'(bit_index - ACC_W + 1);
    end
    difference_o = ACC_W'(sum >> difference_shift_o);
  end


endmodule
