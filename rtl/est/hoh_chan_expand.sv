module hoh_chan_expand
  import hoh_pkg::*;
  import hoh_chan_pkg::*;
  import hoh_chan_tables_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic           item_valid_i,
    input  hoh_chan_item_t item_i,
    output logic           item_overflow_o,

    output logic                   grid_write_valid_o,
    output logic      [GRID_W-1:0] grid_write_grid_o,
    output logic      [ TAP_W-1:0] grid_write_index_o,
    output hoh_cplx_t              grid_write_value_o,
    output logic                   grid_done_o
);

  localparam int unsigned ITEM_QUEUE_DEPTH = 16;
  localparam int unsigned POINT_LATENCY = 4;
  localparam logic signed [SUBC_W:0] ONE = 1;

  logic           [$clog2(ITEM_QUEUE_DEPTH+1)-1:0] unused_level;
  logic                                            unused_fields;
  logic                                            queue_valid;
  logic                                            queue_pop;
  logic                                            queue_ready;
  hoh_chan_item_t                                  head;

  hoh_fifo #(
      .WIDTH($bits(hoh_chan_item_t)),
      .DEPTH(ITEM_QUEUE_DEPTH)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_i    (1'b0),
      .in_valid_i (item_valid_i),
      .in_ready_o (queue_ready),
      .in_data_i  (item_i),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (head),
      .level_o    (unused_level)
  );

  assign item_overflow_o = item_valid_i && !queue_ready;

  // subcarrier bounds of the item
  logic                        b1_valid_q;
  hoh_chan_item_t              b1_q;
  logic signed    [  SUBC_W:0] b1_low_q;
  logic signed    [  SUBC_W:0] b1_high_q;
  logic                        b2_valid_q;
  hoh_chan_item_t              b2_q;
  logic signed    [  SUBC_W:0] b2_first_q;
  logic signed    [  SUBC_W:0] b2_end_q;
  logic                        b1_advance;
  logic                        b2_advance;
  logic                        run_take;

  // run stage
  logic                        run_valid_q;
  hoh_chan_item_t              run_q;
  logic signed    [  SUBC_W:0] run_point_q;
  logic signed    [  SUBC_W:0] run_end_q;
  logic                        run_finishing;

  // subcarrier of the point, and the pilot in half subcarriers
  logic signed    [SUBC_W+2:0] run_k_q;
  logic signed    [SUBC_W+2:0] run_pilot_half_q;

  assign unused_fields = ^{run_q.carrier, run_q.lowest, run_q.highest, run_q.k};
  assign run_finishing = run_valid_q && (run_q.marker || run_point_q + ONE >= run_end_q);
  assign run_take = !run_valid_q || run_finishing;
  assign b2_advance = !b2_valid_q || run_take;
  assign b1_advance = !b1_valid_q || b2_advance;
  assign queue_pop = queue_valid && b1_advance;

  // ceil(x / 3) for every 8-bit x, indexed by its two's complement code
  localparam int unsigned THIRD_W = SUBC_W - 5;

  typedef logic [255:0][THIRD_W-1:0] third_table_t;

  function automatic third_table_t third_table();
    third_table_t table_value;
    for (int code = 0; code < 256; code++) begin
      int x;
      x = code < 128 ? code : code - 256;
      table_value[code] = THIRD_W'(x >= 0 ? (x + 2) / 3 : -((-x) / 3));
    end
    return table_value;
  endfunction

  localparam third_table_t THIRD_UP = third_table();

  // The value is split as 64 h + l = 3 (21 h) + (h + l), so only the small sum h + l is divided,
  // by a table, and no wide product lies on the path.
  function automatic logic signed [SUBC_W:0] ceil_third(logic signed [SUBC_W:0] value);
    logic signed [SUBC_W-6:0] high;
    logic        [       7:0] rest;
    high = value[SUBC_W:6];
    rest = 8'(high) + 8'(value[5:0]);
    return (SUBC_W + 1)'(high) * (SUBC_W + 1)'(21) + (SUBC_W + 1)'($signed(THIRD_UP[rest]));
  endfunction

  function automatic logic signed [SUBC_W:0] ceil_div(logic signed [SUBC_W:0] value,
                                                      logic [2:0] step);
    case (step)
      3'd1: return value;
      3'd2: return (value + ONE) >>> 1;
      3'd3: return ceil_third(value);
      default: return (value + 3) >>> 2;
    endcase
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b1_valid_q <= 1'b0;
      b1_q <= '0;
      b1_low_q <= '0;
      b1_high_q <= '0;
      b2_valid_q <= 1'b0;
      b2_q <= '0;
      b2_first_q <= '0;
      b2_end_q <= '0;
    end else begin
      if (b1_advance) begin
        b1_valid_q <= queue_pop;
        if (queue_pop) begin
          logic signed [SUBC_W:0] k;
          logic signed [SUBC_W:0] half;
          k = (SUBC_W + 1)'(head.k);
          half = (SUBC_W + 1)'(chan_half_band(head.bw));
          b1_q <= head;
          // the dc element has no subcarrier, so spans across it reach one further
          b1_low_q <= head.lowest ? -half :
              k - (SUBC_W + 1)'(3) - ((k >= 1 && k <= 3) ? (SUBC_W + 1)'(1) : '0);
          b1_high_q <= head.highest ? half + (SUBC_W + 1)'(1) :
              k + (SUBC_W + 1)'(3) + ((k >= -3 && k <= -1) ? (SUBC_W + 1)'(1) : '0);
        end
      end
      if (b2_advance) begin
        b2_valid_q <= b1_valid_q;
        if (b1_valid_q) begin
          logic [2:0] step;
          step = 3'(bw_cir_step(b1_q.bw));
          b2_q <= b1_q;
          b2_first_q <= ceil_div(b1_low_q, step);
          b2_end_q <= ceil_div(b1_high_q, step);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_valid_q <= 1'b0;
      run_q <= '0;
      run_point_q <= '0;
      run_end_q <= '0;
      run_k_q <= '0;
      run_pilot_half_q <= '0;
    end else if (run_take) begin
      logic signed [SUBC_W+2:0] pilot;
      pilot = (SUBC_W + 3)'(b2_q.k);
      run_valid_q <= b2_valid_q && (b2_q.marker || b2_first_q < b2_end_q);
      run_q <= b2_q;
      run_point_q <= b2_first_q;
      run_end_q <= b2_end_q;
      run_k_q <= (SUBC_W + 3)'(b2_first_q) * $signed((SUBC_W + 3)'(bw_cir_step(b2_q.bw)));
      run_pilot_half_q <= (pilot <<< 1) - (pilot > 0 ? (SUBC_W + 3)'(2) : '0);
    end else begin
      run_point_q <= run_point_q + ONE;
      run_k_q <= run_k_q + (SUBC_W + 3)'(bw_cir_step(run_q.bw));
    end
  end

  // interpolation weights in sixths of the pilot spacing
  logic                   p1_valid_q;
  logic      [GRID_W-1:0] p1_grid_q;
  logic      [ TAP_W-1:0] p1_index_q;
  logic      [       2:0] p1_weight_current_q;
  logic      [       2:0] p1_weight_side_q;
  hoh_cplx_t              p1_current_q;
  hoh_cplx_t              p1_side_q;
  hoh_bw_e                p1_bw_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
      p1_grid_q <= '0;
      p1_index_q <= '0;
      p1_weight_current_q <= '0;
      p1_weight_side_q <= '0;
      p1_current_q <= '0;
      p1_side_q <= '0;
      p1_bw_q <= BW_1M4;
    end else begin
      p1_valid_q <= run_valid_q && !run_q.marker;
      if (run_valid_q && !run_q.marker) begin
        logic signed [SUBC_W+2:0] point_half;
        logic signed [SUBC_W+2:0] distance;
        logic side_upper;
        logic [2:0] weight;
        point_half = (run_k_q <<< 1) - (run_k_q > 0 ? (SUBC_W + 3)'(2) : '0) -
            (run_k_q == 0 ? (SUBC_W + 3)'(1) : '0);
        distance = point_half - run_pilot_half_q;
        side_upper = distance >= 0;
        if (side_upper) weight = distance > 6 ? 3'd6 : 3'(distance);
        else weight = -distance > 6 ? 3'd6 : 3'(-distance);
        if (side_upper ? !run_q.upper_valid : !run_q.lower_valid) weight = '0;
        p1_grid_q <= run_q.grid;
        p1_index_q <= TAP_W'(run_point_q) & TAP_W'(bw_cir_points(run_q.bw) - 1);
        p1_weight_current_q <= 3'd6 - weight;
        p1_weight_side_q <= weight;
        p1_current_q <= run_q.current;
        p1_side_q <= side_upper ? run_q.upper : run_q.lower;
        p1_bw_q <= run_q.bw;
      end
    end
  end

  logic                       p2_valid_q;
  logic        [  GRID_W-1:0] p2_grid_q;
  logic        [   TAP_W-1:0] p2_index_q;
  logic signed [SAMPLE_W-1:0] p2_re_q;
  logic signed [SAMPLE_W-1:0] p2_im_q;
  logic        [SAMPLE_W-2:0] p2_gain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid_q <= 1'b0;
      p2_grid_q <= '0;
      p2_index_q <= '0;
      p2_re_q <= '0;
      p2_im_q <= '0;
      p2_gain_q <= '0;
    end else begin
      p2_valid_q <= p1_valid_q;
      if (p1_valid_q) begin
        logic signed [SAMPLE_W+3:0] sum_re;
        logic signed [SAMPLE_W+3:0] sum_im;
        sum_re = p1_current_q.re * $signed({1'b0, p1_weight_current_q}) +
            p1_side_q.re * $signed({1'b0, p1_weight_side_q});
        sum_im = p1_current_q.im * $signed({1'b0, p1_weight_current_q}) +
            p1_side_q.im * $signed({1'b0, p1_weight_side_q});
        p2_grid_q <= p1_grid_q;
        p2_index_q <= p1_index_q;
        p2_re_q <= SAMPLE_W'(sum_re >>> 3);
        p2_im_q <= SAMPLE_W'(sum_im >>> 3);
        p2_gain_q <= (SAMPLE_W - 1)'(chan_grid_gain(p1_bw_q));
      end
    end
  end

  // unit-pilot scale
  logic                         p3_valid_q;
  logic        [    GRID_W-1:0] p3_grid_q;
  logic        [     TAP_W-1:0] p3_index_q;
  logic signed [  SAMPLE_W+8:0] p3_re_low_q;
  logic signed [  SAMPLE_W+8:0] p3_im_low_q;
  logic signed [  SAMPLE_W+7:0] p3_re_high_q;
  logic signed [  SAMPLE_W+7:0] p3_im_high_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_valid_q <= 1'b0;
      p3_grid_q <= '0;
      p3_index_q <= '0;
      p3_re_low_q <= '0;
      p3_im_low_q <= '0;
      p3_re_high_q <= '0;
      p3_im_high_q <= '0;
    end else begin
      p3_valid_q <= p2_valid_q;
      if (p2_valid_q) begin
        p3_grid_q <= p2_grid_q;
        p3_index_q <= p2_index_q;
        // the gain, below 2^15, as two byte partials joined in the write stage
        p3_re_low_q <= p2_re_q * $signed({1'b0, p2_gain_q[7:0]});
        p3_im_low_q <= p2_im_q * $signed({1'b0, p2_gain_q[7:0]});
        p3_re_high_q <= p2_re_q * $signed({1'b0, p2_gain_q[SAMPLE_W-2:8]});
        p3_im_high_q <= p2_im_q * $signed({1'b0, p2_gain_q[SAMPLE_W-2:8]});
      end
    end
  end

  logic signed [2*SAMPLE_W-1:0] scaled_re;
  logic signed [2*SAMPLE_W-1:0] scaled_im;
  assign scaled_re = (2 * SAMPLE_W)'(p3_re_low_q) + ((2 * SAMPLE_W)'(p3_re_high_q) <<< 8);
  assign scaled_im = (2 * SAMPLE_W)'(p3_im_low_q) + ((2 * SAMPLE_W)'(p3_im_high_q) <<< 8);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_write_valid_o <= 1'b0;
      grid_write_grid_o  <= '0;
      grid_write_index_o <= '0;
      grid_write_value_o <= '0;
    end else begin
      grid_write_valid_o <= p3_valid_q;
      if (p3_valid_q) begin
        grid_write_grid_o <= p3_grid_q;
        grid_write_index_o <= p3_index_q;
        grid_write_value_o.re <= SAMPLE_W'((scaled_re + 32'sd16384) >>> 15);
        grid_write_value_o.im <= SAMPLE_W'((scaled_im + 32'sd16384) >>> 15);
      end
    end
  end

  // marker leaves once the points before it are written
  logic [POINT_LATENCY-1:0] marker_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_q <= '0;
    end else begin
      marker_q <= {marker_q[POINT_LATENCY-2:0], run_valid_q && run_q.marker};
    end
  end

  assign grid_done_o = marker_q[POINT_LATENCY-1];

endmodule
