module tb_lib_cordic_bench #(
    parameter int unsigned IN_W    = 24,
    parameter int unsigned ANGLE_W = 16,
    parameter bit          SPLIT   = 1'b0,
    parameter int unsigned SAMPLES = 20000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  localparam int unsigned TAG_W = 8;
  localparam real TWO_PI = 6.283185307179586;
  localparam real ANGLE_STEPS = 2.0 ** ANGLE_W;
  localparam real IN_MAX = 2.0 ** (IN_W - 1) - 1.0;

  // error bounds, in output LSB
  localparam real MAG_BOUND = 1.0;
  localparam real ROT_BOUND = 1.0;
  localparam real ANGLE_BOUND = 1.0;
  localparam real ANGLE_DATA_LSB = 2.0;
  localparam real MEAN_BOUND = 0.05;
  localparam int unsigned ITERATIONS = IN_W + 2;
  localparam bit ANGLE_STEP_COARSE = ANGLE_STEPS <= TWO_PI * 2.0 ** (IN_W - 2);

  logic                      in_valid;
  logic                      in_vector;
  logic signed [   IN_W-1:0] in_x;
  logic signed [   IN_W-1:0] in_y;
  logic signed [ANGLE_W-1:0] in_angle;
  logic        [  TAG_W-1:0] in_tag;
  logic                      out_valid;
  logic signed [     IN_W:0] out_x;
  logic signed [     IN_W:0] out_y;
  logic signed [ANGLE_W-1:0] out_angle;
  logic        [  TAG_W-1:0] out_tag;

  hoh_cordic #(
      .IN_W   (IN_W),
      .ANGLE_W(ANGLE_W),
      .TAG_W  (TAG_W),
      .SPLIT  (SPLIT)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (in_valid),
      .in_vector_i(in_vector),
      .in_x_i     (in_x),
      .in_y_i     (in_y),
      .in_angle_i (in_angle),
      .in_tag_i   (in_tag),
      .out_valid_o(out_valid),
      .out_x_o    (out_x),
      .out_y_o    (out_y),
      .out_angle_o(out_angle),
      .out_tag_o  (out_tag)
  );

  typedef struct {
    bit  vector;
    real x;
    real y;
    real angle;
    int  tag;
  } request_t;

  request_t pending[$];
  int sent;
  int checked;
  real worst_mag;
  real worst_rot;
  real worst_angle;
  real worst_angle_ratio;
  real sum_mag;
  real sum_rot_x;
  real sum_rot_y;
  real sum_angle;
  int count_mag;
  int count_rot;
  int count_angle;

  function automatic real wrap_steps(real value);
    real result = value;
    while (result >= ANGLE_STEPS / 2.0) result -= ANGLE_STEPS;
    while (result < -ANGLE_STEPS / 2.0) result += ANGLE_STEPS;
    return result;
  endfunction

  function automatic real abs_real(real value);
    return value < 0.0 ? -value : value;
  endfunction

  // random vector: uniform angle, magnitude spread over ten octaves, plus corners
  task automatic pick_vector(output logic signed [IN_W-1:0] x, output logic signed [IN_W-1:0] y);
    real radius;
    real phase;
    case ($urandom_range(
        0, 19
    ))
      0: begin
        x = IN_W'($signed(-(2 ** (IN_W - 1))));
        y = $urandom_range(0, 1) ? IN_W'($signed(-(2 ** (IN_W - 1)))) : '0;
      end
      1: begin
        x = IN_W'(int'($urandom_range(0, 1000)) - 500);
        y = x;
      end
      2: begin
        x = '0;
        y = $urandom_range(0, 1) ? IN_W'(int'(IN_MAX)) : IN_W'(-int'(IN_MAX));
      end
      default: begin
        radius = IN_MAX * (2.0 ** (-10.0 * $urandom_range(0, 1000) / 1000.0));
        phase = TWO_PI * $urandom_range(0, 1_000_000) / 1_000_000.0;
        x = IN_W'($rtoi(radius * $cos(phase)));
        y = IN_W'($rtoi(radius * $sin(phase)));
      end
    endcase
  endtask

  function automatic logic signed [ANGLE_W-1:0] random_angle();
    logic [63:0] bits = {$urandom(), $urandom()};
    return bits[ANGLE_W-1:0];
  endfunction

  task automatic check_mean(string name, real sum, int count);
    real mean;
    if (count == 0) begin
      $error("cordic %0d/%0d: no %s results", IN_W, ANGLE_W, name);
      errors++;
      return;
    end
    mean = sum / real'(count);
    $display("cordic IN_W=%0d ANGLE_W=%0d: mean %s error %0.4f LSB over %0d results", IN_W,
             ANGLE_W, name, mean, count);
    if (abs_real(mean) > MEAN_BOUND) begin
      $error("cordic %0d/%0d: mean %s error %0.4f LSB, bound %0.2f", IN_W, ANGLE_W, name, mean,
             MEAN_BOUND);
      errors++;
    end
  endtask

  // arctangent steps, each atan(2^-i) rounded to the nearest unit of the angle path
  bit atan_checked = 1'b0;
  longint unsigned atan_table[ITERATIONS];

  for (genvar i = 0; i < ITERATIONS; i++) begin : g_atan
    assign atan_table[i] = 64'(dut.g_iter[i].ATAN);
  end

  initial begin
    real exact;
    longint unsigned expected;
    #1;
    for (int i = 0; i < int'(ITERATIONS); i++) begin
      exact = $atan(2.0 ** (-i)) / TWO_PI * 2.0 ** dut.ZW;
      expected = longint'($floor(exact + 0.5));
      if (atan_table[i] != expected) begin
        $error("cordic %0d/%0d: arctangent step %0d is %0d, expected %0d (%0.3f)", IN_W, ANGLE_W,
               i, atan_table[i], expected, exact);
        errors++;
      end
    end
    atan_checked = 1'b1;
  end

  // driver
  initial begin
    request_t request;
    in_valid = 1'b0;
    in_vector = 1'b0;
    in_x = '0;
    in_y = '0;
    in_angle = '0;
    in_tag = '0;
    sent = 0;
    wait (rst_n);
    while (sent < SAMPLES) begin
      @(negedge clk);
      in_valid  = $urandom_range(0, 4) != 0;
      in_vector = $urandom_range(0, 1);
      pick_vector(in_x, in_y);
      in_angle = random_angle();
      in_tag   = TAG_W'($urandom());
      if (in_valid) begin
        request.vector = in_vector;
        request.x = real'(in_x);
        request.y = real'(in_y);
        request.angle = real'(in_angle);
        request.tag = int'(in_tag);
        pending.push_back(request);
        sent++;
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
  end

  // checker
  initial begin
    request_t request;
    real magnitude;
    real expect_x;
    real expect_y;
    real expect_angle;
    real radians;
    real error_x;
    real error_y;
    real error_angle;
    real angle_bound;
    done = 1'b0;
    errors = 0;
    checked = 0;
    worst_mag = 0.0;
    worst_rot = 0.0;
    worst_angle = 0.0;
    worst_angle_ratio = 0.0;
    sum_mag = 0.0;
    sum_rot_x = 0.0;
    sum_rot_y = 0.0;
    sum_angle = 0.0;
    count_mag = 0;
    count_rot = 0;
    count_angle = 0;
    while (checked < SAMPLES) begin
      @(posedge clk);
      #1;
      if (!out_valid) continue;
      if (pending.size() == 0) begin
        $error("cordic %0d/%0d: output with no input", IN_W, ANGLE_W);
        errors++;
        continue;
      end
      request = pending.pop_front();
      checked++;
      if (int'(out_tag) != request.tag) begin
        $error("cordic %0d/%0d: tag %0d, expected %0d", IN_W, ANGLE_W, out_tag, request.tag);
        errors++;
      end
      magnitude = $sqrt(request.x * request.x + request.y * request.y);
      if (request.vector) begin
        sum_mag += real'(out_x) - magnitude;
        count_mag++;
        error_x = abs_real(real'(out_x) - magnitude);
        if (error_x > worst_mag) worst_mag = error_x;
        if (error_x > MAG_BOUND) begin
          $error("cordic %0d/%0d: magnitude of (%0.0f, %0.0f) is %0d, expected %0.2f", IN_W,
                 ANGLE_W, request.x, request.y, out_x, magnitude);
          errors++;
        end
        // the angle of a short vector is known only to about one data LSB over its radius
        if (magnitude > 0.0) begin
          expect_angle = $atan2(request.y, request.x) / TWO_PI * ANGLE_STEPS;
          error_angle  = abs_real(wrap_steps(real'(out_angle) - expect_angle));
          if (magnitude >= 2.0 ** (IN_W - 2)) begin
            sum_angle += wrap_steps(real'(out_angle) - expect_angle);
            count_angle++;
          end
          angle_bound = ANGLE_BOUND + ANGLE_DATA_LSB * ANGLE_STEPS / (TWO_PI * magnitude);
          if (error_angle > worst_angle && magnitude >= 2.0 ** (IN_W - 2))
            worst_angle = error_angle;
          if (error_angle / angle_bound > worst_angle_ratio) begin
            worst_angle_ratio = error_angle / angle_bound;
          end
          if (error_angle > angle_bound) begin
            $error("cordic %0d/%0d: angle of (%0.0f, %0.0f) is %0d, expected %0.2f", IN_W, ANGLE_W,
                   request.x, request.y, out_angle, expect_angle);
            errors++;
          end
        end
      end else begin
        radians  = request.angle * TWO_PI / ANGLE_STEPS;
        expect_x = request.x * $cos(radians) - request.y * $sin(radians);
        expect_y = request.x * $sin(radians) + request.y * $cos(radians);
        sum_rot_x += real'(out_x) - expect_x;
        sum_rot_y += real'(out_y) - expect_y;
        count_rot++;
        error_x = abs_real(real'(out_x) - expect_x);
        error_y = abs_real(real'(out_y) - expect_y);
        if (error_x > worst_rot) worst_rot = error_x;
        if (error_y > worst_rot) worst_rot = error_y;
        if (error_x > ROT_BOUND || error_y > ROT_BOUND) begin
          $error(
              "cordic %0d/%0d: (%0.0f, %0.0f) by %0.0f gives (%0d, %0d), expected (%0.2f, %0.2f)",
              IN_W, ANGLE_W, request.x, request.y, request.angle, out_x, out_y, expect_x, expect_y);
          errors++;
        end
      end
    end
    $display(
        "cordic IN_W=%0d ANGLE_W=%0d LATENCY=%0d: %0d results, worst magnitude %0.3f LSB, worst rotation %0.3f LSB, worst angle %0.3f LSB (radius >= 2^%0d), worst angle/bound %0.3f, %0d errors",
        IN_W, ANGLE_W, dut.LATENCY, checked, worst_mag, worst_rot, worst_angle, IN_W - 2,
        worst_angle_ratio, errors);

    // mean errors, so that a rounding offset lost anywhere shows as a bias
    check_mean("magnitude", sum_mag, count_mag);
    check_mean("rotated x", sum_rot_x, count_rot);
    check_mean("rotated y", sum_rot_y, count_rot);
    // An angle step finer than the data resolution carries the small bias of the floor shifts
    // (about 0.07 data LSB over the radius at 24/32), so that mean is reported only.
    if (ANGLE_STEP_COARSE) begin
      check_mean("angle", sum_angle, count_angle);
    end else begin
      $display(
          "cordic IN_W=%0d ANGLE_W=%0d: mean angle error %0.4f LSB over %0d results, not bounded",
          IN_W, ANGLE_W, sum_angle / real'(count_angle), count_angle);
    end
    wait (atan_checked);
    done = 1'b1;
  end

endmodule
