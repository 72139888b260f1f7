module hoh_eq_recip
  import hoh_eq_tables_pkg::*;
#(
    parameter int unsigned DEN_W = 40,
    parameter int unsigned NUM_W = 44,
    parameter int unsigned OUT_W = 24
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           in_valid_i,
    input  logic        [       DEN_W-1:0] in_den_i,
    input  logic signed [1:0][NUM_W-1:0]   in_num_i,
    output logic                           out_valid_o,
    output logic signed [1:0][OUT_W-1:0]   out_quot_o
);

  localparam int unsigned LATENCY = 8;
  localparam int unsigned POS_W = $clog2(DEN_W);
  localparam int unsigned NORM_W = 24;
  localparam logic signed [NORM_W-1:0] NORM_MAX = {1'b0, {(NORM_W - 1) {1'b1}}};
  localparam logic signed [OUT_W-1:0] OUT_MAX = {1'b0, {(OUT_W - 1) {1'b1}}};

  typedef logic signed [NUM_W-1:0] num_t;
  typedef logic signed [NORM_W-1:0] norm_t;

  logic [LATENCY:1] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[LATENCY-1:1], in_valid_i};
  end

  assign out_valid_o = valid_q[LATENCY];

  function automatic logic signed [NORM_W-1:0] saturate_norm(logic signed [NUM_W+15:0] value);
    if (value > (NUM_W + 16)'(NORM_MAX)) return NORM_MAX;
    if (value < -(NUM_W + 16)'(NORM_MAX)) return -NORM_MAX;
    return NORM_W'(value);
  endfunction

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

  // leading one
  logic [POS_W-1:0] lead_q2;
  logic zero_q2;
  logic [DEN_W-1:0] den_q2;
  num_t num_q2[2];

  always_ff @(posedge clk) begin
    logic [POS_W-1:0] lead;
    lead = '0;
    for (int bit_index = 0; bit_index < DEN_W; bit_index++)
      if (den_q1[bit_index]) lead = POS_W'(bit_index);
    lead_q2 <= lead;
    zero_q2 <= den_q1 == '0;
    den_q2 <= den_q1;
    num_q2 <= num_q1;
  end

  // normalize the denominator to [2^15, 2^16) and the numerator with it
  logic [15:0] mantissa_q3;
  norm_t num_q3[2];
  logic zero_q3;

  always_ff @(posedge clk) begin
    logic signed [NUM_W+15:0] wide;
    zero_q3 <= zero_q2;
    if (lead_q2 >= POS_W'(15)) begin
      mantissa_q3 <= 16'(den_q2 >> (lead_q2 - POS_W'(15)));
      for (int part = 0; part < 2; part++)
        num_q3[part] <= saturate_norm((NUM_W + 16)'(num_q2[part] >>> (lead_q2 - POS_W'(15))));
    end else begin
      mantissa_q3 <= 16'(den_q2 << (POS_W'(15) - lead_q2));
      for (int part = 0; part < 2; part++) begin
        wide = (NUM_W + 16)'(num_q2[part]) <<< (POS_W'(15) - lead_q2);
        num_q3[part] <= saturate_norm(wide);
      end
    end
  end

  // seed
  logic [15:0] mantissa_q4;
  logic [17:0] seed_q4;
  norm_t num_q4[2];
  logic zero_q4;

  always_ff @(posedge clk) begin
    mantissa_q4 <= mantissa_q3;
    seed_q4 <= eq_recip_seed(mantissa_q3[14:8]);
    num_q4 <= num_q3;
    zero_q4 <= zero_q3;
  end

  // newton step, r1 = r0 (2 - x r0)
  logic [33:0] error_q5;
  logic [17:0] seed_q5;
  norm_t num_q5[2];
  logic zero_q5;

  always_ff @(posedge clk) begin
    error_q5 <= 34'(mantissa_q4) * 34'(seed_q4);
    seed_q5 <= seed_q4;
    num_q5 <= num_q4;
    zero_q5 <= zero_q4;
  end

  logic [18:0] correction_q6;
  logic [17:0] seed_q6;
  norm_t num_q6[2];
  logic zero_q6;

  always_ff @(posedge clk) begin
    logic [34:0] remainder;
    remainder = 35'h2_0000_0000 - 35'(error_q5);
    correction_q6 <= 19'(remainder >> 15);
    seed_q6 <= seed_q5;
    num_q6 <= num_q5;
    zero_q6 <= zero_q5;
  end

  logic [17:0] recip_q7;
  norm_t num_q7[2];
  logic zero_q7;

  always_ff @(posedge clk) begin
    recip_q7 <= 18'((37'(seed_q6) * 37'(correction_q6)) >> 17);
    num_q7 <= num_q6;
    zero_q7 <= zero_q6;
  end

  // quotient in 2^-16
  always_ff @(posedge clk) begin
    logic signed [NORM_W+18:0] product;
    logic signed [NORM_W+2:0] quotient;
    for (int part = 0; part < 2; part++) begin
      product = (NORM_W + 19)'(num_q7[part]) * $signed({1'b0, recip_q7});
      quotient = (NORM_W + 3)'(product >>> 16);
      if (zero_q7) out_quot_o[part] <= '0;
      else if (quotient > (NORM_W + 3)'(OUT_MAX)) out_quot_o[part] <= OUT_MAX;
      else if (quotient < -(NORM_W + 3)'(OUT_MAX)) out_quot_o[part] <= -OUT_MAX;
      else out_quot_o[part] <= OUT_W'(quotient);
    end
  end

endmodule
