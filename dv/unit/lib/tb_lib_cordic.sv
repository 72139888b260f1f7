module tb_lib_cordic;

  localparam int unsigned BENCHES = 4;
  localparam int unsigned WATCHDOG_CYCLES = 100_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [BENCHES-1:0] done;
  int errors[BENCHES];

  always #5 clk = !clk;

  // the default, the rotator's 32-bit angle, a narrow one, and the default with split adds
  tb_lib_cordic_bench #(
      .IN_W(24),
      .ANGLE_W(16)
  ) u_default (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[0]),
      .errors(errors[0])
  );
  tb_lib_cordic_bench #(
      .IN_W(24),
      .ANGLE_W(32)
  ) u_rotator (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[1]),
      .errors(errors[1])
  );
  tb_lib_cordic_bench #(
      .IN_W(16),
      .ANGLE_W(12)
  ) u_narrow (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[2]),
      .errors(errors[2])
  );

  tb_lib_cordic_bench #(
      .IN_W(24),
      .ANGLE_W(16),
      .SPLIT(1'b1)
  ) u_split (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[3]),
      .errors(errors[3])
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
