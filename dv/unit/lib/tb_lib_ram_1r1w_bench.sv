module tb_lib_ram_1r1w_bench #(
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

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;

  hoh_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk      (clk),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data)
  );

  logic [ WIDTH-1:0] model         [DEPTH];
  bit                written       [DEPTH];
  logic [ WIDTH-1:0] expected;
  bit                expect_valid;
  int                reads_checked;
  int                same_address;
  int                just_written;
  logic [ADDR_W-1:0] last_write;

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
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    expect_valid = 1'b0;
    reads_checked = 0;
    same_address = 0;
    just_written = 0;
    last_write = '0;

    if (dut.USE_MACRO != MACRO) begin
      $error("ram_1r1w %0dx%0d: storage kind %0d, expected %0d", DEPTH, WIDTH, dut.USE_MACRO,
             MACRO);
      errors++;
    end

    for (int op = 0; op < OPS; op++) begin
      @(negedge clk);

      // read data in the cycle after the read
      if (expect_valid) begin
        reads_checked++;
        if (rd_data !== expected) begin
          $error("ram_1r1w %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rd_data, expected);
          errors++;
        end
      end

      wr_en   = $urandom_range(0, 2) != 0;
      rd_en   = $urandom_range(0, 2) != 0;
      wr_addr = ADDR_W'($urandom_range(0, DEPTH - 1));
      wr_data = random_word();
      case ($urandom_range(
          0, 5
      ))
        0: rd_addr = wr_addr;
        1, 2: rd_addr = last_write;
        3: rd_addr = ADDR_W'(DEPTH - 1);
        default: rd_addr = ADDR_W'($urandom_range(0, DEPTH - 1));
      endcase

      // a read beside a write of the same address returns the old word
      expect_valid = rd_en && written[rd_addr];
      expected = model[rd_addr];
      if (rd_en && wr_en && rd_addr == wr_addr) same_address++;
      if (rd_en && rd_addr == last_write) just_written++;
      if (wr_en) begin
        model[wr_addr] = wr_data;
        written[wr_addr] = 1'b1;
        last_write = wr_addr;
      end
    end

    @(negedge clk);
    wr_en = 1'b0;
    rd_en = 1'b0;
    if (reads_checked < OPS / 4 || same_address < OPS / 50) begin
      $error("ram_1r1w %0dx%0d: too few cases (%0d reads, %0d same address)", DEPTH, WIDTH,
             reads_checked, same_address);
      errors++;
    end
    $display(
        "ram_1r1w %0dx%0d macro=%0d: %0d reads, %0d same-address, %0d of the last write, %0d errors",
        DEPTH, WIDTH, dut.USE_MACRO, reads_checked, same_address, just_written, errors);
    done = 1'b1;
  end

endmodule
