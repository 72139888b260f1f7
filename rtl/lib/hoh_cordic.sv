module hoh_cordic
  import hoh_lib_tables_pkg::*;
#(
    parameter int unsigned IN_W    = 24,
    parameter int unsigned ANGLE_W = 16,
    parameter int unsigned TAG_W   = 1,
    parameter bit          SPLIT   = 1'b0
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid_i,
    input  logic                      in_vector_i,
    input  logic signed [   IN_W-1:0] in_x_i,
    input  logic signed [   IN_W-1:0] in_y_i,
    input  logic signed [ANGLE_W-1:0] in_angle_i,
    input  logic        [  TAG_W-1:0] in_tag_i,
    output logic                      out_valid_o,
    output logic signed [     IN_W:0] out_x_o,
    output logic signed [     IN_W:0] out_y_o,
    output logic signed [ANGLE_W-1:0] out_angle_o,
    output logic        [  TAG_W-1:0] out_tag_o
);

  // Iterations run to the precision of the data. The angle path keeps that precision too even
  // for a short ANGLE_W, because a rotation whose residual angle is lost keeps turning one way.
  localparam int unsigned ITER = IN_W + 2;
  localparam int unsigned GUARD = $clog2(ITER) + 2;
  localparam int unsigned XW = IN_W + 2 + GUARD;
  localparam int unsigned ZGUARD = $clog2(ITER) + 1;
  localparam int unsigned ZW = (ANGLE_W > ITER ? ANGLE_W : ITER) + ZGUARD;
  localparam int unsigned ZEXTRA = ZW - ANGLE_W;

  // gain constant and its signed digits
  localparam int unsigned GAIN_FRAC = IN_W + GUARD + 2 < CORDIC_INV_GAIN_FRAC ?
      IN_W + GUARD + 2 : CORDIC_INV_GAIN_FRAC;
  localparam int unsigned ACC_GUARD = 3;
  localparam int unsigned AW = XW + ACC_GUARD;

  function automatic longint unsigned gain_constant();
    int unsigned shift = CORDIC_INV_GAIN_FRAC - GAIN_FRAC;
    longint unsigned full = 64'(CORDIC_INV_GAIN);
    if (shift == 0) begin
      return full;
    end
    return (full + (64'd1 << (shift - 1))) >> shift;
  endfunction

  // n-th nonzero digit of the canonical signed digit form: position, or -1 for none, and sign
  function automatic int csd_position(int unsigned n);
    longint unsigned value = gain_constant();
    int unsigned found = 0;
    for (int k = 0; k < 64; k++) begin
      if (value[0]) begin
        if (found == n) begin
          return k;
        end
        found++;
        value = value[1] ? value + 64'd1 : value - 64'd1;
      end
      value = value >> 1;
    end
    return -1;
  endfunction

  function automatic bit csd_negative(int unsigned n);
    longint unsigned value = gain_constant();
    int unsigned found = 0;
    for (int k = 0; k < 64; k++) begin
      if (value[0]) begin
        if (found == n) begin
          return value[1];
        end
        found++;
        value = value[1] ? value + 64'd1 : value - 64'd1;
      end
      value = value >> 1;
    end
    return 1'b0;
  endfunction

  function automatic int unsigned csd_terms();
    int unsigned n = 0;
    while (csd_position(
        n
    ) >= 0) begin
      n++;
    end
    return n;
  endfunction

  localparam int unsigned GAIN_TERMS = csd_terms();
  localparam int unsigned GAIN_STAGES = (GAIN_TERMS + 1) / 2;

  // SPLIT gives each micro-rotation two stages, the lower and the upper half of its adds
  localparam int unsigned STEP = SPLIT ? 2 : 1;
  localparam int unsigned LOW_W = XW / 2;
  localparam int unsigned Z_LOW_W = ZW / 2;
  localparam int unsigned PRE_STAGES = 3;
  localparam int unsigned FIRST_GAIN = PRE_STAGES + STEP * ITER;
  localparam int unsigned LATENCY = PRE_STAGES + STEP * ITER + GAIN_STAGES + 1;

  function automatic logic [ZW-1:0] atan_step(logic [5:0] i);
    logic [CORDIC_ATAN_FRAC-1:0] full = CORDIC_ATAN_TURN[i];
    logic [CORDIC_ATAN_FRAC-1:0] half = CORDIC_ATAN_FRAC'(1) << (CORDIC_ATAN_FRAC - ZW - 1);
    return ZW'((full + half) >> (CORDIC_ATAN_FRAC - ZW));
  endfunction

  if (ANGLE_W < 3 || ZW >= CORDIC_ATAN_FRAC || ITER > CORDIC_ATAN_ENTRIES) begin : g_bad_width
    $error("hoh_cordic: IN_W or ANGLE_W out of range");
  end

  // control pipeline
  logic             valid_q [LATENCY];
  logic             vector_q[LATENCY];
  logic [TAG_W-1:0] tag_q   [LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q[0] <= 1'b0;
    end else begin
      valid_q[0] <= in_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_i) begin
      vector_q[0] <= in_vector_i;
      tag_q[0] <= in_tag_i;
    end
  end

  for (genvar s = 1; s < LATENCY; s++) begin : g_ctrl
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[s] <= 1'b0;
      end else begin
        valid_q[s] <= valid_q[s-1];
      end
    end

    always_ff @(posedge clk) begin
      if (valid_q[s-1]) begin
        vector_q[s] <= vector_q[s-1];
        tag_q[s] <= tag_q[s-1];
      end
    end
  end

  // input register
  logic signed [   IN_W-1:0] x_in_q;
  logic signed [   IN_W-1:0] y_in_q;
  logic signed [ANGLE_W-1:0] angle_in_q;

  always_ff @(posedge clk) begin
    if (in_valid_i) begin
      x_in_q <= in_x_i;
      y_in_q <= in_y_i;
      angle_in_q <= in_angle_i;
    end
  end

  // quadrant choice
  // The vector is turned by -quadrant quarter turns into the sector within 1/8 turn of the
  // positive x axis. Vectoring starts the angle at the turn taken away, rotation keeps the
  // remainder of its angle.
  logic signed [  IN_W:0] sector_sum;
  logic signed [  IN_W:0] sector_diff;
  logic        [     1:0] rotate_quadrant;
  logic        [     1:0] quadrant;
  logic        [  ZW-1:0] z_start;
  logic        [     1:0] quadrant_q;
  logic signed [IN_W-1:0] x_pre_q;
  logic signed [IN_W-1:0] y_pre_q;
  logic        [  ZW-1:0] z_pre_q;

  assign sector_sum = (IN_W + 1)'(x_in_q) + (IN_W + 1)'(y_in_q);
  assign sector_diff = (IN_W + 1)'(x_in_q) - (IN_W + 1)'(y_in_q);
  assign rotate_quadrant = angle_in_q[ANGLE_W-1-:2] + 2'(angle_in_q[ANGLE_W-3]);

  always_comb begin
    if (vector_q[0]) begin
      quadrant = {sector_sum[IN_W], sector_sum[IN_W] ^ sector_diff[IN_W]};
      z_start  = {quadrant, {(ZW - 2) {1'b0}}};
    end else begin
      quadrant = 2'd0 - rotate_quadrant;
      z_start  = {{2{angle_in_q[ANGLE_W-3]}}, angle_in_q[ANGLE_W-3:0], {ZEXTRA{1'b0}}};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      quadrant_q <= quadrant;
      x_pre_q <= x_in_q;
      y_pre_q <= y_in_q;
      z_pre_q <= z_start;
    end
  end

  // quarter-turn pre-rotation
  logic signed [IN_W:0] swap_x;
  logic signed [IN_W:0] swap_y;
  logic signed [IN_W:0] turn_x;
  logic signed [IN_W:0] turn_y;
  logic signed [XW-1:0] x_iter_q[ITER+1];
  logic signed [XW-1:0] y_iter_q[ITER+1];
  logic        [ZW-1:0] z_iter_q[ITER+1];

  assign swap_x = quadrant_q[0] ? (IN_W + 1)'(y_pre_q) : (IN_W + 1)'(x_pre_q);
  assign swap_y = quadrant_q[0] ? (IN_W + 1)'(x_pre_q) : (IN_W + 1)'(y_pre_q);

  assign turn_x = quadrant_q[1] ? -swap_x : swap_x;
  assign turn_y = (quadrant_q[0] ^ quadrant_q[1]) ? -swap_y : swap_y;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      x_iter_q[0] <= XW'(turn_x) <<< GUARD;
      y_iter_q[0] <= XW'(turn_y) <<< GUARD;
      z_iter_q[0] <= z_pre_q;
    end
  end

  // micro-rotations
  for (genvar i = 0; i < ITER; i++) begin : g_iter
    localparam logic [ZW-1:0] ATAN = atan_step(i);
    localparam int unsigned STAGE = PRE_STAGES + STEP * i - 1;

    logic                 counter_clockwise;
    logic signed [XW-1:0] x_shift;
    logic signed [XW-1:0] y_shift;

    assign counter_clockwise = vector_q[STAGE] ? y_iter_q[i][XW-1] : !z_iter_q[i][ZW-1];
    assign x_shift = x_iter_q[i] >>> i;
    assign y_shift = y_iter_q[i] >>> i;

    if (SPLIT) begin : g_split
      // a subtract adds the complement with a carry in
      logic [        XW-1:0] x_operand;
      logic [        XW-1:0] y_operand;
      logic [        ZW-1:0] z_operand;
      logic [       LOW_W:0] x_low_q;
      logic [       LOW_W:0] y_low_q;
      logic [     Z_LOW_W:0] z_low_q;
      logic [  XW-LOW_W-1:0] x_high_q;
      logic [  XW-LOW_W-1:0] y_high_q;
      logic [ZW-Z_LOW_W-1:0] z_high_q;
      logic [  XW-LOW_W-1:0] x_operand_high_q;
      logic [  XW-LOW_W-1:0] y_operand_high_q;
      logic [ZW-Z_LOW_W-1:0] z_operand_high_q;

      assign x_operand = counter_clockwise ? ~y_shift : y_shift;
      assign y_operand = counter_clockwise ? x_shift : ~x_shift;
      assign z_operand = counter_clockwise ? ~ATAN : ATAN;

      always_ff @(posedge clk) begin
        if (valid_q[STAGE]) begin
          x_low_q <= {1'b0, x_iter_q[i][LOW_W-1:0]} + {1'b0, x_operand[LOW_W-1:0]} +
              (LOW_W + 1)'(counter_clockwise);
          y_low_q <= {1'b0, y_iter_q[i][LOW_W-1:0]} + {1'b0, y_operand[LOW_W-1:0]} +
              (LOW_W + 1)'(!counter_clockwise);
          z_low_q <= {1'b0, z_iter_q[i][Z_LOW_W-1:0]} + {1'b0, z_operand[Z_LOW_W-1:0]} +
              (Z_LOW_W + 1)'(counter_clockwise);
          x_high_q <= x_iter_q[i][XW-1:LOW_W];
          y_high_q <= y_iter_q[i][XW-1:LOW_W];
          z_high_q <= z_iter_q[i][ZW-1:Z_LOW_W];
          x_operand_high_q <= x_operand[XW-1:LOW_W];
          y_operand_high_q <= y_operand[XW-1:LOW_W];
          z_operand_high_q <= z_operand[ZW-1:Z_LOW_W];
        end
      end

      always_ff @(posedge clk) begin
        if (valid_q[STAGE+1]) begin
          x_iter_q[i+1] <= {
            x_high_q + x_operand_high_q + (XW - LOW_W)'(x_low_q[LOW_W]), x_low_q[LOW_W-1:0]
          };
          y_iter_q[i+1] <= {
            y_high_q + y_operand_high_q + (XW - LOW_W)'(y_low_q[LOW_W]), y_low_q[LOW_W-1:0]
          };
          z_iter_q[i+1] <= {
            z_high_q + z_operand_high_q + (ZW - Z_LOW_W)'(z_low_q[Z_LOW_W]), z_low_q[Z_LOW_W-1:0]
          };
        end
      end
    end else begin : g_whole
      always_ff @(posedge clk) begin
        if (valid_q[STAGE]) begin
          if (counter_clockwise) begin
            x_iter_q[i+1] <= x_iter_q[i] - y_shift;
            y_iter_q[i+1] <= y_iter_q[i] + x_shift;
            z_iter_q[i+1] <= z_iter_q[i] - ATAN;
          end else begin
            x_iter_q[i+1] <= x_iter_q[i] + y_shift;
            y_iter_q[i+1] <= y_iter_q[i] - x_shift;
            z_iter_q[i+1] <= z_iter_q[i] + ATAN;
          end
        end
      end
    end
  end

  // gain removal by shift and add
  logic signed [XW-1:0] x_gain_q[GAIN_STAGES];
  logic signed [XW-1:0] y_gain_q[GAIN_STAGES];
  logic        [ZW-1:0] z_gain_q[GAIN_STAGES];
  logic signed [AW-1:0] x_sum_q [GAIN_STAGES];
  logic signed [AW-1:0] y_sum_q [GAIN_STAGES];

  for (genvar g = 0; g < GAIN_STAGES; g++) begin : g_gain
    localparam int FIRST_SHIFT = GAIN_FRAC - csd_position(2 * g);
    localparam bit FIRST_NEGATIVE = csd_negative(2 * g);
    localparam bit HAS_SECOND = 2 * g + 1 < GAIN_TERMS;
    localparam int SECOND_SHIFT = HAS_SECOND ? GAIN_FRAC - csd_position(2 * g + 1) : 0;
    localparam bit SECOND_NEGATIVE = csd_negative(2 * g + 1);

    logic signed [XW-1:0] x_prev;
    logic signed [XW-1:0] y_prev;
    logic        [ZW-1:0] z_prev;
    logic signed [AW-1:0] x_sum_prev;
    logic signed [AW-1:0] y_sum_prev;
    logic signed [AW-1:0] x_wide;
    logic signed [AW-1:0] y_wide;
    logic signed [AW-1:0] x_first;
    logic signed [AW-1:0] y_first;
    logic signed [AW-1:0] x_second;
    logic signed [AW-1:0] y_second;

    if (g == 0) begin : g_from_iter
      assign x_prev = x_iter_q[ITER];
      assign y_prev = y_iter_q[ITER];
      assign z_prev = z_iter_q[ITER];
      assign x_sum_prev = '0;
      assign y_sum_prev = '0;
    end else begin : g_from_gain
      assign x_prev = x_gain_q[g-1];
      assign y_prev = y_gain_q[g-1];
      assign z_prev = z_gain_q[g-1];
      assign x_sum_prev = x_sum_q[g-1];
      assign y_sum_prev = y_sum_q[g-1];
    end

    assign x_wide  = AW'(x_prev) <<< ACC_GUARD;
    assign y_wide  = AW'(y_prev) <<< ACC_GUARD;
    assign x_first = FIRST_NEGATIVE ? -(x_wide >>> FIRST_SHIFT) : x_wide >>> FIRST_SHIFT;
    assign y_first = FIRST_NEGATIVE ? -(y_wide >>> FIRST_SHIFT) : y_wide >>> FIRST_SHIFT;

    if (HAS_SECOND) begin : g_second
      assign x_second = SECOND_NEGATIVE ? -(x_wide >>> SECOND_SHIFT) : x_wide >>> SECOND_SHIFT;
      assign y_second = SECOND_NEGATIVE ? -(y_wide >>> SECOND_SHIFT) : y_wide >>> SECOND_SHIFT;
    end else begin : g_single
      assign x_second = '0;
      assign y_second = '0;
    end

    always_ff @(posedge clk) begin
      if (valid_q[FIRST_GAIN+g-1]) begin
        x_gain_q[g] <= x_prev;
        y_gain_q[g] <= y_prev;
        z_gain_q[g] <= z_prev;
        x_sum_q[g]  <= x_sum_prev + x_first + x_second;
        y_sum_q[g]  <= y_sum_prev + y_first + y_second;
      end
    end
  end

  // round and saturate
  localparam int unsigned OUT_SHIFT = GUARD + ACC_GUARD;
  localparam logic signed [AW-1:0] OUT_MAX = AW'((64'sd1 <<< IN_W) - 1);
  localparam logic signed [AW-1:0] OUT_MIN = -AW'(64'sd1 <<< IN_W);

  logic signed [     AW-1:0] x_round;
  logic signed [     AW-1:0] y_round;
  // the rounding drops the low bits of the sums and the angle
  // verilator lint_off UNUSEDSIGNAL
  logic        [     ZW-1:0] z_round;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [     IN_W:0] x_out_q;
  logic signed [     IN_W:0] y_out_q;
  logic signed [ANGLE_W-1:0] angle_out_q;

  assign x_round = (x_sum_q[GAIN_STAGES-1] + AW'(1 <<< (OUT_SHIFT - 1))) >>> OUT_SHIFT;
  assign y_round = (y_sum_q[GAIN_STAGES-1] + AW'(1 <<< (OUT_SHIFT - 1))) >>> OUT_SHIFT;
  assign z_round = z_gain_q[GAIN_STAGES-1] + ZW'(64'd1 << (ZEXTRA - 1));

  always_ff @(posedge clk) begin
    if (valid_q[LATENCY-2]) begin
      x_out_q <= x_round > OUT_MAX ? (IN_W + 1)'(OUT_MAX) :
          x_round < OUT_MIN ? (IN_W + 1)'(OUT_MIN) : (IN_W + 1)'(x_round);
      y_out_q <= y_round > OUT_MAX ? (IN_W + 1)'(OUT_MAX) :
          y_round < OUT_MIN ? (IN_W + 1)'(OUT_MIN) : (IN_W + 1)'(y_round);
      angle_out_q <= z_round[ZW-1-:ANGLE_W];
    end
  end

  assign out_valid_o = valid_q[LATENCY-1];
  assign out_x_o = x_out_q;
  assign out_y_o = y_out_q;
  assign out_angle_o = angle_out_q;
  assign out_tag_o = tag_q[LATENCY-1];

endmodule
