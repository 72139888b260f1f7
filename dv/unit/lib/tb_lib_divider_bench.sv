module tb_lib_divider_bench #(
    parameter int unsigned NUM_W      = 6,
    parameter int unsigned DEN_W      = 4,
    parameter int unsigned QUO_W      = 5,
    parameter int unsigned FRAC       = 2,
    parameter bit          EXHAUSTIVE = 1'b1,
    parameter int unsigned SAMPLES    = 3000,
    parameter bit          FRAC_SET   = 1'b1
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  logic             start;
  logic [NUM_W-1:0] numerator;
  logic [DEN_W-1:0] denominator;
  logic             busy;
  logic             finished;
  logic [QUO_W-1:0] quotient;
  logic             by_zero;

  int               latency;

  // FRAC_SET low leaves FRAC at its default, which the model takes as 0
  if (FRAC_SET) begin : g_frac_set
    hoh_divider #(
        .NUM_W(NUM_W),
        .DEN_W(DEN_W),
        .QUO_W(QUO_W),
        .FRAC (FRAC)
    ) dut (
        .clk          (clk),
        .rst_n        (rst_n),
        .start_i      (start),
        .numerator_i  (numerator),
        .denominator_i(denominator),
        .busy_o       (busy),
        .done_o       (finished),
        .quotient_o   (quotient),
        .by_zero_o    (by_zero)
    );
    assign latency = dut.LATENCY;
  end else begin : g_frac_default
    hoh_divider #(
        .NUM_W(NUM_W),
        .DEN_W(DEN_W),
        .QUO_W(QUO_W)
    ) dut (
        .clk          (clk),
        .rst_n        (rst_n),
        .start_i      (start),
        .numerator_i  (numerator),
        .denominator_i(denominator),
        .busy_o       (busy),
        .done_o       (finished),
        .quotient_o   (quotient),
        .by_zero_o    (by_zero)
    );
    assign latency = dut.LATENCY;
  end

  int checked;
  int saturated;

  // reference in 128-bit integers
  task automatic run_one(input logic [NUM_W-1:0] num, input logic [DEN_W-1:0] den);
    logic [127:0] expected;
    logic [127:0] limit;
    bit           expect_zero;
    @(negedge clk);
    start = 1'b1;
    numerator = num;
    denominator = den;
    @(negedge clk);
    start = 1'b0;
    numerator = 'x;
    denominator = 'x;
    while (!finished) @(negedge clk);
    limit = (128'd1 << QUO_W) - 1;
    expect_zero = den == '0;
    if (expect_zero) begin
      expected = limit;
    end else begin
      expected = (128'(num) << FRAC) / 128'(den);
      if (expected > limit) begin
        expected = limit;
        saturated++;
      end
    end
    checked++;
    if (128'(quotient) != expected || by_zero != expect_zero) begin
      $error("divider %0d/%0d/%0d frac %0d: %0d / %0d gives %0d (zero %0b), expected %0d", NUM_W,
             DEN_W, QUO_W, FRAC, num, den, quotient, by_zero, expected);
      errors++;
    end
    repeat ($urandom_range(0, 2)) @(negedge clk);
  endtask

  function automatic logic [63:0] random_bits(int unsigned width);
    logic [63:0] bits = {$urandom(), $urandom()};
    // favor short operands so that every quotient size shows up
    return bits >> (64 - $urandom_range(1, width));
  endfunction

  initial begin
    done = 1'b0;
    errors = 0;
    checked = 0;
    saturated = 0;
    start = 1'b0;
    numerator = '0;
    denominator = '0;
    wait (rst_n);
    if (EXHAUSTIVE) begin
      for (int n = 0; n < 2 ** NUM_W; n++) begin
        for (int d = 0; d < 2 ** DEN_W; d++) begin
          run_one(NUM_W'(n), DEN_W'(d));
        end
      end
    end else begin
      run_one('1, '1);
      run_one('1, DEN_W'(1));
      run_one('0, '1);
      run_one('1, '0);
      for (int i = 0; i < SAMPLES; i++) begin
        run_one(NUM_W'(random_bits(NUM_W)), DEN_W'(random_bits(DEN_W)));
      end
    end
    $display("divider %0d/%0d/%0d frac %0d latency %0d: %0d quotients, %0d saturated, %0d errors",
             NUM_W, DEN_W, QUO_W, FRAC, latency, checked, saturated, errors);
    done = 1'b1;
  end

endmodule
