module tb_lib_ram_sp_bench #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 16,
    parameter bit          MACRO = 1'b0,
    parameter int unsigned OPS   = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  hoh_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk    (clk),
      .en_i   (en),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  logic [ WIDTH-1:0] model         [DEPTH];
  bit                written       [DEPTH];
  logic [ WIDTH-1:0] expected;
  bit                expect_valid;
  int                reads_checked;
  logic [ADDR_W-1:0] recent        [    8];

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
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    expect_valid = 1'b0;
    reads_checked = 0;
    foreach (recent[i]) recent[i] = '0;

    if (dut.USE_MACRO != MACRO) begin
      $error("ram_sp %0dx%0d: storage kind %0d, expected %0d", DEPTH, WIDTH, dut.USE_MACRO, MACRO);
      errors++;
    end

    for (int op = 0; op < OPS; op++) begin
      @(negedge clk);

      // read data, held until the next read
      if (expect_valid && rdata !== expected) begin
        $error("ram_sp %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
        errors++;
      end
      if (expect_valid) begin
        reads_checked++;
      end

      en = $urandom_range(0, 3) != 0;
      we = $urandom_range(0, 1) != 0;
      case ($urandom_range(
          0, 5
      ))
        0: addr = ADDR_W'(DEPTH - 1);
        1, 2: addr = recent[$urandom_range(0, 7)];
        default: addr = ADDR_W'($urandom_range(0, DEPTH - 1));
      endcase
      wdata = random_word();

      if (en && we) begin
        model[addr] = wdata;
        written[addr] = 1'b1;
        recent[$urandom_range(0, 7)] = addr;
      end else if (en) begin
        expect_valid = written[addr];
        expected = model[addr];
      end
    end

    @(negedge clk);
    en = 1'b0;
    if (reads_checked < OPS / 8) begin
      $error("ram_sp %0dx%0d: only %0d reads checked", DEPTH, WIDTH, reads_checked);
      errors++;
    end
    $display("ram_sp %0dx%0d macro=%0d: %0d read cycles checked, %0d errors", DEPTH, WIDTH,
             dut.USE_MACRO, reads_checked, errors);
    done = 1'b1;
  end

endmodule
