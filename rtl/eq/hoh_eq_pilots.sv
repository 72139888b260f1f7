module hoh_eq_pilots
  import hoh_pkg::*;
  import hoh_chan_pkg::hoh_chan_ls_t;
  import hoh_eq_pkg::*;
  import hoh_eq_tables_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input hoh_bw_e bw_i,

    // pilots of the reference symbol being captured, and its pilot buffer
    input logic                      ls_hit_i,
    // verilator lint_off UNUSEDSIGNAL
    input hoh_chan_ls_t              ls_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic         [PBUF_W-1:0] pbuf_i,
    input logic                      complete_i,

    input  hoh_eq_sinr_hist_t sinr_hist_i,
    output logic              sinr_settle_o,

    // pilot store writes, bank {antenna, port, parity}
    output logic                         pilot_wr_en_o,
    output logic      [             2:0] pilot_wr_bank_o,
    output logic      [PILOT_ADDR_W-1:0] pilot_wr_addr_o,
    output hoh_cplx_t                    pilot_wr_data_o,

    output hoh_eq_pbuf_t [NUM_PBUFS-1:0] pbuf_o,
    output logic                         power_valid_o
);

  localparam int unsigned POWER_W = 44;
  localparam int unsigned HALF_W = INDEX_W / 2;
  // a record is late for a window by at most 2^16 samples
  localparam int unsigned LATE_W = 16;

  // pilot power, aligned across antennas, then in dB
  // The block exponent is left out of the conversion, because with it a strong channel reads
  // above the top of the dB range. The reader adds it back from the pilot buffer exponents.
  localparam int unsigned HIGH_W = POWER_W - 32;
  logic [1:0][31:0] power_low_q;
  logic [1:0] power_carry_q;
  logic [1:0][HIGH_W-1:0] power_high_q;
  logic [1:0][POWER_W-1:0] power;
  logic power_start_q;
  logic [39:0] power_sum;
  logic power_sum_valid_q;
  logic signed [15:0] power_db;

  hoh_db_conv #(
      .IN_W(40)
  ) u_power_db (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid_i   (power_sum_valid_q),
      .in_value_i   (power_sum),
      .in_exponent_i(8'(POWER_W - 39)),
      .out_valid_o  (power_valid_o),
      .out_db_o     (power_db)
  );

  // sinr of the last measured record out by the end of this reference window
  // The newest record came out after the window when its last_index is at or after
  // X = start + N - L, and then by less than 2^16 samples. X is formed in halves from the window's
  // first pilots, with X and X + 2^24 in the high half, so the compare is one 24-bit subtraction.
  // A record that has counted once is marked settled and never compared again.
  logic [HALF_W+1:0] reach_low_q;
  logic [HALF_W-1:0] reach_start_q;
  logic [HALF_W-1:0] reach_high_q;
  logic [HALF_W-1:0] reach_next_q;
  logic [HALF_W:0] late_low;
  logic [HALF_W-1:0] newest_high;
  logic newest_late;
  logic signed [DB_W-1:0] sinr_chosen;

  always_ff @(posedge clk) begin
    if (ls_hit_i && ls_i.first) begin
      reach_low_q <= {2'b00, ls_i.job.start_index[HALF_W-1:0]} + (HALF_W + 2)'(bw_fft_points(bw_i)) -
          (HALF_W + 2)'(eq_record_lag(bw_i));
      reach_start_q <= ls_i.job.start_index[INDEX_W-1:HALF_W];
    end
    reach_high_q <= reach_start_q + {{(HALF_W - 2) {reach_low_q[HALF_W+1]}}, reach_low_q[HALF_W+1:HALF_W]};
    reach_next_q <= reach_start_q + {{(HALF_W - 2) {reach_low_q[HALF_W+1]}}, reach_low_q[HALF_W+1:HALF_W]} +
        HALF_W'(1);
  end

  assign late_low = {1'b0, sinr_hist_i.newest_index[HALF_W-1:0]} - {1'b0, reach_low_q[HALF_W-1:0]};
  assign newest_high = sinr_hist_i.newest_index[INDEX_W-1:HALF_W];
  assign newest_late = !sinr_hist_i.newest_settled && late_low[HALF_W-1:LATE_W] == '0 &&
      newest_high == (late_low[HALF_W] ? reach_next_q : reach_high_q);

  always_comb begin
    if (sinr_hist_i.newest_valid && !newest_late) sinr_chosen = sinr_hist_i.newest_sinr;
    else if (sinr_hist_i.newest_valid && sinr_hist_i.older_valid) sinr_chosen = sinr_hist_i.older_sinr;
    else sinr_chosen = SINR_DEFAULT;
  end

  assign sinr_settle_o = power_valid_o && sinr_hist_i.newest_valid && !newest_late;

  // pilot writes, exponents, offsets and power sums
  // A pilot is registered before it is squared, so no multiplier follows the input port. Its
  // square is registered as the partials of both parts' bytes, joined in the add into the sums a
  // cycle later.
  hoh_cplx_t square_pilot_q;
  logic [1:0] square_start_q;
  logic [1:0] square_add_q;
  logic complete_q;

  // square partials, high and low byte squares and the cross products of the bytes
  logic signed [7:0] re_high;
  logic signed [7:0] im_high;
  logic [7:0] re_low;
  logic [7:0] im_low;
  logic [15:0] re_high_square;
  logic [15:0] im_high_square;
  logic signed [16:0] re_middle;
  logic signed [16:0] im_middle;
  logic [16:0] re_low_square;
  logic [16:0] im_low_square;
  logic [15:0] partial_high_q;
  logic signed [16:0] partial_middle_q;
  logic [16:0] partial_low_q;
  logic [1:0] partial_start_q;
  logic [1:0] partial_add_q;

  assign re_high = square_pilot_q.re[15:8];
  assign im_high = square_pilot_q.im[15:8];
  assign re_low = square_pilot_q.re[7:0];
  assign im_low = square_pilot_q.im[7:0];
  assign re_high_square = 16'(re_high * re_high);
  assign im_high_square = 16'(im_high * im_high);
  assign re_middle = 17'(re_high * $signed({1'b0, re_low}));
  assign im_middle = 17'(im_high * $signed({1'b0, im_low}));
  assign re_low_square = 17'(re_low * re_low);
  assign im_low_square = 17'(im_low * im_low);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_start_q <= '0;
      square_add_q <= '0;
      partial_start_q <= '0;
      partial_add_q <= '0;
    end else begin
      for (int antenna = 0; antenna < 2; antenna++) begin
        square_start_q[antenna] <= ls_hit_i && ls_i.job.antenna == 1'(antenna) && ls_i.first;
        square_add_q[antenna] <= ls_hit_i && ls_i.job.antenna == 1'(antenna) && !ls_i.first;
      end
      partial_start_q <= square_start_q;
      partial_add_q <= square_add_q;
    end
  end

  always_ff @(posedge clk) begin
    if (ls_hit_i) begin
      square_pilot_q <= ls_i.pilot_valid ? ls_i.pilot.value : '0;
    end
    if (square_start_q != '0 || square_add_q != '0) begin
      partial_high_q <= re_high_square + im_high_square;
      partial_middle_q <= re_middle + im_middle;
      partial_low_q <= re_low_square + im_low_square;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilot_wr_en_o <= 1'b0;
    end else begin
      pilot_wr_en_o <= ls_hit_i && ls_i.pilot_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ls_hit_i && ls_i.pilot_valid) begin
      pilot_wr_bank_o <= {ls_i.job.antenna, ls_i.pilot.port, ls_i.pilot.m[0]};
      pilot_wr_addr_o <= pbuf_base(pbuf_i) + PILOT_ADDR_W'(ls_i.pilot.m >> 1);
      pilot_wr_data_o <= ls_i.pilot.value;
    end
  end

  always_ff @(posedge clk) begin
    if (ls_hit_i) begin
      if (ls_i.first) pbuf_o[pbuf_i].exponent[ls_i.job.antenna] <= ls_i.job.exponent;
      if (ls_i.pilot_valid) pbuf_o[pbuf_i].offset[ls_i.pilot.port] <= ls_i.pilot.offset;
    end
    // Each antenna adds to its own sum, in 32 low bits whose carry is owed to the high bits
    // until the next pilot, so no carry chain is longer than 32 bits. A square is at most 2^31,
    // so the first pilot's add into a cleared sum leaves no carry.
    for (int antenna = 0; antenna < 2; antenna++) begin
      if (partial_start_q[antenna] || partial_add_q[antenna]) begin
        logic [32:0] low_sum;
        low_sum = {1'b0, partial_start_q[antenna] ? 32'd0 : power_low_q[antenna]} +
            {1'b0, partial_high_q, 16'd0} +
            {{7{partial_middle_q[16]}}, partial_middle_q, 9'd0} +
            {16'd0, partial_low_q};
        power_low_q[antenna] <= low_sum[31:0];
        power_carry_q[antenna] <= low_sum[32];
        power_high_q[antenna] <= partial_start_q[antenna] ? '0 :
            power_high_q[antenna] + HIGH_W'(power_carry_q[antenna]);
      end
    end
    if (power_valid_o) begin
      pbuf_o[pbuf_i].power_db <= power_db - $signed(eq_count_db(bw_i));
      pbuf_o[pbuf_i].sinr_db  <= sinr_chosen;
    end
  end

  // sum of both antennas: order and shift from the exponents while the last square is joined,
  // then the alignment with both sums of the high halves, then the add of the low halves on the
  // way into the dB conversion
  logic power_join_q;
  logic power_order_q;
  logic [5:0] power_shift_q;
  localparam int unsigned SUM_HIGH_W = POWER_W - 31;
  logic [POWER_W:0] power_larger;
  logic [POWER_W:0] power_smaller;
  logic [31:0] power_larger_q;
  logic [31:0] power_smaller_q;
  logic [SUM_HIGH_W-1:0] sum_high_q;
  logic [SUM_HIGH_W-1:0] sum_high_carry_q;
  // verilator lint_off UNUSEDSIGNAL
  logic [32:0] sum_low;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    for (int antenna = 0; antenna < 2; antenna++) begin
      power[antenna] = {
        power_high_q[antenna] + HIGH_W'(power_carry_q[antenna]), power_low_q[antenna]
      };
    end
    power_larger = (POWER_W + 1)'(power_order_q ? power[0] : power[1]);
    power_smaller = (POWER_W + 1)'(power_order_q ? power[1] : power[0]) >> power_shift_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      complete_q <= 1'b0;
      power_join_q <= 1'b0;
      power_start_q <= 1'b0;
      power_sum_valid_q <= 1'b0;
    end else begin
      complete_q <= ls_hit_i && complete_i;
      power_join_q <= complete_q;
      power_start_q <= power_join_q;
      power_sum_valid_q <= power_start_q;
    end
  end

  always_ff @(posedge clk) begin
    if (complete_q) begin
      hoh_eq_exp_t exp0;
      hoh_eq_exp_t exp1;
      logic [HEXP_W:0] difference;
      exp0 = pbuf_o[pbuf_i].exponent[0];
      exp1 = pbuf_o[pbuf_i].exponent[1];
      power_order_q <= exp0 >= exp1;
      difference = exp0 >= exp1 ? (HEXP_W + 1)'(exp0 - exp1) : (HEXP_W + 1)'(exp1 - exp0);
      power_shift_q <= difference > (HEXP_W + 1)'(31) ? 6'd63 : {difference[4:0], 1'b0};
    end
    // The high halves are summed with and without the low carry here, so that the low add alone
    // lies before the dB conversion.
    if (power_start_q) begin
      power_larger_q <= power_larger[31:0];
      power_smaller_q <= power_smaller[31:0];
      sum_high_q <= power_larger[POWER_W:32] + power_smaller[POWER_W:32];
      sum_high_carry_q <= power_larger[POWER_W:32] + power_smaller[POWER_W:32] + SUM_HIGH_W'(1);
    end
  end

  assign sum_low = {1'b0, power_larger_q} + {1'b0, power_smaller_q};
  assign power_sum = {sum_low[32] ? sum_high_carry_q : sum_high_q, sum_low[31:POWER_W-39]};

endmodule
