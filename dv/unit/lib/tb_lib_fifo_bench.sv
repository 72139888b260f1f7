module tb_lib_fifo_bench #(
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned DEPTH  = 5,
    parameter bit          RAM    = 1'b0,
    parameter int unsigned CYCLES = 20000,
    parameter int unsigned SEED   = 1
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);

  logic               rst_n;
  logic               clear;
  logic               in_valid;
  logic               in_ready;
  logic [  WIDTH-1:0] in_data;
  logic               out_valid;
  logic               out_ready;
  logic [  WIDTH-1:0] out_data;
  logic [LEVEL_W-1:0] level;

  hoh_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_i    (clear),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .level_o    (level)
  );

  logic [WIDTH-1:0] model[$];
  int pushes;
  int pops;
  int full_cycles;
  int resets;
  int clears;
  int first_cycle_attempts;
  int push_percent;
  int pop_percent;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int b = 0; b < WIDTH; b += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  initial begin
    done = 1'b0;
    errors = 0;
    pushes = 0;
    pops = 0;
    full_cycles = 0;
    resets = 0;
    clears = 0;
    first_cycle_attempts = 0;
    // a falling edge at the start, so the flops see reset whatever their start state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    clear = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    push_percent = 50;
    pop_percent = 50;

    if (dut.USE_RAM != RAM) begin
      $error("fifo %0dx%0d: storage kind %0d, expected %0d", WIDTH, DEPTH, dut.USE_RAM, RAM);
      errors++;
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // state seen after the last edge
      if (32'(level) != model.size()) begin
        $error("fifo %0dx%0d: level %0d, model %0d", WIDTH, DEPTH, level, model.size());
        errors++;
      end
      if (32'(level) == DEPTH) full_cycles++;

      // traffic phases: fill, drain, balanced
      if (cycle % 500 == 0) begin
        case ($urandom_range(
            0, 2
        ))
          0: begin
            push_percent = 90;
            pop_percent  = 20;
          end
          1: begin
            push_percent = 20;
            pop_percent  = 90;
          end
          default: begin
            push_percent = $urandom_range(30, 100);
            pop_percent  = $urandom_range(30, 100);
          end
        endcase
      end

      // reset or clear in mid-traffic, then an access in the first cycle after
      if ($urandom_range(0, 999) == 0) begin
        rst_n = 1'b0;
        resets++;
        model.delete();
        repeat ($urandom_range(1, 3)) @(negedge clk);
        if (in_ready || out_valid) begin
          $error("fifo %0dx%0d: ready or valid in reset", WIDTH, DEPTH);
          errors++;
        end
        rst_n = 1'b1;
        first_cycle_attempts++;
        in_valid  = 1'b1;
        in_data   = random_word();
        out_ready = 1'b1;
        if (in_ready) model.push_back(in_data);
        continue;
      end

      clear = $urandom_range(0, 999) == 0;
      in_valid = $urandom_range(1, 100) <= push_percent;
      in_data = random_word();
      out_ready = $urandom_range(1, 100) <= pop_percent;

      #1;
      if (clear) begin
        clears++;
        model.delete();
        continue;
      end
      if (out_valid && out_ready) begin
        if (model.size() == 0) begin
          $error("fifo %0dx%0d: pop from empty model", WIDTH, DEPTH);
          errors++;
        end else begin
          if (out_data !== model[0]) begin
            $error("fifo %0dx%0d: out %h, expected %h", WIDTH, DEPTH, out_data, model[0]);
            errors++;
          end
          void'(model.pop_front());
          pops++;
        end
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
        pushes++;
      end
    end

    @(negedge clk);
    in_valid  = 1'b0;
    out_ready = 1'b0;
    if (full_cycles == 0 || resets == 0 || pops < int'(CYCLES / 8)) begin
      $error("fifo %0dx%0d: traffic too thin (%0d full cycles, %0d resets, %0d pops)", WIDTH,
             DEPTH, full_cycles, resets, pops);
      errors++;
    end
    $display(
        "fifo %0dx%0d ram=%0d: %0d pushes, %0d pops, %0d full cycles, %0d resets, %0d clears, %0d errors",
        WIDTH, DEPTH, dut.USE_RAM, pushes, pops, full_cycles, resets, clears, errors);
    done = 1'b1;
  end

endmodule
