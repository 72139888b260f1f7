module hoh_chan_spread (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        start_i,
    input  logic [29:0] weight_sum_i,
    input  logic [39:0] first_magnitude_i,
    input  logic [47:0] second_sum_i,
    output logic        spread_valid_o,
    output logic [15:0] spread_o
);

  // both moments over the weight, 16 fraction bits
  logic        mean_done;
  logic [27:0] mean_quotient;
  logic        square_done;
  logic [35:0] square_quotient;
  logic        mean_seen_q;
  logic        square_seen_q;
  logic [ 1:0] unused_busy;
  logic [ 1:0] unused_zero;
  logic        unused_root_busy;

  hoh_divider #(
      .NUM_W(40),
      .DEN_W(30),
      .QUO_W(28),
      .FRAC (16)
  ) u_mean (
      .clk          (clk),
      .rst_n        (rst_n),
      .start_i      (start_i),
      .numerator_i  (first_magnitude_i),
      .denominator_i(weight_sum_i),
      .busy_o       (unused_busy[0]),
      .done_o       (mean_done),
      .quotient_o   (mean_quotient),
      .by_zero_o    (unused_zero[0])
  );

  hoh_divider #(
      .NUM_W(48),
      .DEN_W(30),
      .QUO_W(36),
      .FRAC (16)
  ) u_square (
      .clk          (clk),
      .rst_n        (rst_n),
      .start_i      (start_i),
      .numerator_i  (second_sum_i),
      .denominator_i(weight_sum_i),
      .busy_o       (unused_busy[1]),
      .done_o       (square_done),
      .quotient_o   (square_quotient),
      .by_zero_o    (unused_zero[1])
  );

  // variance, with the square of the mean split over two stages
  logic [ 1:0][25:0] mean_product_q;
  logic [25:0]       mean_cross_q;
  logic [47:0]       mean_square_q;
  logic [35:0]       variance_q;
  logic [ 3:0]       settle_q;
  logic              root_start;
  logic              root_done;
  logic [17:0]       root;
  logic              empty_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mean_product_q <= '0;
      mean_cross_q <= '0;
      mean_square_q <= '0;
      variance_q <= '0;
    end else begin
      logic [13:0] high;
      logic [13:0] low;
      high = mean_quotient[27:14];
      low  = mean_quotient[13:0];
      mean_product_q[1] <= 26'(high) * 26'(high);
      mean_product_q[0] <= 26'(low) * 26'(low);
      mean_cross_q <= 26'(high) * 26'(low);
      mean_square_q <= (48'(mean_product_q[1]) << 28) + (48'(mean_cross_q) << 15) +
          48'(mean_product_q[0]);
      variance_q <= square_quotient > 36'(mean_square_q >> 16) ?
          square_quotient - 36'(mean_square_q >> 16) : '0;
    end
  end

  // the root starts once the variance pipeline has settled on both quotients
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mean_seen_q <= 1'b0;
      square_seen_q <= 1'b0;
      settle_q <= '0;
      empty_q <= 1'b0;
    end else begin
      if (start_i) begin
        mean_seen_q <= 1'b0;
        square_seen_q <= 1'b0;
        settle_q <= '0;
        empty_q <= weight_sum_i == '0;
      end else begin
        if (mean_done) mean_seen_q <= 1'b1;
        if (square_done) square_seen_q <= 1'b1;
        if (mean_seen_q && square_seen_q && settle_q != 4'd5) settle_q <= settle_q + 4'd1;
      end
    end
  end

  assign root_start = settle_q == 4'd4;

  hoh_sqrt #(
      .IN_W(36)
  ) u_root (
      .clk       (clk),
      .rst_n     (rst_n),
      .start_i   (root_start),
      .radicand_i(variance_q),
      .busy_o    (unused_root_busy),
      .done_o    (root_done),
      .root_o    (root)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spread_valid_o <= 1'b0;
      spread_o <= '0;
    end else begin
      spread_valid_o <= root_done;
      if (root_done) spread_o <= empty_q ? '0 : (root > 18'hffff ? 16'hffff : root[15:0]);
    end
  end

endmodule
