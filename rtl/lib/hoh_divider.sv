module hoh_divider #(
    parameter int unsigned NUM_W = 32,
    parameter int unsigned DEN_W = 32,
    parameter int unsigned QUO_W = 32,
    parameter int unsigned FRAC  = 0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             start_i,
    input  logic [NUM_W-1:0] numerator_i,
    input  logic [DEN_W-1:0] denominator_i,
    output logic             busy_o,
    output logic             done_o,
    output logic [QUO_W-1:0] quotient_o,
    output logic             by_zero_o
);

  localparam int unsigned DIVIDEND_W = NUM_W + FRAC;
  localparam int unsigned STEPS = DIVIDEND_W;
  localparam int unsigned COUNT_W = $clog2(STEPS + 1);
  // cycles from the start cycle to the done cycle
  // verilator lint_off UNUSEDPARAM
  localparam int unsigned LATENCY = STEPS + 1;
  // verilator lint_on UNUSEDPARAM

  if (QUO_W < 2 || DEN_W < 1 || NUM_W < 1) begin : g_bad_width
    $error("hoh_divider: widths out of range");
  end

  logic                  busy_q;
  logic                  done_q;
  logic [   COUNT_W-1:0] count_q;
  logic [DIVIDEND_W-1:0] dividend_q;
  logic [     DEN_W-1:0] denominator_q;
  logic [     DEN_W-1:0] remainder_q;
  logic [     QUO_W-1:0] partial_q;
  logic                  overflow_q;
  logic                  by_zero_q;
  logic [     QUO_W-1:0] quotient_q;

  logic [       DEN_W:0] trial;
  logic [       DEN_W:0] difference;
  logic                  quotient_bit;
  logic [     DEN_W-1:0] remainder_next;
  logic [     QUO_W-1:0] partial_next;
  logic                  overflow_next;
  logic                  last_step;
  logic [DIVIDEND_W-1:0] dividend_start;

  always_comb begin
    dividend_start = '0;
    dividend_start[DIVIDEND_W-1-:NUM_W] = numerator_i;
  end

  // restoring step
  assign trial = {remainder_q, dividend_q[DIVIDEND_W-1]};
  assign difference = trial - {1'b0, denominator_q};
  assign quotient_bit = !difference[DEN_W];
  assign remainder_next = quotient_bit ? difference[DEN_W-1:0] : trial[DEN_W-1:0];
  assign partial_next = {partial_q[QUO_W-2:0], quotient_bit};
  assign overflow_next = overflow_q || partial_q[QUO_W-1];
  assign last_step = count_q == COUNT_W'(1);

  // control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
      count_q <= '0;
    end else begin
      done_q <= busy_q && last_step;
      if (!busy_q && start_i) begin
        busy_q  <= 1'b1;
        count_q <= COUNT_W'(STEPS);
      end else if (busy_q) begin
        busy_q  <= !last_step;
        count_q <= count_q - 1'b1;
      end
    end
  end

  // datapath
  always_ff @(posedge clk) begin
    if (!busy_q && start_i) begin
      dividend_q <= dividend_start;
      denominator_q <= denominator_i;
      remainder_q <= '0;
      partial_q <= '0;
      overflow_q <= 1'b0;
      by_zero_q <= denominator_i == '0;
    end else if (busy_q) begin
      dividend_q  <= dividend_q << 1;
      remainder_q <= remainder_next;
      partial_q   <= partial_next;
      overflow_q  <= overflow_next;
    end
  end

  // result, saturated
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quotient_q <= '0;
      by_zero_o  <= 1'b0;
    end else if (busy_q && last_step) begin
      quotient_q <= (overflow_next || by_zero_q) ? '1 : partial_next;
      by_zero_o  <= by_zero_q;
    end
  end

  assign busy_o = busy_q;
  assign done_o = done_q;
  assign quotient_o = quotient_q;

endmodule
