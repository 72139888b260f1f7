module hoh_eq_recip
  import hoh_eq_tables_pkg::*;
#(
    parameter int unsigned DEN_W = 40,
    parameter int unsigned NUM_W = 44,
    parameter int unsigned EXP_W = 8
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         in_valid_i,
    input  logic        [     DEN_W-1:0] in_den_i,
    input  logic signed [1:0][NUM_W-1:0] in_num_i,
    output logic                         out_valid_o,
    output logic signed [1:0][     19:0] out_quot_o,
    output logic signed [     EXP_W-1:0] out_exp_o
);

  localparam int unsigned LATENCY = 9;
  localparam int unsigned POS_W = $clog2(NUM_W > DEN_W ? NUM_W : DEN_W);

  typedef logic signed [NUM_W-1:0] num_t;
  typedef logic signed [17:0] mantissa_t;
  typedef logic signed [EXP_W-1:0] exp_t;

  logic [LATENCY:1] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[LATENCY-1:1], in_valid_i};
  end

  assign out_valid_o = valid_q[LATENCY];

  // input register
  logic [DEN_W-1:0] den_q1;
  num_t num_q1[2];

  always_ff @(posedge clk) begin
    if (in_valid_i) begin
      den_q1 <= in_den_i;
      num_q1[0] <= $signed(in_num_i[0]);
      num_q1[1] <= $signed(in_num_i[1]);
    end
  end

  // leading ones of the denominator and of the larger numerator part
  logic [POS_W-1:0] den_lead_q2;
  logic [POS_W-1:0] num_lead_q2;
  logic zero_q2;
  logic [DEN_W-1:0] den_q2;
  num_t num_q2[2];

  always_ff @(posedge clk) begin
    logic [NUM_W-1:0] magnitude;
    logic [POS_W-1:0] lead;
    lead = '0;
    for (int bit_index = 0; bit_index < DEN_W; bit_index++)
      if (den_q1[bit_index]) lead = POS_W'(bit_index);
    den_lead_q2 <= lead;
    magnitude = (num_q1[0] < 0 ? NUM_W'(-num_q1[0]) : NUM_W'(num_q1[0])) |
        (num_q1[1] < 0 ? NUM_W'(-num_q1[1]) : NUM_W'(num_q1[1]));
    lead = '0;
    for (int bit_index = 0; bit_index < NUM_W; bit_index++)
      if (magnitude[bit_index]) lead = POS_W'(bit_index);
    num_lead_q2 <= lead;
    zero_q2 <= den_q1 == '0;
    den_q2 <= den_q1;
    num_q2 <= num_q1;
  end

  // denominator to [2^15, 2^16) with the seed of its upper bits, numerator parts below 2^17, and
  // the exponent between them
  logic [15:0] mantissa_q3;
  logic [17:0] seed_q3;
  mantissa_t num_q3[2];
  exp_t exp_q3;
  logic zero_q3;

  // the shifted numerator is below 2^17 by construction, so its upper bits go unread
  // verilator lint_off UNUSEDSIGNAL
  always_ff @(posedge clk) begin
    logic [15:0] mantissa;
    num_t shifted;
    zero_q3 <= zero_q2;
    if (den_lead_q2 >= POS_W'(15)) mantissa = 16'(den_q2 >> (den_lead_q2 - POS_W'(15)));
    else mantissa = 16'(den_q2 << (POS_W'(15) - den_lead_q2));
    mantissa_q3 <= mantissa;
    seed_q3 <= eq_recip_seed(mantissa[14:8]);
    for (int part = 0; part < 2; part++) begin
      if (num_lead_q2 >= POS_W'(16)) shifted = num_q2[part] >>> (num_lead_q2 - POS_W'(16));
      else shifted = num_q2[part] <<< (POS_W'(16) - num_lead_q2);
      num_q3[part] <= mantissa_t'(shifted);
    end
    exp_q3 <= exp_t'(num_lead_q2) - exp_t'(den_lead_q2) - exp_t'(1);
  end
  // verilator lint_on UNUSEDSIGNAL

  // newton step, r1 = r0 (2 - x r0), rounded at each shift
  logic [33:0] error_q4;
  logic [17:0] seed_q4;
  mantissa_t num_q4[2];
  exp_t exp_q4;
  logic zero_q4;

  always_ff @(posedge clk) begin
    error_q4 <= 34'(mantissa_q3) * 34'(seed_q3);
    seed_q4 <= seed_q3;
    num_q4 <= num_q3;
    exp_q4 <= exp_q3;
    zero_q4 <= zero_q3;
  end

  logic [18:0] correction_q5;
  logic [17:0] seed_q5;
  mantissa_t num_q5[2];
  exp_t exp_q5;
  logic zero_q5;

  always_ff @(posedge clk) begin
    logic [34:0] remainder;
    remainder = 35'h2_0000_0000 - 35'(error_q4) + 35'h4000;
    correction_q5 <= 19'(remainder >> 15);
    seed_q5 <= seed_q4;
    num_q5 <= num_q4;
    exp_q5 <= exp_q4;
    zero_q5 <= zero_q4;
  end

  // the seed times the upper and the lower ten bits of the correction, then their sum
  logic [27:0] upper_q6;
  logic [27:0] lower_q6;
  mantissa_t num_q6[2];
  exp_t exp_q6;
  logic zero_q6;

  always_ff @(posedge clk) begin
    upper_q6 <= 28'(seed_q5) * 28'(correction_q5[18:10]);
    lower_q6 <= 28'(seed_q5) * 28'(correction_q5[9:0]);
    num_q6 <= num_q5;
    exp_q6 <= exp_q5;
    zero_q6 <= zero_q5;
  end

  logic [17:0] recip_q7;
  mantissa_t num_q7[2];
  exp_t exp_q7;
  logic zero_q7;

  always_ff @(posedge clk) begin
    recip_q7 <= 18'(((37'(upper_q6) << 10) + 37'(lower_q6) + 37'h1_0000) >> 17);
    num_q7 <= num_q6;
    exp_q7 <= exp_q6;
    zero_q7 <= zero_q6;
  end

  // quotient = out_quot 2^out_exp; num/den = num_m r1 2^(exp - 32), with the product registered
  // as the partials of the reciprocal's upper and lower nine bits
  logic signed [27:0] upper_q8[2];
  logic signed [27:0] lower_q8[2];
  exp_t exp_q8;
  logic zero_q8;

  always_ff @(posedge clk) begin
    for (int part = 0; part < 2; part++) begin
      upper_q8[part] <= 28'(num_q7[part]) * $signed({1'b0, recip_q7[17:9]});
      lower_q8[part] <= 28'(num_q7[part]) * $signed({1'b0, recip_q7[8:0]});
    end
    exp_q8  <= exp_q7;
    zero_q8 <= zero_q7;
  end

  always_ff @(posedge clk) begin
    logic signed [36:0] product;
    for (int part = 0; part < 2; part++) begin
      product = (37'(upper_q8[part]) <<< 9) + 37'(lower_q8[part]);
      out_quot_o[part] <= zero_q8 ? '0 : 20'((product + 37'sh8000) >>> 16);
    end
    out_exp_o <= exp_q8 - exp_t'(16);
  end

endmodule
