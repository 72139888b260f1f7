module tb_lib_ram_sp;

  localparam int unsigned BENCHES = 5;
  localparam int unsigned WATCHDOG_CYCLES = 100_000;

  logic clk = 1'b0;
  logic [BENCHES-1:0] done;
  int errors[BENCHES];

  always #5 clk = !clk;

  // tiling in depth and width, one deep macro, a narrow one, a wide one, and flops
  tb_lib_ram_sp_bench #(
      .DEPTH(1000),
      .WIDTH(70),
      .MACRO(1'b1)
  ) u_tiled (
      .clk(clk),
      .done(done[0]),
      .errors(errors[0])
  );
  tb_lib_ram_sp_bench #(
      .DEPTH(8192),
      .WIDTH(33),
      .MACRO(1'b1)
  ) u_deep (
      .clk(clk),
      .done(done[1]),
      .errors(errors[1])
  );
  tb_lib_ram_sp_bench #(
      .DEPTH(64),
      .WIDTH(100),
      .MACRO(1'b1)
  ) u_narrow (
      .clk(clk),
      .done(done[2]),
      .errors(errors[2])
  );
  tb_lib_ram_sp_bench #(
      .DEPTH(256),
      .WIDTH(300),
      .MACRO(1'b1)
  ) u_wide (
      .clk(clk),
      .done(done[3]),
      .errors(errors[3])
  );
  tb_lib_ram_sp_bench #(
      .DEPTH(48),
      .WIDTH(20),
      .MACRO(1'b0)
  ) u_flop (
      .clk(clk),
      .done(done[4]),
      .errors(errors[4])
  );

  initial begin
    $display("macros: tiled %0d/%0d x %0d, deep %0d x %0d, narrow %0d x %0d, wide %0d x %0d",
             u_tiled.dut.MACRO, u_tiled.dut.ROWS, u_tiled.dut.COLS, u_deep.dut.MACRO,
             u_deep.dut.ROWS, u_narrow.dut.MACRO, u_narrow.dut.COLS, u_wide.dut.MACRO,
             u_wide.dut.COLS);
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
