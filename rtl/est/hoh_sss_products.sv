module hoh_sss_products
  import hoh_pkg::*;
  import hoh_sss_pkg::*;
  import hoh_sss_rom_pkg::*;
(
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      abort_i,
    // scale, armed during capture and run once the capture is complete
    input  logic                                                      scale_arm_i,
    input  logic                                                      scale_go_i,
    output logic                                                      scale_done_o,
    input  logic        [POSITIONS-1:0]                               usable_i,
    input  logic signed [    EXP_W-1:0]                               sss_exponent_i [POSITIONS][2],
    input  logic signed [    EXP_W-1:0]                               pss_exponent_i [        2],
    input  logic        [POSITIONS-1:0][        1:0][           15:0] sss_magnitude_i,
    input  logic        [          1:0][       15:0]                  pss_magnitude_i,
    // products of one position, one element of both antennas per cycle
    input  logic                                                      issue_i,
    input  logic        [          5:0]                               n_i,
    input  logic        [          1:0]                               position_i,
    input  logic                                                      set_i,
    input  logic signed [          1:0]                               shift_i,
    input  hoh_cplx_t   [     HELD-1:0]                               channel0_i,
    input  hoh_cplx_t   [     HELD-1:0]                               channel1_i,
    output logic        [          1:0][        1:0]                  bank_rd_en_o,
    output logic        [          1:0][        1:0][BANK_ADDR_W-1:0] bank_rd_addr_o,
    input  logic        [          1:0][        1:0][           31:0] bank_rd_data_i,
    output logic                                                      busy_o,
    output hoh_sss_z_t  [          1:0][SSS_LEN-1:0]                  z_o
);

  localparam int unsigned Z_PIPE = 5;
  localparam int unsigned SHIFT_MAX = 40;

  // scale of the products: exponent alignment and the bound on the largest sum, in three
  // passes over the eight position and antenna pairs while the shift is chosen
  logic scale_active_q;
  logic [2:0] scale_index_q;
  logic [1:0] scale_pass_q;
  logic signed [EXP_W+1:0] exponent_max_q;
  logic signed [EXP_W+2:0] bound_max_q;
  logic [4:0] z_shift_q;
  logic [POSITIONS-1:0][1:0][5:0] total_shift_q;

  logic signed [EXP_W+1:0] scan_exponent;
  logic signed [EXP_W+2:0] scan_bound;
  logic [5:0] scan_align;
  logic scan_usable;

  always_comb begin
    logic [1:0] p;
    logic a;
    p = scale_index_q[2:1];
    a = scale_index_q[0];
    scan_usable = usable_i[p];
    scan_exponent = (EXP_W + 2)'(sss_exponent_i[p][a]) + (EXP_W + 2)'(pss_exponent_i[a]);
    scan_align = exponent_max_q - scan_exponent > (EXP_W + 2)'(SHIFT_MAX) ? 6'(SHIFT_MAX) :
        6'(exponent_max_q - scan_exponent);
    // the channel of an antenna is at most twice its largest pss part
    scan_bound = (EXP_W + 3)'(leading_one(sss_magnitude_i[p][a])) +
        (EXP_W + 3)'(leading_one(pss_magnitude_i[a])) + (EXP_W + 3)'(4) - (EXP_W + 3)'(scan_align);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_active_q <= 1'b0;
      scale_done_o <= 1'b0;
      scale_index_q <= '0;
      scale_pass_q <= '0;
      exponent_max_q <= '0;
      bound_max_q <= '0;
      z_shift_q <= '0;
      total_shift_q <= '0;
    end else if (scale_arm_i) begin
      scale_active_q <= scale_go_i;
      scale_done_o <= 1'b0;
      scale_index_q <= '0;
      scale_pass_q <= '0;
      exponent_max_q <= {1'b1, (EXP_W + 1)'(0)};
      bound_max_q <= {1'b1, (EXP_W + 2)'(0)};
    end else if (scale_active_q) begin
      scale_index_q <= scale_index_q + 1'b1;
      if (scan_usable) begin
        if (scale_pass_q == 2'd0 && scan_exponent > exponent_max_q) exponent_max_q <= scan_exponent;
        if (scale_pass_q == 2'd1 && scan_bound > bound_max_q) bound_max_q <= scan_bound;
        if (scale_pass_q == 2'd2) begin
          total_shift_q[scale_index_q[2:1]][scale_index_q[0]] <=
              scan_align + 6'(z_shift_q) > 6'(SHIFT_MAX) ? 6'(SHIFT_MAX) :
              scan_align + 6'(z_shift_q);
        end
      end
      if (scale_index_q == 3'd7) begin
        scale_pass_q <= scale_pass_q + 1'b1;
        if (scale_pass_q == 2'd1) begin
          z_shift_q <= bound_max_q > (EXP_W + 3)'(14) ? 5'(bound_max_q - (EXP_W + 3)'(14)) : 5'd0;
        end
        if (scale_pass_q == 2'd2) begin
          scale_active_q <= 1'b0;
          scale_done_o   <= 1'b1;
        end
      end
    end
  end

  // product pipeline
  logic [Z_PIPE-1:0] z_valid_q;
  logic [Z_PIPE-1:0][5:0] z_pipe_n_q;
  logic [Z_PIPE-1:0] z_pipe_set_q;
  logic [Z_PIPE-3:0][1:0] z_pipe_position_q;
  logic [1:0] z_parity_q;
  logic [1:0] z_held_q;
  hoh_cplx_t [1:0] z_y_q;
  hoh_cplx_t [1:0] z_h_q;
  hoh_cplx_t [1:0] z_h_stage_q;
  // each product is registered as the partials of the channel part's high and low byte
  logic signed [23:0] z_high_q[2][4];
  logic signed [24:0] z_low_q[2][4];
  logic signed [PRODUCT_W-1:0] z_product_re_q[2];
  logic signed [PRODUCT_W-1:0] z_product_im_q[2];
  logic [1:0][5:0] z_total_shift_q;
  logic signed [16:0] z_scaled_re_q[2];
  logic signed [16:0] z_scaled_im_q[2];
  hoh_sss_z_t [1:0][SSS_LEN-1:0] z_q;

  assign busy_o = issue_i || z_valid_q != '0;
  assign z_o = z_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      z_valid_q <= '0;
      z_pipe_n_q <= '0;
      z_pipe_set_q <= '0;
      z_pipe_position_q <= '0;
    end else begin
      z_valid_q <= abort_i ? '0 : {z_valid_q[Z_PIPE-2:0], issue_i};
      z_pipe_n_q <= {z_pipe_n_q[Z_PIPE-2:0], n_i};
      z_pipe_set_q <= {z_pipe_set_q[Z_PIPE-2:0], set_i};
      z_pipe_position_q <= {z_pipe_position_q[Z_PIPE-4:0], position_i};
    end
  end

  function automatic hoh_cplx_t channel_at(hoh_cplx_t [HELD-1:0] channel, logic [5:0] n);
    return channel[n>6'(SSS_LEN-1)?6'(SSS_LEN-1) : n];
  endfunction

  function automatic logic signed [16:0] scale_term(logic signed [PRODUCT_W-1:0] value,
                                                    logic [5:0] shift);
    logic signed [PRODUCT_W-1:0] shifted;
    shifted = value >>> shift;
    if (shifted > PRODUCT_W'(65535)) return 17'sd65535;
    if (shifted < -PRODUCT_W'(65536)) return -17'sd65536;
    return 17'(shifted);
  endfunction

  function automatic logic signed [Z_W-1:0] saturate_z(logic signed [17:0] value);
    if (value > 18'sd32767) return 16'sd32767;
    if (value < -18'sd32768) return -16'sd32768;
    return 16'(value);
  endfunction

  always_comb begin
    logic signed [SUBC_W-1:0] label;
    label = sss_subcarrier(int'(n_i)) + SUBC_W'(shift_i);
    bank_rd_en_o = '0;
    bank_rd_addr_o = '0;
    for (int a = 0; a < 2; a++) begin
      bank_rd_en_o[a][label[0]]   = issue_i;
      bank_rd_addr_o[a][label[0]] = {position_i, sss_bank_index(label)};
    end
  end

  always_ff @(posedge clk) begin
    logic signed [SUBC_W-1:0] label;
    label = sss_subcarrier(int'(n_i)) + SUBC_W'(shift_i);
    if (issue_i) begin
      z_parity_q <= {label[0], label[0]};
      z_held_q <= {2{label != 0 && label <= SUBC_W'(32) && label >= -SUBC_W'(32)}};
      z_h_stage_q[0] <= channel_at(channel0_i, n_i);
      z_h_stage_q[1] <= channel_at(channel1_i, n_i);
    end
    if (z_valid_q[0]) begin
      for (int a = 0; a < 2; a++) begin
        z_y_q[a] <= z_held_q[a] ? hoh_cplx_t'(bank_rd_data_i[a][z_parity_q[a]]) : '0;
        z_h_q[a] <= z_h_stage_q[a];
      end
    end
    if (z_valid_q[1]) begin
      for (int a = 0; a < 2; a++) begin
        for (int k = 0; k < 4; k++) begin
          logic signed [15:0] data;
          logic signed [15:0] channel;
          data = k == 0 || k == 3 ? z_y_q[a].re : z_y_q[a].im;
          channel = k == 0 || k == 2 ? z_h_q[a].re : z_h_q[a].im;
          z_high_q[a][k] <= 24'(data * $signed(channel[15:8]));
          z_low_q[a][k]  <= 25'(data * $signed({1'b0, channel[7:0]}));
        end
      end
    end
    if (z_valid_q[2]) begin
      z_total_shift_q <= total_shift_q[z_pipe_position_q[2]];
      for (int a = 0; a < 2; a++) begin
        z_product_re_q[a] <= (PRODUCT_W'(z_high_q[a][0]) <<< 8) + PRODUCT_W'(z_low_q[a][0]) +
            (PRODUCT_W'(z_high_q[a][1]) <<< 8) + PRODUCT_W'(z_low_q[a][1]);
        z_product_im_q[a] <= (PRODUCT_W'(z_high_q[a][2]) <<< 8) + PRODUCT_W'(z_low_q[a][2]) -
            (PRODUCT_W'(z_high_q[a][3]) <<< 8) - PRODUCT_W'(z_low_q[a][3]);
      end
    end
    // the antennas are scaled in one stage and summed into the z registers in the next,
    // because the shift select and the write to all 124 registers did not fit one cycle
    if (z_valid_q[3]) begin
      for (int a = 0; a < 2; a++) begin
        z_scaled_re_q[a] <= scale_term(z_product_re_q[a], z_total_shift_q[a]);
        z_scaled_im_q[a] <= scale_term(z_product_im_q[a], z_total_shift_q[a]);
      end
    end
    if (z_valid_q[4]) begin
      z_q[z_pipe_set_q[4]][z_pipe_n_q[4]].re <= saturate_z(
          18'(z_scaled_re_q[0]) + 18'(z_scaled_re_q[1])
      );
      z_q[z_pipe_set_q[4]][z_pipe_n_q[4]].im <= saturate_z(
          18'(z_scaled_im_q[0]) + 18'(z_scaled_im_q[1])
      );
    end
  end

endmodule
