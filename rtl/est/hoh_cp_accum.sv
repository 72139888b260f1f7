module hoh_cp_accum
  import hoh_pkg::*;
  import hoh_cp_pkg::*;
  import hoh_lib_tables_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      in_valid_i,
    input logic                      in_position_i,
    input logic         [PAIR_W-1:0] in_index_i,
    input hoh_cp_sum_t               in_sum_i,
    input hoh_cp_side_t              in_side_i,

    output logic                     done_o,
    output logic                     best_found_o,
    output logic signed [ ACC_W-1:0] best_metric_o,
    output logic        [PAIR_W-1:0] best_index_o,
    output logic signed [      15:0] best_angle_o,
    output logic        [ ACC_W-1:0] best_energy_o,

    // bank access, for the checker
    output logic [1:0] bank_read_o,
    output logic [1:0] bank_write_o
);

  localparam int unsigned DEPTH = 2 * CANDIDATES_MAX;
  localparam int unsigned ADDR_W = $clog2(DEPTH);

  // one position on its way through the read, add and write stages
  typedef struct packed {
    logic              position;
    logic [ADDR_W-1:0] address;
    logic [PAIR_W-1:0] index;
    hoh_cp_sum_t       sliding;
    hoh_cp_side_t      side;
  } stage_t;

  logic [4:1] valid_q;
  stage_t stage_q[4:1];
  hoh_cp_acc_t [1:0] bank_data;
  hoh_cp_acc_t old_s3_q;
  hoh_cp_acc_t total_s4_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[3:1], in_valid_i};
  end

  // stage 1: address, bank read
  always_ff @(posedge clk) begin
    if (in_valid_i) begin
      stage_q[1].position <= in_position_i && in_side_i.active;
      stage_q[1].address <= (in_side_i.context_id ? ADDR_W'(CANDIDATES_MAX) : '0) +
          ADDR_W'(in_index_i);
      stage_q[1].index <= in_index_i;
      stage_q[1].sliding <= in_sum_i;
      stage_q[1].side <= in_side_i;
    end
  end

  for (genvar s = 2; s <= 4; s++) begin : g_stage
    always_ff @(posedge clk) begin
      if (valid_q[s-1]) stage_q[s] <= stage_q[s-1];
    end
  end

  logic read_s1;
  assign read_s1 = valid_q[1] && stage_q[1].position && !stage_q[1].side.zero_read;

  // stage 3: register the bank word, stage 4: add this symbol
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      old_s3_q <= (stage_q[2].side.zero_read || !stage_q[2].position) ? '0 :
          bank_data[stage_q[2].side.read_bank];
    end
    if (valid_q[3]) begin
      total_s4_q.re <= old_s3_q.re + ACC_W'(stage_q[3].sliding.re);
      total_s4_q.im <= old_s3_q.im + ACC_W'(stage_q[3].sliding.im);
      total_s4_q.energy <= old_s3_q.energy + ACC_W'(stage_q[3].sliding.energy);
    end
  end

  // stage 4: write the other bank
  // The bank read by a job is never the bank it writes, and the next job's first read comes at
  // least a normal prefix after this job's last write, so one port per bank is enough.
  logic write_s4;
  assign write_s4 = valid_q[4] && stage_q[4].position;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic bank_read;
    logic bank_write;

    assign bank_read = read_s1 && (stage_q[1].side.read_bank == bank[0]);
    assign bank_write = write_s4 && (stage_q[4].side.read_bank != bank[0]);
    assign bank_read_o[bank] = bank_read;
    assign bank_write_o[bank] = bank_write;

    hoh_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH($bits(hoh_cp_acc_t))
    ) u_bank (
        .clk    (clk),
        .en_i   (bank_read || bank_write),
        .we_i   (bank_write),
        .addr_i (bank_write ? stage_q[4].address : stage_q[1].address),
        .wdata_i(total_s4_q),
        .rdata_o(bank_data[bank])
    );
  end

  // magnitude and angle of the averaged correlation
  // The vectoring rotation is done here rather than in hoh_cordic, because at the accumulator
  // width every micro-rotation needs a 42-bit add. Each rotation takes two stages: both halves
  // are added apart in the first, and the low half's carry goes into the high half in the second.
  typedef struct packed {
    logic              first;
    logic              last;
    logic              score;
    logic [PAIR_W-1:0] index;
    logic [ACC_W-1:0]  energy;
  } metric_tag_t;

  typedef struct packed {
    metric_tag_t      metric;
    logic [RHO_W-1:0] rho;
  } vector_tag_t;

  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned ROTATIONS = ANGLE_W + 3;
  localparam int unsigned GUARD = 8;
  localparam int unsigned XW = ACC_W + 2 + GUARD;
  localparam int unsigned LOW_W = XW / 2;
  localparam int unsigned HIGH_W = XW - LOW_W;
  localparam int unsigned ZW = ANGLE_W + 8;
  localparam int unsigned GAIN_STAGES = 5;
  localparam int unsigned VECTOR_STAGES = 1 + 2 * ROTATIONS + GAIN_STAGES;

  function automatic logic [ZW-1:0] atan_step(logic [5:0] i);
    logic [CORDIC_ATAN_FRAC-1:0] half = CORDIC_ATAN_FRAC'(1) << (CORDIC_ATAN_FRAC - ZW - 1);
    return ZW'((CORDIC_ATAN_TURN[i] + half) >> (CORDIC_ATAN_FRAC - ZW));
  endfunction

  logic [VECTOR_STAGES-1:0] vector_valid_q;
  vector_tag_t vector_tag_q[VECTOR_STAGES];
  vector_tag_t position_tag;

  assign position_tag.metric.first  = stage_q[4].side.first;
  assign position_tag.metric.last   = stage_q[4].side.last;
  assign position_tag.metric.score  = stage_q[4].position && stage_q[4].side.score;
  assign position_tag.metric.index  = stage_q[4].index;
  assign position_tag.metric.energy = total_s4_q.energy;
  assign position_tag.rho           = stage_q[4].side.rho;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) vector_valid_q <= '0;
    else vector_valid_q <= {vector_valid_q[VECTOR_STAGES-2:0], valid_q[4]};
  end

  always_ff @(posedge clk) begin
    if (valid_q[4]) vector_tag_q[0] <= position_tag;
  end

  for (genvar s = 1; s < VECTOR_STAGES; s++) begin : g_vector_tag
    always_ff @(posedge clk) begin
      if (vector_valid_q[s-1]) vector_tag_q[s] <= vector_tag_q[s-1];
    end
  end

  // half-turn pre-rotation into the right half plane
  // The negation is the one's complement with the guard bits set, which is one guard step off.
  logic signed [XW-1:0] rotate_x_q[ROTATIONS+1];
  logic signed [XW-1:0] rotate_y_q[ROTATIONS+1];
  logic [ZW-1:0] rotate_z_q[ROTATIONS+1];
  logic left_half;

  assign left_half = total_s4_q.re[ACC_W-1];

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      if (left_half) begin
        rotate_x_q[0] <= XW'(signed'({~total_s4_q.re, {GUARD{1'b1}}}));
        rotate_y_q[0] <= XW'(signed'({~total_s4_q.im, {GUARD{1'b1}}}));
        rotate_z_q[0] <= ZW'(1) << (ZW - 1);
      end else begin
        rotate_x_q[0] <= XW'(signed'({total_s4_q.re, {GUARD{1'b0}}}));
        rotate_y_q[0] <= XW'(signed'({total_s4_q.im, {GUARD{1'b0}}}));
        rotate_z_q[0] <= '0;
      end
    end
  end

  // micro-rotations, two stages each
  for (genvar i = 0; i < ROTATIONS; i++) begin : g_rotation
    localparam logic [ZW-1:0] ATAN = atan_step(6'(i));
    localparam int unsigned SPLIT_STAGE = 2 * i;

    logic counter_clockwise;
    logic signed [XW-1:0] x_step;
    logic signed [XW-1:0] y_step;
    logic [LOW_W:0] x_low;
    logic [LOW_W:0] y_low;
    logic [HIGH_W-1:0] x_high;
    logic [HIGH_W-1:0] y_high;
    logic [LOW_W:0] x_low_q;
    logic [LOW_W:0] y_low_q;
    logic [HIGH_W-1:0] x_high_q;
    logic [HIGH_W-1:0] y_high_q;
    logic [ZW-1:0] z_q;

    // x - (y >> i) and y + (x >> i) turn counter-clockwise, as x + ~(y >> i) + 1 when subtracting
    assign counter_clockwise = rotate_y_q[i][XW-1];
    assign x_step = counter_clockwise ? ~(rotate_y_q[i] >>> i) : rotate_y_q[i] >>> i;
    assign y_step = counter_clockwise ? rotate_x_q[i] >>> i : ~(rotate_x_q[i] >>> i);
    assign x_low = {1'b0, rotate_x_q[i][LOW_W-1:0]} + {1'b0, x_step[LOW_W-1:0]}
        + (LOW_W + 1)'(counter_clockwise);
    assign y_low = {1'b0, rotate_y_q[i][LOW_W-1:0]} + {1'b0, y_step[LOW_W-1:0]}
        + (LOW_W + 1)'(!counter_clockwise);
    assign x_high = rotate_x_q[i][XW-1:LOW_W] + x_step[XW-1:LOW_W];
    assign y_high = rotate_y_q[i][XW-1:LOW_W] + y_step[XW-1:LOW_W];

    always_ff @(posedge clk) begin
      if (vector_valid_q[SPLIT_STAGE]) begin
        x_low_q  <= x_low;
        y_low_q  <= y_low;
        x_high_q <= x_high;
        y_high_q <= y_high;
        z_q      <= counter_clockwise ? rotate_z_q[i] - ATAN : rotate_z_q[i] + ATAN;
      end
    end

    always_ff @(posedge clk) begin
      if (vector_valid_q[SPLIT_STAGE+1]) begin
        rotate_x_q[i+1] <= {x_high_q + HIGH_W'(x_low_q[LOW_W]), x_low_q[LOW_W-1:0]};
        rotate_y_q[i+1] <= {y_high_q + HIGH_W'(y_low_q[LOW_W]), y_low_q[LOW_W-1:0]};
        rotate_z_q[i+1] <= z_q;
      end
    end
  end

  // gain removal, x times the inverse gain in 16 x 16 partial products
  // x stays below 2^32.3 accumulator units, so it is taken with three guard bits.
  localparam int unsigned GAIN_DROP = GUARD - 3;
  localparam int unsigned GAIN_SHIFT = CORDIC_INV_GAIN_FRAC + 3;
  localparam int unsigned GAIN_FIRST = 1 + 2 * ROTATIONS;

  logic [35:0] gain_x;
  logic [15:0] inv_gain_low;
  logic [15:0] inv_gain_high;
  // only the carries of the lowest column are kept
  // verilator lint_off UNUSEDSIGNAL
  logic [31:0] partial_00_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [31:0] partial_01_q;
  logic [31:0] partial_10_q;
  logic [31:0] partial_11_q;
  logic [19:0] partial_20_q;
  logic [19:0] partial_21_q;
  logic signed [ANGLE_W-1:0] angle_q[GAIN_STAGES];

  assign gain_x = rotate_x_q[ROTATIONS][GAIN_DROP+35:GAIN_DROP];
  assign inv_gain_low = CORDIC_INV_GAIN[15:0];
  assign inv_gain_high = CORDIC_INV_GAIN[31:16];

  always_ff @(posedge clk) begin
    if (vector_valid_q[GAIN_FIRST-1]) begin
      partial_00_q <= gain_x[15:0] * inv_gain_low;
      partial_01_q <= gain_x[15:0] * inv_gain_high;
      partial_10_q <= gain_x[31:16] * inv_gain_low;
      partial_11_q <= gain_x[31:16] * inv_gain_high;
      partial_20_q <= gain_x[35:32] * inv_gain_low;
      partial_21_q <= gain_x[35:32] * inv_gain_high;
      angle_q[0]   <= ANGLE_W'((rotate_z_q[ROTATIONS] + ZW'(1 << (ZW - ANGLE_W - 1))) >> (ZW - ANGLE_W));
    end
  end

  for (genvar g = 1; g < GAIN_STAGES; g++) begin : g_angle
    always_ff @(posedge clk) begin
      if (vector_valid_q[GAIN_FIRST+g-1]) angle_q[g] <= angle_q[g-1];
    end
  end

  // column sums at 2^16 and 2^32
  logic [32:0] sum_16_q;
  logic [32:0] sum_32_q;
  logic [15:0] sum_0_q;
  logic [19:0] sum_48_q;

  always_ff @(posedge clk) begin
    if (vector_valid_q[GAIN_FIRST]) begin
      sum_0_q  <= partial_00_q[31:16];
      sum_16_q <= {1'b0, partial_01_q} + {1'b0, partial_10_q};
      sum_32_q <= {1'b0, partial_11_q} + 33'(partial_20_q);
      sum_48_q <= partial_21_q;
    end
  end

  // carry out of the 2^16 column
  logic carry_32_q;
  logic [16:0] upper_16_q;
  logic [32:0] upper_32_q;
  logic [19:0] upper_48_q;
  // verilator lint_off UNUSEDSIGNAL
  logic [16:0] column_16;
  // verilator lint_on UNUSEDSIGNAL

  assign column_16 = {1'b0, sum_0_q} + {1'b0, sum_16_q[15:0]};

  always_ff @(posedge clk) begin
    if (vector_valid_q[GAIN_FIRST+1]) begin
      carry_32_q <= column_16[16];
      upper_16_q <= sum_16_q[32:16];
      upper_32_q <= sum_32_q;
      upper_48_q <= sum_48_q;
    end
  end

  // the 2^32 column, with the rounding bit of GAIN_SHIFT
  logic [17:0] column_32_q;
  logic [16:0] high_32_q;
  logic [19:0] high_48_q;

  always_ff @(posedge clk) begin
    if (vector_valid_q[GAIN_FIRST+2]) begin
      column_32_q <= 18'(upper_16_q) + 18'(upper_32_q[15:0]) + 18'(carry_32_q)
          + 18'(1 << (GAIN_SHIFT - 33));
      high_32_q <= upper_32_q[32:16];
      high_48_q <= upper_48_q;
    end
  end

  // the 2^48 column and the rounded magnitude
  logic [ACC_W:0] vector_magnitude_q;
  logic [20:0] column_48;

  assign column_48 = 21'(high_32_q) + 21'(high_48_q) + 21'(column_32_q[17:16]);

  always_ff @(posedge clk) begin
    if (vector_valid_q[GAIN_FIRST+3]) begin
      vector_magnitude_q <= (ACC_W + 1)'({column_48, column_32_q[15:0]} >> (GAIN_SHIFT - 32));
    end
  end

  logic vector_valid;
  vector_tag_t vector_tag;
  logic [ACC_W:0] vector_magnitude;
  logic signed [ANGLE_W-1:0] vector_angle;

  assign vector_valid = vector_valid_q[VECTOR_STAGES-1];
  assign vector_tag = vector_tag_q[VECTOR_STAGES-1];
  assign vector_magnitude = vector_magnitude_q;
  assign vector_angle = angle_q[GAIN_STAGES-1];

  // metric = |gamma| - rho * energy, halved, with rho in U1.15
  // the rho products are registered a stage early as partials of rho's two bytes
  logic [1:0][1:0][23:0] rho_part_q;

  always_ff @(posedge clk) begin
    if (vector_valid_q[VECTOR_STAGES-2]) begin
      for (int part = 0; part < 2; part++) begin
        rho_part_q[part][1] <= vector_tag_q[VECTOR_STAGES-2].rho[8*part+:8] *
            vector_tag_q[VECTOR_STAGES-2].metric.energy[ACC_W-1:16];
        rho_part_q[part][0] <= vector_tag_q[VECTOR_STAGES-2].rho[8*part+:8] *
            vector_tag_q[VECTOR_STAGES-2].metric.energy[15:0];
      end
    end
  end

  // the last stage's rho is read through the partials a stage earlier
  logic unused_rho;
  assign unused_rho = ^vector_tag.rho;

  logic product_valid_q;
  metric_tag_t product_tag_q;
  logic [ACC_W-1:0] half_magnitude_q;
  logic [ACC_W-1:0] rho_energy_hi_q;
  logic [ACC_W-1:0] rho_energy_lo_q;
  logic signed [15:0] product_angle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) product_valid_q <= 1'b0;
    else product_valid_q <= vector_valid;
  end

  always_ff @(posedge clk) begin
    if (vector_valid) begin
      product_tag_q <= vector_tag.metric;
      half_magnitude_q <= ACC_W'(vector_magnitude >> 1);
      rho_energy_hi_q <= {rho_part_q[1][1], 8'd0} + ACC_W'(rho_part_q[0][1]);
      rho_energy_lo_q <= {rho_part_q[1][0], 8'd0} + ACC_W'(rho_part_q[0][0]);
      product_angle_q <= vector_angle;
    end
  end

  logic metric_valid_q;
  metric_tag_t metric_tag_q;
  logic [ACC_W-1:0] metric_magnitude_q;
  logic [ACC_W-1:0] rho_energy_q;
  logic signed [15:0] metric_angle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) metric_valid_q <= 1'b0;
    else metric_valid_q <= product_valid_q;
  end

  always_ff @(posedge clk) begin
    if (product_valid_q) begin
      metric_tag_q <= product_tag_q;
      metric_magnitude_q <= half_magnitude_q;
      rho_energy_q <= rho_energy_hi_q + (rho_energy_lo_q >> 16);
      metric_angle_q <= product_angle_q;
    end
  end

  logic compare_valid_q;
  metric_tag_t compare_tag_q;
  logic signed [ACC_W-1:0] compare_metric_q;
  logic signed [15:0] compare_angle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) compare_valid_q <= 1'b0;
    else compare_valid_q <= metric_valid_q;
  end

  always_ff @(posedge clk) begin
    if (metric_valid_q) begin
      compare_tag_q <= metric_tag_q;
      compare_metric_q <= signed'(metric_magnitude_q - rho_energy_q);
      compare_angle_q <= metric_angle_q;
    end
  end

  // running maximum over the job, first position kept on a tie
  logic found_q;
  logic signed [ACC_W-1:0] best_metric_q;
  logic [PAIR_W-1:0] best_index_q;
  logic signed [15:0] best_angle_q;
  logic [ACC_W-1:0] best_energy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_q <= 1'b0;
      best_metric_q <= '0;
      best_index_q <= '0;
      best_angle_q <= '0;
      best_energy_q <= '0;
      done_o <= 1'b0;
      best_found_o <= 1'b0;
      best_metric_o <= '0;
      best_index_o <= '0;
      best_angle_o <= '0;
      best_energy_o <= '0;
    end else begin
      done_o <= 1'b0;
      if (compare_valid_q) begin
        logic found;
        logic signed [ACC_W-1:0] metric;
        logic [PAIR_W-1:0] index;
        logic signed [15:0] angle;
        logic [ACC_W-1:0] energy;
        found  = compare_tag_q.first ? 1'b0 : found_q;
        metric = best_metric_q;
        index  = best_index_q;
        angle  = best_angle_q;
        energy = best_energy_q;
        if (compare_tag_q.score && (!found || compare_metric_q > metric)) begin
          found  = 1'b1;
          metric = compare_metric_q;
          index  = compare_tag_q.index;
          angle  = compare_angle_q;
          energy = compare_tag_q.energy;
        end
        found_q <= found;
        best_metric_q <= metric;
        best_index_q <= index;
        best_angle_q <= angle;
        best_energy_q <= energy;
        if (compare_tag_q.last) begin
          done_o <= 1'b1;
          best_found_o <= found;
          best_metric_o <= metric;
          best_index_o <= index;
          best_angle_o <= angle;
          best_energy_o <= energy;
        end
      end
    end
  end

endmodule
