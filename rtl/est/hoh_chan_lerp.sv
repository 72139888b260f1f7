module hoh_chan_lerp
  import hoh_pkg::*;
  import hoh_chan_tables_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               start_i,
    input logic               sinr_i,
    input hoh_bw_e            bw_i,
    input logic signed [16:0] ratio_i,

    output logic signed [15:0] value_o
);

  localparam logic signed [16:0] LEAD_LAST = 17'sd4096;
  localparam logic signed [16:0] SINR_LAST = 17'sd8192;
  localparam logic signed [15:0] LEAD_HALF = 16'sd2048;

  typedef logic signed [15:0] entry_t;
  typedef entry_t [7:0] row_t;

  // Each table is read as a row of eight neighbouring entries and the entry is picked from the
  // row a cycle later, because a whole table in one cycle was built as a chain of over 70 gates.
  function automatic row_t lead_row(hoh_bw_e bw, logic [3:0] group);
    row_t row;
    for (int column = 0; column < 8; column++) row[column] = chan_lead(bw, {group, 3'(column)});
    return row;
  endfunction

  function automatic row_t sinr_row(logic [4:0] group);
    row_t row;
    for (int column = 0; column < 8; column++) row[column] = chan_sinr({group, 3'(column)});
    return row;
  endfunction

  // indices, rows, then the slope, then the sum: the value is ready four cycles after start
  hoh_bw_e            bw_q;
  logic               sinr_q;
  logic        [ 7:0] index_q;
  logic        [ 7:0] next_q;
  row_t               low_row_q;
  row_t               high_row_q;
  logic        [ 2:0] low_column_q;
  logic        [ 2:0] high_column_q;
  logic        [ 5:0] fraction_q;
  logic               direct_q;
  logic signed [15:0] direct_value_q;
  logic signed [23:0] slope_q;
  logic signed [15:0] base_q;
  logic               direct_slope_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bw_q <= BW_1M4;
      sinr_q <= 1'b0;
      index_q <= '0;
      next_q <= '0;
      low_row_q <= '0;
      high_row_q <= '0;
      low_column_q <= '0;
      high_column_q <= '0;
      fraction_q <= '0;
      direct_q <= 1'b0;
      direct_value_q <= '0;
      slope_q <= '0;
      base_q <= '0;
      direct_slope_q <= 1'b0;
      value_o <= '0;
    end else begin
      entry_t low;
      entry_t high;

      if (start_i) begin
        logic signed [16:0] floored;
        floored = ratio_i + 17'(SINR_FLOOR_DB);
        bw_q <= bw_i;
        sinr_q <= sinr_i;
        fraction_q <= ratio_i[5:0];
        if (sinr_i) begin
          index_q <= 8'(ratio_i[13:6]);
          next_q <= 8'(ratio_i[13:6]) + 8'd1;
          direct_q <= ratio_i < 0 || ratio_i >= SINR_LAST;
          direct_value_q <= ratio_i >= SINR_LAST ? (ratio_i > 17'sd32767 ? 16'sd32767 : 16'(ratio_i)) :
              (floored < -17'sd32767 ? -16'sd32767 : 16'(floored));
        end else begin
          index_q <= ratio_i < 0 ? '0 : {1'b0, ratio_i[12:6]};
          next_q <= ratio_i < 0 ? '0 : {1'b0, ratio_i[12:6] + 7'd1};
          direct_q <= ratio_i >= LEAD_LAST;
          direct_value_q <= LEAD_HALF;
          if (ratio_i < 0) fraction_q <= '0;
        end
      end

      // table rows
      if (sinr_q) begin
        low_row_q  <= sinr_row(index_q[7:3]);
        high_row_q <= sinr_row(next_q[7:3]);
      end else begin
        low_row_q  <= lead_row(bw_q, index_q[6:3]);
        high_row_q <= lead_row(bw_q, next_q[6:3]);
      end
      low_column_q  <= index_q[2:0];
      high_column_q <= next_q[2:0];

      // entries and slope
      low = low_row_q[low_column_q];
      high = high_row_q[high_column_q];
      slope_q <= (24'(high) - 24'(low)) * $signed({18'd0, fraction_q});
      base_q <= direct_q ? direct_value_q : low;
      direct_slope_q <= direct_q;
      value_o <= direct_slope_q ? base_q : base_q + 16'(slope_q >>> 6);
    end
  end

endmodule
