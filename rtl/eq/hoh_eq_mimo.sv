module hoh_eq_mimo
  import hoh_pkg::*;
  import hoh_eq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         elem_valid_i,
    input hoh_eq_elem_t elem_i,

    output logic           result_valid_o,
    output hoh_eq_result_t result_o
);

  localparam int unsigned GAIN_W = 46;
  localparam int unsigned NORM_W = 18;
  localparam int unsigned Z_W = 20;
  localparam int unsigned DEN_W = 40;
  localparam int unsigned NUM_W = 44;
  localparam int unsigned QUOT_W = 20;
  localparam int unsigned RECIP_LATENCY = 9;
  localparam logic [15:0] ROOT_TWO = 16'd46341;

  typedef logic signed [31:0] product_t;
  typedef logic signed [GAIN_W-1:0] gain_t;

  typedef logic signed [NORM_W:0] norm_t;
  typedef logic signed [Z_W-1:0] match_t;
  typedef logic signed [QUOT_W-1:0] quotient_t;
  typedef logic signed [15:0] db_t;
  typedef logic signed [QUOT_W+16:0] scaled_t;
  typedef logic signed [HEXP_W:0] scale_exp_t;
  typedef logic signed [7:0] quotient_exp_t;
  typedef logic signed [DB_W-1:0] sinr_t;

  // The element fans out to 24 multipliers, so it is registered before them.
  logic in_valid_q;
  hoh_eq_elem_t in_elem_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_valid_q <= 1'b0;
    else in_valid_q <= elem_valid_i;
  end

  always_ff @(posedge clk) begin
    in_elem_q <= elem_i;
  end

  // products of the channel with itself and with the received values, registered first as the
  // partials of the second operand's high and low byte and joined in the next stage
  typedef struct packed {
    logic signed [23:0] high;
    logic signed [24:0] low;
  } element_partial_t;

  logic e_valid_q;
  hoh_eq_meta_t e_meta_q;
  element_partial_t [1:0][1:0][1:0] e_power_q;
  element_partial_t [1:0][3:0] e_cross_q;
  element_partial_t [1:0][1:0][3:0] e_match_q;

  function automatic element_partial_t element_multiply(logic signed [15:0] a,
                                                        logic signed [15:0] b);
    element_partial_t result;
    result.high = 24'(a * $signed(b[15:8]));
    result.low  = 25'(a * $signed({1'b0, b[7:0]}));
    return result;
  endfunction

  function automatic product_t element_join(element_partial_t value);
    return (product_t'(value.high) <<< 8) + product_t'(value.low);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) e_valid_q <= 1'b0;
    else e_valid_q <= in_valid_q;
  end

  always_ff @(posedge clk) begin
    hoh_cplx_t h0;
    hoh_cplx_t h1;
    hoh_cplx_t y;
    e_meta_q <= in_elem_q.meta;
    for (int antenna = 0; antenna < 2; antenna++) begin
      h0 = in_elem_q.h[antenna][0];
      h1 = in_elem_q.h[antenna][1];
      y  = in_elem_q.y[antenna];
      e_power_q[antenna][0][0] <= element_multiply(h0.re, h0.re);
      e_power_q[antenna][0][1] <= element_multiply(h0.im, h0.im);
      e_power_q[antenna][1][0] <= element_multiply(h1.re, h1.re);
      e_power_q[antenna][1][1] <= element_multiply(h1.im, h1.im);
      e_cross_q[antenna][0] <= element_multiply(h0.re, h1.re);
      e_cross_q[antenna][1] <= element_multiply(h0.im, h1.im);
      e_cross_q[antenna][2] <= element_multiply(h0.re, h1.im);
      e_cross_q[antenna][3] <= element_multiply(h0.im, h1.re);
      for (int port = 0; port < 2; port++) begin
        h0 = in_elem_q.h[antenna][port];
        e_match_q[antenna][port][0] <= element_multiply(h0.re, y.re);
        e_match_q[antenna][port][1] <= element_multiply(h0.im, y.im);
        e_match_q[antenna][port][2] <= element_multiply(h0.re, y.im);
        e_match_q[antenna][port][3] <= element_multiply(h0.im, y.re);
      end
    end
  end

  logic p_valid_q;
  hoh_eq_meta_t p_meta_q;
  product_t [1:0][1:0][1:0] p_power_q;
  product_t [1:0][3:0] p_cross_q;
  product_t [1:0][1:0][3:0] p_match_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) p_valid_q <= 1'b0;
    else p_valid_q <= e_valid_q;
  end

  always_ff @(posedge clk) begin
    p_meta_q <= e_meta_q;
    for (int antenna = 0; antenna < 2; antenna++) begin
      for (int port = 0; port < 2; port++) begin
        for (int part = 0; part < 2; part++) begin
          p_power_q[antenna][port][part] <= element_join(e_power_q[antenna][port][part]);
        end
        for (int term = 0; term < 4; term++) begin
          p_match_q[antenna][port][term] <= element_join(e_match_q[antenna][port][term]);
        end
      end
      for (int term = 0; term < 4; term++) begin
        p_cross_q[antenna][term] <= element_join(e_cross_q[antenna][term]);
      end
    end
  end

  // gram matrix and matched filter
  logic s_valid_q;
  hoh_eq_meta_t s_meta_q;
  gain_t [1:0] s_power_q;
  gain_t [1:0] s_cross_q;
  gain_t [1:0][1:0] s_match_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s_valid_q <= 1'b0;
    else s_valid_q <= p_valid_q;
  end

  always_ff @(posedge clk) begin
    s_meta_q <= p_meta_q;
    for (int port = 0; port < 2; port++) begin
      s_power_q[port] <= (gain_t'(p_power_q[0][port][0]) + gain_t'(p_power_q[0][port][1]) +
          gain_t'(p_power_q[1][port][0]) + gain_t'(p_power_q[1][port][1])) <<< GRAM_FRAC;
      s_match_q[port][0] <= (gain_t'(p_match_q[0][port][0]) + gain_t'(p_match_q[0][port][1]) +
          gain_t'(p_match_q[1][port][0]) + gain_t'(p_match_q[1][port][1])) <<< GRAM_FRAC;
      s_match_q[port][1] <= (gain_t'(p_match_q[0][port][2]) - gain_t'(p_match_q[0][port][3]) +
          gain_t'(p_match_q[1][port][2]) - gain_t'(p_match_q[1][port][3])) <<< GRAM_FRAC;
    end
    s_cross_q[0] <= (gain_t'(p_cross_q[0][0]) + gain_t'(p_cross_q[0][1]) +
        gain_t'(p_cross_q[1][0]) + gain_t'(p_cross_q[1][1])) <<< GRAM_FRAC;
    s_cross_q[1] <= (gain_t'(p_cross_q[0][2]) - gain_t'(p_cross_q[0][3]) +
        gain_t'(p_cross_q[1][2]) - gain_t'(p_cross_q[1][3])) <<< GRAM_FRAC;
  end

  // diagonal with the noise, and the scale reference
  logic g_valid_q;
  hoh_eq_meta_t g_meta_q;
  gain_t [1:0] g_diag_q;
  gain_t [1:0] g_power_q;
  gain_t [1:0] g_cross_q;
  gain_t [1:0][1:0] g_match_q;
  gain_t g_reference;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) g_valid_q <= 1'b0;
    else g_valid_q <= s_valid_q;
  end

  always_ff @(posedge clk) begin
    g_meta_q <= s_meta_q;
    g_power_q <= s_power_q;
    g_cross_q <= s_cross_q;
    g_match_q <= s_match_q;
    for (int port = 0; port < 2; port++)
      g_diag_q[port] <= s_power_q[port] + gain_t'({1'b0, s_meta_q.sigma});
  end

  assign g_reference = g_meta_q.mrc || g_diag_q[0] >= g_diag_q[1] ? g_diag_q[0] : g_diag_q[1];

  logic l_valid_q;
  hoh_eq_meta_t l_meta_q;
  gain_t [1:0] l_diag_q;
  gain_t [1:0] l_power_q;
  gain_t [1:0] l_cross_q;
  gain_t [1:0][1:0] l_match_q;
  logic [5:0] l_shift_q;
  logic [5:0] l_match_shift_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) l_valid_q <= 1'b0;
    else l_valid_q <= g_valid_q;
  end

  always_ff @(posedge clk) begin
    logic [5:0] lead;
    logic [GAIN_W-1:0] magnitude;
    lead = '0;
    for (int bit_index = 0; bit_index < GAIN_W - 1; bit_index++)
      if (g_reference[bit_index]) lead = 6'(bit_index);
    l_shift_q <= lead > 6'd16 ? lead - 6'd16 : 6'd0;
    magnitude = '0;
    for (int port = 0; port < 2; port++)
      for (int part = 0; part < 2; part++)
        magnitude |= g_match_q[port][part] < 0 ? GAIN_W'(-g_match_q[port][part]) :
            GAIN_W'(g_match_q[port][part]);
    lead = '0;
    for (int bit_index = 0; bit_index < GAIN_W - 1; bit_index++)
      if (magnitude[bit_index]) lead = 6'(bit_index);
    l_match_shift_q <= lead > 6'(Z_W - 2) ? lead - 6'(Z_W - 2) : 6'd0;
    l_meta_q <= g_meta_q;
    l_diag_q <= g_diag_q;
    l_power_q <= g_power_q;
    l_cross_q <= g_cross_q;
    l_match_q <= g_match_q;
  end

  // everything to 18 bits by one shift, which leaves both ratios as they are
  logic n_valid_q;
  hoh_eq_meta_t n_meta_q;
  norm_t [1:0] n_diag_q;
  norm_t [1:0] n_power_q;
  norm_t [1:0] n_cross_q;
  match_t [1:0] n_negated_cross_q;
  match_t [1:0][1:0] n_match_q;
  logic signed [NORM_W:0] n_sigma_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) n_valid_q <= 1'b0;
    else n_valid_q <= l_valid_q;
  end

  always_ff @(posedge clk) begin
    gain_t sigma;
    norm_t cross_term;
    n_meta_q <= l_meta_q;
    for (int port = 0; port < 2; port++) begin
      n_diag_q[port] <= (NORM_W + 1)'(l_diag_q[port] >>> l_shift_q);
      n_power_q[port] <= (NORM_W + 1)'(l_power_q[port] >>> l_shift_q);
      cross_term = (NORM_W + 1)'(l_cross_q[port] >>> l_shift_q);
      n_cross_q[port] <= cross_term;
      n_negated_cross_q[port] <= -match_t'(cross_term);
      for (int part = 0; part < 2; part++)
        n_match_q[port][part] <= match_t'(l_match_q[port][part] >>> l_match_shift_q);
    end
    n_meta_q.shift <= l_meta_q.shift + HEXP_W'(l_match_shift_q) - HEXP_W'(l_shift_q);
    sigma = gain_t'({1'b0, l_meta_q.sigma}) >>> l_shift_q;
    n_sigma_q <= sigma == '0 ? (NORM_W + 1)'(1) : (NORM_W + 1)'(sigma);
  end

  // products of the closed-form solve, each split over three stages: the quarter products of
  // the halves of both operands, the partial products of the upper and the lower half of the
  // second operand, then their sum
  typedef logic signed [NUM_W-1:0] wide_t;
  typedef logic signed [31:0] partial_t;
  typedef partial_t [1:0] partials_t;
  typedef logic signed [Z_W+1:0] quarter_t;
  typedef quarter_t [1:0][1:0] quarters_t;

  localparam int unsigned HALF_W = Z_W / 2;

  function automatic quarters_t split_multiply(logic signed [Z_W-1:0] a,
                                               logic signed [Z_W-1:0] b);
    quarters_t quarters;
    logic signed [HALF_W:0] a_part[2];
    logic signed [HALF_W:0] b_part[2];
    a_part[1] = (HALF_W + 1)'($signed(a[Z_W-1:HALF_W]));
    a_part[0] = $signed({1'b0, a[HALF_W-1:0]});
    b_part[1] = (HALF_W + 1)'($signed(b[Z_W-1:HALF_W]));
    b_part[0] = $signed({1'b0, b[HALF_W-1:0]});
    for (int b_half = 0; b_half < 2; b_half++)
      for (int a_half = 0; a_half < 2; a_half++)
        quarters[b_half][a_half] = quarter_t'(a_part[a_half]) * quarter_t'(b_part[b_half]);
    return quarters;
  endfunction

  function automatic partials_t join_quarters(quarters_t quarters);
    partials_t partials;
    for (int b_half = 0; b_half < 2; b_half++)
      partials[b_half] = (partial_t'(quarters[b_half][1]) <<< HALF_W) +
          partial_t'(quarters[b_half][0]);
    return partials;
  endfunction

  function automatic wide_t join_product(partials_t partials);
    return (wide_t'(partials[1]) <<< HALF_W) + wide_t'(partials[0]);
  endfunction

  logic k_valid_q;
  hoh_eq_meta_t k_meta_q;
  quarters_t [1:0] k_det_q;
  quarters_t [1:0] k_cross_power_q;
  quarters_t [1:0][1:0] k_direct_q;
  quarters_t [1:0][3:0] k_coupled_q;
  quarters_t [1:0] k_noise_q;
  logic signed [NORM_W:0] k_power0_q;
  logic signed [NORM_W:0] k_sigma_q;
  match_t [1:0] k_match0_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) k_valid_q <= 1'b0;
    else k_valid_q <= n_valid_q;
  end

  always_ff @(posedge clk) begin
    k_meta_q <= n_meta_q;
    k_power0_q <= n_power_q[0];
    k_sigma_q <= n_sigma_q;
    k_match0_q <= n_match_q[0];
    k_det_q[0] <= split_multiply(Z_W'(n_diag_q[1]), Z_W'(n_power_q[0]));
    k_det_q[1] <= split_multiply(Z_W'(n_diag_q[0]), Z_W'(n_power_q[1]));
    // Layer 1 and the square of the cross term take the negated cross term, so that each
    // register of the cross term feeds three products rather than five.
    k_cross_power_q[0] <= split_multiply(n_negated_cross_q[0], n_negated_cross_q[0]);
    k_cross_power_q[1] <= split_multiply(n_negated_cross_q[1], n_negated_cross_q[1]);
    for (int part = 0; part < 2; part++) begin
      k_direct_q[0][part] <= split_multiply(Z_W'(n_diag_q[1]), n_match_q[0][part]);
      k_direct_q[1][part] <= split_multiply(Z_W'(n_diag_q[0]), n_match_q[1][part]);
    end
    // g z1 for layer 0, -conj(g) z0 for layer 1
    k_coupled_q[0][0] <= split_multiply(Z_W'(n_cross_q[0]), n_match_q[1][0]);
    k_coupled_q[0][1] <= split_multiply(Z_W'(n_cross_q[1]), n_match_q[1][1]);
    k_coupled_q[0][2] <= split_multiply(Z_W'(n_cross_q[0]), n_match_q[1][1]);
    k_coupled_q[0][3] <= split_multiply(Z_W'(n_cross_q[1]), n_match_q[1][0]);
    k_coupled_q[1][0] <= split_multiply(n_negated_cross_q[0], n_match_q[0][0]);
    k_coupled_q[1][1] <= split_multiply(n_negated_cross_q[1], n_match_q[0][1]);
    k_coupled_q[1][2] <= split_multiply(n_negated_cross_q[0], n_match_q[0][1]);
    k_coupled_q[1][3] <= split_multiply(n_negated_cross_q[1], n_match_q[0][0]);
    k_noise_q[0] <= split_multiply(Z_W'(n_sigma_q), Z_W'(n_diag_q[1]));
    k_noise_q[1] <= split_multiply(Z_W'(n_sigma_q), Z_W'(n_diag_q[0]));
  end

  logic m_valid_q;
  hoh_eq_meta_t m_meta_q;
  partials_t [1:0] m_det_q;
  partials_t [1:0] m_cross_power_q;
  partials_t [1:0][1:0] m_direct_q;
  partials_t [1:0][3:0] m_coupled_q;
  partials_t [1:0] m_noise_q;
  logic signed [NORM_W:0] m_power0_q;
  logic signed [NORM_W:0] m_sigma_q;
  match_t [1:0] m_match0_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) m_valid_q <= 1'b0;
    else m_valid_q <= k_valid_q;
  end

  always_ff @(posedge clk) begin
    m_meta_q <= k_meta_q;
    m_power0_q <= k_power0_q;
    m_sigma_q <= k_sigma_q;
    m_match0_q <= k_match0_q;
    for (int layer = 0; layer < 2; layer++) begin
      m_det_q[layer] <= join_quarters(k_det_q[layer]);
      m_cross_power_q[layer] <= join_quarters(k_cross_power_q[layer]);
      m_noise_q[layer] <= join_quarters(k_noise_q[layer]);
      for (int part = 0; part < 2; part++) begin
        m_direct_q[layer][part] <= join_quarters(k_direct_q[layer][part]);
      end
      for (int term = 0; term < 4; term++) begin
        m_coupled_q[layer][term] <= join_quarters(k_coupled_q[layer][term]);
      end
    end
  end

  // Terms of one sum are added as upper and lower partial sums, then joined in the next stage.
  typedef logic signed [33:0] partial_sum_t;
  typedef partial_sum_t [1:0] partial_sums_t;

  function automatic wide_t join_sum(partial_sums_t sums);
    return (wide_t'(sums[1]) <<< HALF_W) + wide_t'(sums[0]);
  endfunction

  logic c_valid_q;
  hoh_eq_meta_t c_meta_q;
  partial_sums_t [1:0] c_det_q;
  partial_sums_t [1:0][1:0] c_num_q;
  wide_t [1:0] c_noise_q;
  logic signed [NORM_W:0] c_power0_q;
  logic signed [NORM_W:0] c_sigma_q;
  match_t [1:0] c_match0_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) c_valid_q <= 1'b0;
    else c_valid_q <= m_valid_q;
  end

  always_ff @(posedge clk) begin
    c_meta_q <= m_meta_q;
    c_power0_q <= m_power0_q;
    c_sigma_q <= m_sigma_q;
    c_match0_q <= m_match0_q;
    for (int layer = 0; layer < 2; layer++) c_noise_q[layer] <= join_product(m_noise_q[layer]);
    for (int half = 0; half < 2; half++) begin
      for (int layer = 0; layer < 2; layer++) begin
        c_det_q[layer][half] <= partial_sum_t'(m_det_q[layer][half]) -
            partial_sum_t'(m_cross_power_q[0][half]) - partial_sum_t'(m_cross_power_q[1][half]);
      end
      c_num_q[0][0][half] <= partial_sum_t'(m_direct_q[0][0][half]) -
          partial_sum_t'(m_coupled_q[0][0][half]) + partial_sum_t'(m_coupled_q[0][1][half]);
      c_num_q[0][1][half] <= partial_sum_t'(m_direct_q[0][1][half]) -
          partial_sum_t'(m_coupled_q[0][2][half]) - partial_sum_t'(m_coupled_q[0][3][half]);
      c_num_q[1][0][half] <= partial_sum_t'(m_direct_q[1][0][half]) +
          partial_sum_t'(m_coupled_q[1][0][half]) + partial_sum_t'(m_coupled_q[1][1][half]);
      c_num_q[1][1][half] <= partial_sum_t'(m_direct_q[1][1][half]) +
          partial_sum_t'(m_coupled_q[1][2][half]) - partial_sum_t'(m_coupled_q[1][3][half]);
    end
  end

  // per layer numerator, denominator and noise term
  logic q_valid_q;
  hoh_eq_meta_t q_meta_q;
  logic [1:0][DEN_W-1:0] q_den_q;
  wide_t [1:0][1:0] q_num_q;
  logic [1:0][DEN_W-1:0] q_noise_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) q_valid_q <= 1'b0;
    else q_valid_q <= c_valid_q;
  end

  always_ff @(posedge clk) begin
    wide_t det;
    q_meta_q <= c_meta_q;
    if (c_meta_q.mrc) begin
      q_den_q[0] <= DEN_W'(c_power0_q);
      q_den_q[1] <= '0;
      q_num_q[0][0] <= wide_t'(c_match0_q[0]);
      q_num_q[0][1] <= wide_t'(c_match0_q[1]);
      q_num_q[1] <= '0;
      q_noise_q[0] <= DEN_W'(c_sigma_q);
      q_noise_q[1] <= '0;
    end else begin
      for (int layer = 0; layer < 2; layer++) begin
        det = join_sum(c_det_q[layer]);
        q_den_q[layer] <= det < 0 ? '0 : DEN_W'(det);
        q_noise_q[layer] <= DEN_W'(c_noise_q[layer]);
        for (int part = 0; part < 2; part++) q_num_q[layer][part] <= join_sum(c_num_q[layer][part]);
      end
    end
  end

  // reciprocals and dB conversions
  // The dB conversions take one cycle less than the reciprocals, so their results are held a
  // cycle to stay in step with the first reciprocal.
  // verilator lint_off UNUSEDSIGNAL
  logic [1:0] recip_valid;
  logic [1:0][1:0] db_valid;
  // verilator lint_on UNUSEDSIGNAL
  quotient_t [1:0][1:0] quotient;
  quotient_exp_t [1:0] quotient_exp;
  db_t [1:0][1:0] db;

  for (genvar layer = 0; layer < 2; layer++) begin : g_layer
    hoh_eq_recip #(
        .DEN_W(DEN_W),
        .NUM_W(NUM_W)
    ) u_recip (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid_i (q_valid_q),
        .in_den_i   (q_den_q[layer]),
        .in_num_i   (q_num_q[layer]),
        .out_valid_o(recip_valid[layer]),
        .out_quot_o (quotient[layer]),
        .out_exp_o  (quotient_exp[layer])
    );

    hoh_db_conv #(
        .IN_W(DEN_W)
    ) u_signal_db (
        .clk          (clk),
        .rst_n        (rst_n),
        .in_valid_i   (q_valid_q),
        .in_value_i   (q_den_q[layer]),
        .in_exponent_i(8'sd0),
        .out_valid_o  (db_valid[layer][0]),
        .out_db_o     (db[layer][0])
    );

    hoh_db_conv #(
        .IN_W(DEN_W)
    ) u_noise_db (
        .clk          (clk),
        .rst_n        (rst_n),
        .in_valid_i   (q_valid_q),
        .in_value_i   (q_noise_q[layer]),
        .in_exponent_i(8'sd0),
        .out_valid_o  (db_valid[layer][1]),
        .out_db_o     (db[layer][1])
    );
  end

  db_t [1:0][1:0] db_q;

  always_ff @(posedge clk) begin
    db_q <= db;
  end

  hoh_eq_meta_t [RECIP_LATENCY-1:0] meta_delay_q;

  always_ff @(posedge clk) begin
    meta_delay_q <= {meta_delay_q[RECIP_LATENCY-2:0], q_meta_q};
  end

  // output scaling, sqrt(2) and the exponent difference
  logic o_valid_q;
  hoh_eq_meta_t o_meta_q;
  scaled_t [1:0][1:0] o_scaled_q;
  scale_exp_t [1:0] o_exp_q;
  sinr_t [1:0] o_sinr_q;

  function automatic logic signed [DB_W-1:0] db_difference(logic signed [15:0] signal,
                                                           logic signed [15:0] noise);
    logic signed [17:0] difference;
    if (signal == 16'sh8000) return '0;
    difference = 18'(signal) - 18'(noise);
    if (difference > 18'sd32767) return 16'sd32767;
    if (difference < -18'sd32767) return -16'sd32767;
    return DB_W'(difference);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) o_valid_q <= 1'b0;
    else o_valid_q <= recip_valid[0];
  end

  always_ff @(posedge clk) begin
    o_meta_q <= meta_delay_q[RECIP_LATENCY-1];
    for (int layer = 0; layer < 2; layer++) begin
      for (int part = 0; part < 2; part++)
        o_scaled_q[layer][part] <= (QUOT_W + 17)'(quotient[layer][part]) * $signed({1'b0, ROOT_TWO});
      o_exp_q[layer] <= scale_exp_t'(quotient_exp[layer]) +
          scale_exp_t'(meta_delay_q[RECIP_LATENCY-1].shift);
      o_sinr_q[layer] <= db_difference(db_q[layer][0], db_q[layer][1]);
    end
  end

  // code = scaled 2^(exp - 2), 8,192 = 1.0 after the sqrt(2) in Q15, in two stages: the shift
  // by the exponent less one, then the rounding and the limit
  // A right shift by r with rounding is taken as a shift by r - 1, an increment and a halving, so
  // no add precedes the shifter.
  logic r_valid_q;
  hoh_eq_meta_t r_meta_q;
  sinr_t [1:0] r_sinr_q;
  scaled_t [1:0][1:0] r_shifted_q;
  logic [1:0] r_saturate_q;
  logic [1:0] r_vanish_q;
  logic [1:0][1:0] r_zero_q;
  logic [1:0][1:0] r_positive_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) r_valid_q <= 1'b0;
    else r_valid_q <= o_valid_q;
  end

  always_ff @(posedge clk) begin
    r_meta_q <= o_meta_q;
    r_sinr_q <= o_sinr_q;
    for (int layer = 0; layer < 2; layer++) begin
      scale_exp_t right;
      right = scale_exp_t'(2) - o_exp_q[layer];
      r_saturate_q[layer] <= right <= 0;
      r_vanish_q[layer]   <= right > scale_exp_t'(QUOT_W + 16);
      for (int part = 0; part < 2; part++) begin
        r_shifted_q[layer][part] <= o_scaled_q[layer][part] >>> (right - scale_exp_t'(1));
        r_zero_q[layer][part] <= o_scaled_q[layer][part] == '0;
        r_positive_q[layer][part] <= o_scaled_q[layer][part] > 0;
      end
    end
  end

  function automatic logic signed [15:0] estimate_code(scaled_t shifted, logic saturate,
                                                       logic vanish, logic zero, logic positive);
    scaled_t value;
    if (saturate) begin
      if (zero) return '0;
      return positive ? 16'sd32767 : -16'sd32768;
    end
    if (vanish) value = '0;
    else value = (shifted + scaled_t'(1)) >>> 1;
    if (value > 32767) return 16'sd32767;
    if (value < -32768) return -16'sd32768;
    return 16'(value);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) result_valid_o <= 1'b0;
    else result_valid_o <= r_valid_q;
  end

  always_ff @(posedge clk) begin
    result_o.meta <= r_meta_q;
    for (int layer = 0; layer < 2; layer++) begin
      result_o.x[layer].re <= estimate_code(
          r_shifted_q[layer][0],
          r_saturate_q[layer],
          r_vanish_q[layer],
          r_zero_q[layer][0],
          r_positive_q[layer][0]
      );
      result_o.x[layer].im <= estimate_code(
          r_shifted_q[layer][1],
          r_saturate_q[layer],
          r_vanish_q[layer],
          r_zero_q[layer][1],
          r_positive_q[layer][1]
      );
    end
    result_o.sinr0 <= r_sinr_q[0];
    result_o.sinr1 <= r_meta_q.mrc ? '0 : r_sinr_q[1];
    if (r_meta_q.mrc) result_o.x[1] <= '0;
  end

endmodule
