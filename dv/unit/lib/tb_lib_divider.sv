module tb_lib_divider;

  localparam int unsigned BENCHES = 5;
  localparam int unsigned WATCHDOG_CYCLES = 1_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [BENCHES-1:0] done;
  int errors[BENCHES];

  always #5 clk = !clk;

  // exhaustive at small widths, random at full widths
  tb_lib_divider_bench #(
      .NUM_W(6),
      .DEN_W(4),
      .QUO_W(5),
      .FRAC(2),
      .EXHAUSTIVE(1'b1)
  ) u_small (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[0]),
      .errors(errors[0])
  );
  tb_lib_divider_bench #(
      .NUM_W(5),
      .DEN_W(5),
      .QUO_W(8),
      .FRAC(0),
      .EXHAUSTIVE(1'b1)
  ) u_integer (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[1]),
      .errors(errors[1])
  );
  tb_lib_divider_bench #(
      .NUM_W(32),
      .DEN_W(32),
      .QUO_W(32),
      .FRAC(0),
      .EXHAUSTIVE(1'b0)
  ) u_full (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[2]),
      .errors(errors[2])
  );
  tb_lib_divider_bench #(
      .NUM_W(40),
      .DEN_W(24),
      .QUO_W(20),
      .FRAC(16),
      .EXHAUSTIVE(1'b0)
  ) u_frac (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[3]),
      .errors(errors[3])
  );

  // FRAC left at its default of 0
  tb_lib_divider_bench #(
      .NUM_W(6),
      .DEN_W(5),
      .QUO_W(6),
      .FRAC(0),
      .EXHAUSTIVE(1'b1),
      .FRAC_SET(1'b0)
  ) u_default (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[4]),
      .errors(errors[4])
  );

  initial begin
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  end

  tb_lib_verdict #(
      .BENCHES        (BENCHES),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_verdict (
      .clk   (clk),
      .done  (done),
      .errors(errors)
  );

endmodule
