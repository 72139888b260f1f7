module tb_lib_sqrt;

  localparam int unsigned BENCHES = 3;
  localparam int unsigned WATCHDOG_CYCLES = 1_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [BENCHES-1:0] done;
  int errors[BENCHES];

  always #5 clk = !clk;

  tb_lib_sqrt_bench #(
      .IN_W(12),
      .EXHAUSTIVE(1'b1)
  ) u_small (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[0]),
      .errors(errors[0])
  );
  tb_lib_sqrt_bench #(
      .IN_W(32),
      .EXHAUSTIVE(1'b0)
  ) u_word (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[1]),
      .errors(errors[1])
  );
  tb_lib_sqrt_bench #(
      .IN_W(48),
      .EXHAUSTIVE(1'b0)
  ) u_wide (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[2]),
      .errors(errors[2])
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
