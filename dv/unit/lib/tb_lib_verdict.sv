module tb_lib_verdict #(
    parameter int unsigned BENCHES         = 1,
    parameter int unsigned WATCHDOG_CYCLES = 100_000
) (
    input logic               clk,
    input logic [BENCHES-1:0] done,
    input int                 errors[BENCHES]
);

  int total;

  initial begin
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total != 0) begin
      $fatal(1, "TEST FAILED: %0d errors", total);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
