module tb_lib_fifo;

  localparam int unsigned BENCHES = 4;
  localparam int unsigned WATCHDOG_CYCLES = 200_000;

  logic clk = 1'b0;
  logic [BENCHES-1:0] done;
  int errors[BENCHES];

  always #5 clk = !clk;

  tb_lib_fifo_bench #(
      .WIDTH(8),
      .DEPTH(5),
      .RAM  (1'b0)
  ) u_odd (
      .clk(clk),
      .done(done[0]),
      .errors(errors[0])
  );
  tb_lib_fifo_bench #(
      .WIDTH(16),
      .DEPTH(1),
      .RAM  (1'b0)
  ) u_single (
      .clk(clk),
      .done(done[1]),
      .errors(errors[1])
  );
  tb_lib_fifo_bench #(
      .WIDTH(72),
      .DEPTH(100),
      .RAM  (1'b1)
  ) u_ram (
      .clk(clk),
      .done(done[2]),
      .errors(errors[2])
  );
  tb_lib_fifo_bench #(
      .WIDTH(40),
      .DEPTH(200),
      .RAM  (1'b1)
  ) u_ram_deep (
      .clk(clk),
      .done(done[3]),
      .errors(errors[3])
  );

  tb_lib_verdict #(
      .BENCHES        (BENCHES),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_verdict (
      .clk   (clk),
      .done  (done),
      .errors(errors)
  );

endmodule
