module tb_lib_sync_2ff;

  localparam int unsigned WIDTH = 4;
  localparam logic [WIDTH-1:0] RESET_VALUE = 4'b1010;
  localparam int unsigned CYCLES = 5000;
  localparam int unsigned WATCHDOG_CYCLES = 20_000;

  logic             clk = 1'b0;
  logic             rst_n;
  logic [WIDTH-1:0] d;
  logic [WIDTH-1:0] q;
  logic [WIDTH-1:0] history       [1];
  int               valid_history;
  int               errors;
  int               checked;
  int               resets;

  always #5 clk = !clk;

  hoh_sync_2ff #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (d),
      .q_o  (q)
  );

  initial begin
    errors = 0;
    checked = 0;
    resets = 0;
    valid_history = 0;
    d = '0;
    // a falling edge at the start, so the flops see reset in two-state simulation too
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (q !== RESET_VALUE) begin
      $error("sync_2ff: %b in reset, expected %b", q, RESET_VALUE);
      errors++;
    end
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      // the value driven two falling edges ago, once past the reset value
      if (valid_history >= 1) begin
        checked++;
        if (q !== history[0]) begin
          $error("sync_2ff: %b, expected %b", q, history[0]);
          errors++;
        end
      end else if (q !== RESET_VALUE && valid_history == 0) begin
        $error("sync_2ff: %b right after reset, expected %b", q, RESET_VALUE);
        errors++;
      end
      history[0] = d;
      valid_history++;
      d = WIDTH'($urandom());

      // reset in mid-run, released on a falling edge
      if ($urandom_range(0, 199) == 0) begin
        #2 rst_n = 1'b0;
        #1;
        resets++;
        if (q !== RESET_VALUE) begin
          $error("sync_2ff: %b after reset assertion, expected %b", q, RESET_VALUE);
          errors++;
        end
        @(negedge clk);
        rst_n = 1'b1;
        valid_history = 0;
      end
    end
    if (checked < int'(CYCLES / 2) || resets == 0) begin
      $error("sync_2ff: %0d checks, %0d resets", checked, resets);
      errors++;
    end
    $display("sync_2ff: %0d cycles checked, %0d resets, %0d errors", checked, resets, errors);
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
