module hoh_chan_fraction
  import hoh_pkg::*;
  import hoh_chan_pkg::*;
  import hoh_chan_tables_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                         start_i,
    input hoh_bw_e                      bw_i,
    input logic        [PDP_WORD_W-1:0] left_i,
    input logic        [PDP_WORD_W-1:0] centre_i,
    input logic        [PDP_WORD_W-1:0] right_i,
    input logic signed [       TAP_W:0] first_tap_i,
    input logic signed [          15:0] lead_i,

    output logic                     done_o,
    output logic signed [TAP_W+13:0] timing_o,
    output logic signed [      15:0] timing_code_o
);

  // parabola vertex 0.5 (R - L) / (2C - L - R) by the sequential divider
  logic [  PDP_WORD_W:0] numerator;
  logic [PDP_WORD_W+2:0] denominator;
  logic                  up;
  logic [          12:0] quotient;
  logic                  unused_busy;
  logic                  unused_zero;

  always_comb begin
    logic [PDP_WORD_W+2:0] twice;
    up = right_i > left_i;
    numerator = up ? (PDP_WORD_W + 1)'(right_i - left_i) : (PDP_WORD_W + 1)'(left_i - right_i);
    twice = (PDP_WORD_W + 3)'(centre_i) << 1;
    denominator = (twice - (PDP_WORD_W + 3)'(left_i) - (PDP_WORD_W + 3)'(right_i)) << 1;
  end

  hoh_divider #(
      .NUM_W(PDP_WORD_W + 1),
      .DEN_W(PDP_WORD_W + 3),
      .QUO_W(13),
      .FRAC (12)
  ) u_divider (
      .clk          (clk),
      .rst_n        (rst_n),
      .start_i      (start_i),
      .numerator_i  (numerator),
      .denominator_i(denominator),
      .busy_o       (unused_busy),
      .done_o       (done_o),
      .quotient_o   (quotient),
      .by_zero_o    (unused_zero)
  );

  typedef logic signed [15:0] entry_t;
  typedef entry_t [7:0] row_t;

  // The table is read as a row of eight neighbouring entries and the entry is picked from the
  // row a cycle later, because a whole table in one cycle was built as a chain of over 70 gates.
  function automatic row_t bias_row(hoh_bw_e bw, logic [3:0] group);
    row_t row;
    for (int column = 0; column < 8; column++) row[column] = chan_bias(bw, {group, 3'(column)});
    return row;
  endfunction

  // The taps and the quotient hold still from the divider's done until the measurement is
  // reported at least twelve cycles later, so the bias correction runs free over eight stages.
  // The bandwidth is held from the start, so the table is read from registers of its own.
  hoh_bw_e                  bw_q;
  logic                     up_q;
  logic                     flat_q;
  logic signed [      13:0] raw_q;
  logic signed [      13:0] raw_index_q;
  logic        [       6:0] index_q;
  logic        [       6:0] next_q;
  logic        [       5:0] step_index_q;
  logic signed [      13:0] raw_row_q;
  row_t                     low_row_q;
  row_t                     high_row_q;
  logic        [       2:0] low_column_q;
  logic        [       2:0] high_column_q;
  logic        [       5:0] step_row_q;
  logic signed [      13:0] raw_entry_q;
  logic signed [      15:0] low_entry_q;
  logic signed [      15:0] high_entry_q;
  logic        [       5:0] step_q;
  logic signed [      13:0] raw_slope_q;
  logic signed [      15:0] low_slope_q;
  logic signed [      23:0] slope_q;
  logic signed [      15:0] centred_q;
  logic signed [TAP_W+13:0] timing_q;
  logic signed [      15:0] timing_code_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bw_q <= BW_1M4;
      up_q <= 1'b0;
      flat_q <= 1'b1;
      raw_q <= '0;
      raw_index_q <= '0;
      index_q <= '0;
      next_q <= '0;
      step_index_q <= '0;
      raw_row_q <= '0;
      low_row_q <= '0;
      high_row_q <= '0;
      low_column_q <= '0;
      high_column_q <= '0;
      step_row_q <= '0;
      raw_entry_q <= '0;
      low_entry_q <= '0;
      high_entry_q <= '0;
      step_q <= '0;
      raw_slope_q <= '0;
      low_slope_q <= '0;
      slope_q <= '0;
      centred_q <= '0;
      timing_q <= '0;
      timing_code_q <= '0;
    end else begin
      logic [12:0] position;
      logic signed [TAP_W+15:0] rounded;

      if (start_i) bw_q <= bw_i;

      // signed raw offset
      up_q   <= up;
      flat_q <= denominator == '0;
      if (flat_q) raw_q <= '0;
      else if (up_q) raw_q <= $signed({1'b0, quotient});
      else raw_q <= -$signed({1'b0, quotient});

      // bias table indices, rows, then entries
      position = 13'(raw_q + 14'sd2048);
      raw_index_q <= raw_q;
      index_q <= position[12:6];
      next_q <= position[12:6] == 7'd64 ? 7'd64 : position[12:6] + 7'd1;
      step_index_q <= position[5:0];

      raw_row_q <= raw_index_q;
      low_row_q <= bias_row(bw_q, index_q[6:3]);
      high_row_q <= bias_row(bw_q, next_q[6:3]);
      low_column_q <= index_q[2:0];
      high_column_q <= next_q[2:0];
      step_row_q <= step_index_q;

      raw_entry_q <= raw_row_q;
      low_entry_q <= low_row_q[low_column_q];
      high_entry_q <= high_row_q[high_column_q];
      step_q <= step_row_q;

      // linear interpolation between entries
      raw_slope_q <= raw_entry_q;
      low_slope_q <= low_entry_q;
      slope_q <= (24'(high_entry_q) - 24'(low_entry_q)) * $signed({18'd0, step_q});
      centred_q <= 16'(raw_slope_q) + low_slope_q + 16'(slope_q >>> 6);

      // earlier of the two fractions, 1/256 sample
      timing_q <= ((TAP_W + 14)'(first_tap_i) <<< 12) +
          (TAP_W + 14)'(lead_i < centred_q ? lead_i : centred_q);
      rounded = ((TAP_W + 16)'(timing_q) + (TAP_W + 16)'(8)) >>> 4;
      if (rounded > 32767) timing_code_q <= 16'sd32767;
      else if (rounded < -32768) timing_code_q <= -16'sd32768;
      else timing_code_q <= 16'(rounded);
    end
  end

  assign timing_o = timing_q;
  assign timing_code_o = timing_code_q;

endmodule
