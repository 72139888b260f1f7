module hoh_cp_accum
  import hoh_pkg::*;
  import hoh_cp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      in_valid_i,
    input logic                      in_position_i,
    input logic         [PAIR_W-1:0] in_index_i,
    input hoh_cp_sum_t               in_sum_i,
    input hoh_cp_side_t              in_side_i,
    input logic         [ RHO_W-1:0] rho_i,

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
  typedef struct packed {
    logic              first;
    logic              last;
    logic              score;
    logic [PAIR_W-1:0] index;
    logic [ACC_W-1:0]  energy;
  } metric_tag_t;

  metric_tag_t cordic_tag;
  metric_tag_t vector_tag;
  logic vector_valid;
  logic signed [ACC_W:0] vector_magnitude;
  // verilator lint_off UNUSEDSIGNAL
  logic signed [ACC_W:0] vector_spare;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [15:0] vector_angle;

  assign cordic_tag.first  = stage_q[4].side.first;
  assign cordic_tag.last   = stage_q[4].side.last;
  assign cordic_tag.score  = stage_q[4].position && stage_q[4].side.score;
  assign cordic_tag.index  = stage_q[4].index;
  assign cordic_tag.energy = total_s4_q.energy;

  hoh_cordic #(
      .IN_W   (ACC_W),
      .ANGLE_W(16),
      .TAG_W  ($bits(metric_tag_t))
  ) u_vector (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (valid_q[4]),
      .in_vector_i(1'b1),
      .in_x_i     (total_s4_q.re),
      .in_y_i     (total_s4_q.im),
      .in_angle_i ('0),
      .in_tag_i   (cordic_tag),
      .out_valid_o(vector_valid),
      .out_x_o    (vector_magnitude),
      .out_y_o    (vector_spare),
      .out_angle_o(vector_angle),
      .out_tag_o  (vector_tag)
  );

  // metric = |gamma| - rho * energy, halved, with rho in U1.15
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
      product_tag_q <= vector_tag;
      half_magnitude_q <= ACC_W'(vector_magnitude >>> 1);
      rho_energy_hi_q <= rho_i * vector_tag.energy[ACC_W-1:16];
      rho_energy_lo_q <= rho_i * vector_tag.energy[15:0];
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
