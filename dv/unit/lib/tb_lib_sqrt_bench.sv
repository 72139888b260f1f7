module tb_lib_sqrt_bench #(
    parameter int unsigned IN_W       = 12,
    parameter bit          EXHAUSTIVE = 1'b1,
    parameter int unsigned SAMPLES    = 3000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  logic              start;
  logic [  IN_W-1:0] radicand;
  logic              busy;
  logic              finished;
  logic [IN_W/2-1:0] root;

  hoh_sqrt #(
      .IN_W(IN_W)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .start_i   (start),
      .radicand_i(radicand),
      .busy_o    (busy),
      .done_o    (finished),
      .root_o    (root)
  );

  int checked;

  // reference from the real square root, corrected to the exact floor
  function automatic longint unsigned floor_root(longint unsigned value);
    longint unsigned guess = longint'($floor($sqrt(real'(value))));
    while (guess * guess > value) guess--;
    while ((guess + 1) * (guess + 1) <= value) guess++;
    return guess;
  endfunction

  task automatic run_one(input logic [IN_W-1:0] value);
    longint unsigned expected;
    @(negedge clk);
    start = 1'b1;
    radicand = value;
    @(negedge clk);
    start = 1'b0;
    radicand = 'x;
    while (!finished) @(negedge clk);
    expected = floor_root(64'(value));
    checked++;
    if (64'(root) != expected) begin
      $error("sqrt %0d: root of %0d is %0d, expected %0d", IN_W, value, root, expected);
      errors++;
    end
    repeat ($urandom_range(0, 2)) @(negedge clk);
  endtask

  initial begin
    logic [63:0] bits;
    done = 1'b0;
    errors = 0;
    checked = 0;
    start = 1'b0;
    radicand = '0;
    wait (rst_n);
    if (EXHAUSTIVE) begin
      for (int v = 0; v < 2 ** IN_W; v++) run_one(IN_W'(v));
    end else begin
      run_one('1);
      run_one('0);
      for (int i = 0; i < SAMPLES; i++) begin
        bits = {$urandom(), $urandom()};
        run_one(IN_W'(bits >> (64 - $urandom_range(1, IN_W))));
      end
    end
    $display("sqrt %0d latency %0d: %0d roots, %0d errors", IN_W, dut.LATENCY, checked, errors);
    done = 1'b1;
  end

endmodule
