module hoh_track_divide
  import hoh_pkg::*;
  import hoh_track_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // frequency error: the angle over the span, and the word: the offset over the points
    input  logic                        angle_start_i,
    input  logic signed [  ERROR_W-1:0] angle_i,
    input  logic        [   SPAN_W-1:0] span_i,
    input  logic                        word_start_i,
    input  logic        [DIV_NUM_W-1:0] offset_abs_i,
    input  logic        [ POINTS_W-1:0] points_i,
    output logic                        done_o,
    output logic                        by_zero_o,
    output logic        [  PHASE_W-1:0] word_o,
    output logic        [  ERROR_W-1:0] error_magnitude_o
);

  localparam int unsigned ERROR_MAX = 2 ** (ERROR_W - 1) - 1;

  logic div_start;
  logic [DIV_NUM_W-1:0] div_numerator;
  logic [POINTS_W-1:0] div_denominator;
  logic [DIV_QUO_W-1:0] div_quotient;
  // the divider's busy is not needed
  // verilator lint_off UNUSEDSIGNAL
  logic div_busy;
  // verilator lint_on UNUSEDSIGNAL

  hoh_divider #(
      .NUM_W(DIV_NUM_W),
      .DEN_W(POINTS_W),
      .QUO_W(DIV_QUO_W),
      .FRAC (1)
  ) u_divider (
      .clk          (clk),
      .rst_n        (rst_n),
      .start_i      (div_start),
      .numerator_i  (div_numerator),
      .denominator_i(div_denominator),
      .busy_o       (div_busy),
      .done_o       (done_o),
      .quotient_o   (div_quotient),
      .by_zero_o    (by_zero_o)
  );

  // operands
  always_comb begin
    logic signed [ERROR_W:0] angle;
    angle = (ERROR_W + 1)'(angle_i);
    angle = angle < 0 ? -angle : angle;
    div_start = angle_start_i;
    div_numerator = DIV_NUM_W'(angle) << 7;
    div_denominator = span_i;
    if (word_start_i) begin
      div_start = 1'b1;
      div_numerator = offset_abs_i;
      div_denominator = points_i;
    end
  end

  // rounded results, half up; the word keeps 32 bits, as it wraps anyway
  // the sums' low bits are the dropped halves
  // verilator lint_off UNUSEDSIGNAL
  always_comb begin
    logic [PHASE_W:0] word_sum;
    logic [ERROR_W:0] error_sum;
    word_sum = div_quotient[PHASE_W:0] + 1'b1;
    word_o = word_sum[PHASE_W:1];
    error_sum = {1'b0, div_quotient[ERROR_W-1:0]} + 1'b1;
    error_magnitude_o = error_sum[ERROR_W:1];
    if (div_quotient[DIV_QUO_W-1:ERROR_W] != '0 || div_quotient[ERROR_W-1:0] == '1) begin
      error_magnitude_o = ERROR_W'(ERROR_MAX);
    end
  end
  // verilator lint_on UNUSEDSIGNAL

endmodule
