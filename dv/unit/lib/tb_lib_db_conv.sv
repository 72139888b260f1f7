module tb_lib_db_conv;

  localparam int unsigned IN_W = 40;
  localparam int unsigned RANDOM_PER_OCTAVE = 6;
  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam real LOG10_2 = 0.30102999566398120;
  localparam int DB_LIMIT = 32767;

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic                   in_valid;
  logic        [IN_W-1:0] in_value;
  logic signed [     7:0] in_exponent;
  logic                   out_valid;
  logic signed [    15:0] out_db;

  always #5 clk = !clk;

  hoh_db_conv #(
      .IN_W(IN_W)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid_i   (in_valid),
      .in_value_i   (in_value),
      .in_exponent_i(in_exponent),
      .out_valid_o  (out_valid),
      .out_db_o     (out_db)
  );

  int  expected_queue[$];
  int  sent;
  int  checked;
  int  errors;
  int  exact;
  int  off_by_one;
  int  saturated;
  int  error_sum;
  real mean_error;
  bit  sending;

  // reference: round(2560 log10(value)) clamped to the signed 16-bit range, zero as the minimum
  function automatic int reference_db(logic [IN_W-1:0] value, int exponent);
    real db;
    if (value == '0) return -32768;
    db = 2560.0 * ($log10(real'(value)) + real'(exponent) * LOG10_2);
    db = $floor(db + 0.5);
    if (db > DB_LIMIT) return DB_LIMIT;
    if (db < -DB_LIMIT) return -DB_LIMIT;
    return int'(db);
  endfunction

  task automatic send(input logic [IN_W-1:0] value, input int exponent);
    @(negedge clk);
    in_valid = 1'b1;
    in_value = value;
    in_exponent = 8'(exponent);
    expected_queue.push_back(reference_db(value, exponent));
    sent++;
  endtask

  // every exponent, every leading-one position, random and edge mantissas
  initial begin
    logic [63:0] bits;
    logic [IN_W-1:0] value;
    in_valid = 1'b0;
    in_value = '0;
    in_exponent = '0;
    sent = 0;
    sending = 1'b1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int exponent = -128; exponent < 128; exponent++) begin
      send('0, exponent);
      for (int lead = 0; lead < IN_W; lead++) begin
        send(IN_W'(1) << lead, exponent);
        send((IN_W'(1) << (lead + 1)) - 1'b1, exponent);
        for (int k = 0; k < RANDOM_PER_OCTAVE; k++) begin
          bits  = {$urandom(), $urandom()};
          value = (IN_W'(bits) & ((IN_W'(1) << lead) - 1'b1)) | (IN_W'(1) << lead);
          send(value, exponent);
        end
      end
      if ($urandom_range(0, 3) == 0) begin
        @(negedge clk);
        in_valid = 1'b0;
      end
    end
    // every table index and interpolation step of one octave
    for (int mantissa = 0; mantissa < 2 ** 16; mantissa++) begin
      bits = {$urandom(), $urandom()};
      value = (IN_W'(1) << (IN_W - 1)) | (IN_W'(mantissa) << (IN_W - 17)) |
          (IN_W'(bits) & ((IN_W'(1) << (IN_W - 17)) - 1'b1));
      send(value, -(IN_W - 1) + $urandom_range(0, 40) - 20);
    end
    @(negedge clk);
    in_valid = 1'b0;
    sending  = 1'b0;
  end

  initial begin
    int expected;
    int difference;
    checked = 0;
    errors = 0;
    exact = 0;
    off_by_one = 0;
    saturated = 0;
    error_sum = 0;
    forever begin
      @(posedge clk);
      #1;
      if (!sending && expected_queue.size() == 0) break;
      if (!out_valid) continue;
      if (expected_queue.size() == 0) begin
        $error("db_conv: output with no input");
        errors++;
        continue;
      end
      expected   = expected_queue.pop_front();
      difference = int'(out_db) - expected;
      checked++;
      error_sum += difference;
      if (expected == DB_LIMIT || expected == -DB_LIMIT) saturated++;
      if (difference == 0) begin
        exact++;
      end else if ((difference == 1 || difference == -1) && expected != -32768) begin
        off_by_one++;
      end else begin
        $error("db_conv: got %0d, expected %0d", out_db, expected);
        errors++;
      end
    end
    if (checked != sent || checked == 0) begin
      $error("db_conv: %0d sent, %0d checked", sent, checked);
      errors++;
    end
    // rounding to nearest leaves no bias, where truncation would leave half an LSB
    mean_error = real'(error_sum) / real'(checked);
    if (mean_error > 0.05 || mean_error < -0.05) begin
      $error("db_conv: mean error %0.4f LSB", mean_error);
      errors++;
    end
    $display(
        "db_conv latency %0d: %0d values, %0d exact, %0d off by one LSB, mean error %0.5f LSB, %0d saturated, %0d errors",
        dut.LATENCY, checked, exact, off_by_one, mean_error, saturated, errors);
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
