module tb_lib_reset_sync;

  localparam int unsigned PULSES = 300;
  localparam int unsigned WATCHDOG_CYCLES = 50_000;

  logic clk = 1'b0;
  logic rst_n_async;
  logic rst_n;
  int   errors;
  int   edges_high;

  always #5 clk = !clk;

  hoh_reset_sync dut (
      .clk          (clk),
      .rst_n_async_i(rst_n_async),
      .rst_n_o      (rst_n)
  );

  // count rising edges since the input went high
  always @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) edges_high <= 0;
    else edges_high <= edges_high + 1;
  end

  // the output must never release before two edges have seen the input high
  always @(posedge rst_n) begin
    #0;
    if (edges_high != 2) begin
      $error("reset_sync: released after %0d edges", edges_high);
      errors++;
    end
  end

  initial begin
    errors = 0;
    // a falling edge at the start, so the flops see reset in two-state simulation too
    rst_n_async = 1'b1;
    #1 rst_n_async = 1'b0;
    #22;
    if (rst_n !== 1'b0) begin
      $error("reset_sync: not in reset at start");
      errors++;
    end
    for (int pulse = 0; pulse < PULSES; pulse++) begin
      // release and assert at random phases, never on a rising edge
      @(posedge clk);
      #($urandom_range(1, 9));
      rst_n_async = 1'b1;
      repeat ($urandom_range(3, 6)) @(posedge clk);
      #1;
      if (rst_n !== 1'b1) begin
        $error("reset_sync: still in reset after release");
        errors++;
      end
      #($urandom_range(1, 8));
      rst_n_async = 1'b0;
      #1;
      if (rst_n !== 1'b0) begin
        $error("reset_sync: assertion did not reach the output at once");
        errors++;
      end
      // short pulses that end before the second edge
      if ($urandom_range(0, 1)) begin
        @(negedge clk);
        rst_n_async = 1'b1;
        @(posedge clk);
        #1 rst_n_async = 1'b0;
        #1;
        if (rst_n !== 1'b0) begin
          $error("reset_sync: released after one edge");
          errors++;
        end
      end
      #($urandom_range(10, 30));
    end
    $display("reset_sync: %0d reset pulses, %0d errors", PULSES, errors);
    if (errors != 0) begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
