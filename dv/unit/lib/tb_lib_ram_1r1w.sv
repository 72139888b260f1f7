module tb_lib_ram_1r1w;

  localparam int unsigned BENCHES = 4;
  localparam int unsigned WATCHDOG_CYCLES = 100_000;

  logic clk = 1'b0;
  logic [BENCHES-1:0] done;
  int errors[BENCHES];

  always #5 clk = !clk;

  // each register file shape, tiled in depth and width, and flops
  tb_lib_ram_1r1w_bench #(
      .DEPTH(1000),
      .WIDTH(70),
      .MACRO(1'b1)
  ) u_tiled (
      .clk(clk),
      .done(done[0]),
      .errors(errors[0])
  );
  tb_lib_ram_1r1w_bench #(
      .DEPTH(64),
      .WIDTH(128),
      .MACRO(1'b1)
  ) u_square (
      .clk(clk),
      .done(done[1]),
      .errors(errors[1])
  );
  tb_lib_ram_1r1w_bench #(
      .DEPTH(32),
      .WIDTH(150),
      .MACRO(1'b1)
  ) u_shallow (
      .clk(clk),
      .done(done[2]),
      .errors(errors[2])
  );
  tb_lib_ram_1r1w_bench #(
      .DEPTH(20),
      .WIDTH(24),
      .MACRO(1'b0)
  ) u_flop (
      .clk(clk),
      .done(done[3]),
      .errors(errors[3])
  );

  initial begin
    $display("macros: tiled %0d/%0d x %0d, square %0d/%0d x %0d, shallow %0d/%0d x %0d",
             u_tiled.dut.MACRO, u_tiled.dut.ROWS, u_tiled.dut.COLS, u_square.dut.MACRO,
             u_square.dut.ROWS, u_square.dut.COLS, u_shallow.dut.MACRO, u_shallow.dut.ROWS,
             u_shallow.dut.COLS);
    if (u_tiled.dut.MACRO != 9 || u_square.dut.MACRO != 10 || u_shallow.dut.MACRO != 11) begin
      $fatal(1, "TEST FAILED: register file choice differs from the plan of this test");
    end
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
