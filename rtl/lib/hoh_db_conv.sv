module hoh_db_conv
  import hoh_lib_tables_pkg::*;
#(
    parameter int unsigned IN_W = 40
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid_i,
    input  logic        [IN_W-1:0] in_value_i,
    input  logic signed [     7:0] in_exponent_i,
    output logic                   out_valid_o,
    output logic signed [    15:0] out_db_o
);

  localparam int unsigned LATENCY = 8;
  localparam int unsigned INDEX_W = DB_TABLE_BITS;
  localparam int unsigned FRACTION_W = 10;
  localparam int unsigned MANTISSA_W = 1 + INDEX_W + FRACTION_W;
  localparam int unsigned NORM_W = IN_W > MANTISSA_W ? IN_W : MANTISSA_W;
  localparam int unsigned POS_W = $clog2(NORM_W);
  localparam int unsigned OCTAVE_W = 10;
  localparam int unsigned SUM_W = 30;
  localparam int unsigned TABLE_W = 18;
  localparam int unsigned RAMP_W = TABLE_W + FRACTION_W;
  localparam logic signed [SUM_W-1:0] DB_MAX = SUM_W'(32767);
  localparam logic signed [SUM_W-1:0] DB_MIN = -SUM_W'(32767);
  localparam logic signed [15:0] DB_ZERO = 16'sh8000;
  localparam logic signed [SUM_W-1:0] PER_OCTAVE = SUM_W'(DB_PER_OCTAVE);

  logic [LATENCY:1] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-1:1], in_valid_i};
    end
  end

  // input register
  logic        [NORM_W-1:0] value_q1;
  logic signed [       7:0] exponent_q1;
  logic                     zero_q1;
  logic        [NORM_W-1:0] value_wide;

  always_comb begin
    value_wide = '0;
    value_wide[IN_W-1:0] = in_value_i;
  end

  always_ff @(posedge clk) begin
    if (in_valid_i) begin
      value_q1 <= value_wide;
      exponent_q1 <= in_exponent_i;
      zero_q1 <= in_value_i == '0;
    end
  end

  // leading one
  logic        [   POS_W-1:0] lead;
  logic        [   POS_W-1:0] lead_q2;
  logic        [  NORM_W-1:0] value_q2;
  logic signed [OCTAVE_W-1:0] octave_q2;
  logic                       zero_q2;

  always_comb begin
    lead = '0;
    for (int unsigned b = 0; b < NORM_W; b++) begin
      if (value_q1[b]) begin
        lead = POS_W'(b);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      lead_q2   <= lead;
      value_q2  <= value_q1;
      octave_q2 <= OCTAVE_W'(exponent_q1) + OCTAVE_W'(lead);
      zero_q2   <= zero_q1;
    end
  end

  // normalize
  // the leading one and the bits below the interpolation fraction are dropped
  // verilator lint_off UNUSEDSIGNAL
  logic        [    NORM_W-1:0] normalized;
  // verilator lint_on UNUSEDSIGNAL
  logic        [   INDEX_W-1:0] index_q3;
  logic        [FRACTION_W-1:0] fraction_q3;
  logic signed [  OCTAVE_W-1:0] octave_q3;
  logic                         zero_q3;

  assign normalized = value_q2 << (POS_W'(NORM_W - 1) - lead_q2);

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      index_q3 <= normalized[NORM_W-2-:INDEX_W];
      fraction_q3 <= normalized[NORM_W-2-INDEX_W-:FRACTION_W];
      octave_q3 <= octave_q2;
      zero_q3 <= zero_q2;
    end
  end

  // table lookup and octave scaling
  logic        [   TABLE_W-1:0] low_q4;
  logic        [   TABLE_W-1:0] high_q4;
  logic signed [     SUM_W-1:0] octave_db_q4;
  logic        [FRACTION_W-1:0] fraction_q4;
  logic                         zero_q4;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      low_q4 <= DB_MANTISSA[(INDEX_W+1)'(index_q3)];
      high_q4 <= DB_MANTISSA[(INDEX_W+1)'(index_q3)+1'b1];
      octave_db_q4 <= SUM_W'(octave_q3) * PER_OCTAVE;
      fraction_q4 <= fraction_q3;
      zero_q4 <= zero_q3;
    end
  end

  // interpolation step
  logic        [   TABLE_W-1:0] step_q5;
  logic        [   TABLE_W-1:0] base_q5;
  logic signed [     SUM_W-1:0] octave_db_q5;
  logic        [FRACTION_W-1:0] fraction_q5;
  logic                         zero_q5;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      step_q5 <= high_q4 - low_q4;
      base_q5 <= low_q4;
      octave_db_q5 <= octave_db_q4;
      fraction_q5 <= fraction_q4;
      zero_q5 <= zero_q4;
    end
  end

  logic        [ RAMP_W-1:0] ramp_q6;
  logic        [TABLE_W-1:0] base_q6;
  logic signed [  SUM_W-1:0] octave_db_q6;
  logic                      zero_q6;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      ramp_q6 <= RAMP_W'(step_q5) * RAMP_W'(fraction_q5);
      base_q6 <= base_q5;
      octave_db_q6 <= octave_db_q5;
      zero_q6 <= zero_q5;
    end
  end

  // sum in 2^-8 of 1/256 dB
  logic signed [SUM_W-1:0] total_q7;
  logic                    zero_q7;

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      total_q7 <= octave_db_q6 + SUM_W'(base_q6) + SUM_W'(ramp_q6 >> FRACTION_W);
      zero_q7  <= zero_q6;
    end
  end

  // round and saturate
  logic signed [SUM_W-1:0] rounded;
  logic signed [     15:0] db_q8;

  assign rounded = (total_q7 + SUM_W'(1 << (DB_FRAC - 1))) >>> DB_FRAC;

  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      if (zero_q7) begin
        db_q8 <= DB_ZERO;
      end else if (rounded > DB_MAX) begin
        db_q8 <= 16'(DB_MAX);
      end else if (rounded < DB_MIN) begin
        db_q8 <= 16'(DB_MIN);
      end else begin
        db_q8 <= 16'(rounded);
      end
    end
  end

  assign out_valid_o = valid_q[LATENCY];
  assign out_db_o = db_q8;

endmodule
