module hoh_ram_1r1w
  import hoh_ram_pkg::*;
#(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     wr_en_i,
    input  logic [$clog2(DEPTH)-1:0] wr_addr_i,
    input  logic [        WIDTH-1:0] wr_data_i,
    input  logic                     rd_en_i,
    input  logic [$clog2(DEPTH)-1:0] rd_addr_i,
    output logic [        WIDTH-1:0] rd_data_o
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam bit USE_MACRO = DEPTH * WIDTH > FLOP_MAX_BITS;
  localparam int unsigned MACRO = cheapest_macro(1'b1, DEPTH, WIDTH);
  localparam int unsigned TILE_DEPTH = MACRO_DEPTH[MACRO];
  localparam int unsigned TILE_WIDTH = MACRO_WIDTH[MACRO];
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;

  if (USE_MACRO) begin : g_macro
    localparam int unsigned FULL_ADDR_W = ROW_W + TILE_ADDR_W;
    localparam int unsigned WIDE_W = COLS * TILE_WIDTH;

    logic                   pend_valid_q;
    logic [     ADDR_W-1:0] pend_addr_q;
    logic [      WIDTH-1:0] pend_data_q;
    logic [FULL_ADDR_W-1:0] pend_addr_full;
    logic [      ROW_W-1:0] pend_row;
    logic [     WIDE_W-1:0] pend_data_wide;
    logic [FULL_ADDR_W-1:0] rd_addr_full;
    logic [      ROW_W-1:0] rd_row;
    logic                   rd_bypass;
    // verilator lint_off UNUSEDSIGNAL
    logic [     WIDE_W-1:0] rdata_wide     [ROWS];
    // verilator lint_on UNUSEDSIGNAL
    logic [      WIDTH-1:0] rdata_live;
    logic                   read_q;
    logic [      WIDTH-1:0] hold_q;

    // write buffer
    // Every write is held for one cycle and committed on the next edge. A read of the buffered
    // address is served from the buffer and never reaches the macro, so no macro sees a read and
    // a write of one address on the same edge, where its output is undefined.
    always_ff @(posedge clk) begin
      pend_valid_q <= wr_en_i;
    end

    always_ff @(posedge clk) begin
      if (wr_en_i) begin
        pend_addr_q <= wr_addr_i;
        pend_data_q <= wr_data_i;
      end
    end

    // zero extension by assignment, because a cast is flagged as useless when the widths match
    always_comb begin
      pend_addr_full = '0;
      pend_addr_full[ADDR_W-1:0] = pend_addr_q;
    end
    assign pend_row = pend_addr_full[FULL_ADDR_W-1-:ROW_W];
    always_comb begin
      pend_data_wide = '0;
      pend_data_wide[WIDTH-1:0] = pend_data_q;
    end

    always_comb begin
      rd_addr_full = '0;
      rd_addr_full[ADDR_W-1:0] = rd_addr_i;
    end
    assign rd_row = rd_addr_full[FULL_ADDR_W-1-:ROW_W];
    assign rd_bypass = rd_en_i && pend_valid_q && (rd_addr_i == pend_addr_q);

    // tiles
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic write_enable;
      logic read_enable;

      assign write_enable = pend_valid_q && (pend_row == ROW_W'(r));
      assign read_enable  = rd_en_i && !rd_bypass && (rd_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (MACRO == FIRST_REGFILE) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk),
              .wen_in   (write_enable),
              .waddr_in (pend_addr_full[TILE_ADDR_W-1:0]),
              .wdata_in (pend_data_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (read_enable),
              .raddr_in (rd_addr_full[TILE_ADDR_W-1:0]),
              .rdata_out(rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO == FIRST_REGFILE + 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk),
              .wen_in   (write_enable),
              .waddr_in (pend_addr_full[TILE_ADDR_W-1:0]),
              .wdata_in (pend_data_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (read_enable),
              .raddr_in (rd_addr_full[TILE_ADDR_W-1:0]),
              .rdata_out(rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (clk),
              .wen_in   (write_enable),
              .waddr_in (pend_addr_full[TILE_ADDR_W-1:0]),
              .wdata_in (pend_data_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (read_enable),
              .raddr_in (rd_addr_full[TILE_ADDR_W-1:0]),
              .rdata_out(rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    // read select and hold
    always_ff @(posedge clk) begin
      read_q <= rd_en_i && !rd_bypass;
    end

    if (ROWS == 1) begin : g_one_row
      assign rdata_live = rdata_wide[0][WIDTH-1:0];
    end else begin : g_rows
      logic [ROW_W-1:0] read_row_q;

      always_ff @(posedge clk) begin
        if (rd_en_i) begin
          read_row_q <= rd_row;
        end
      end

      assign rdata_live = rdata_wide[read_row_q][WIDTH-1:0];
    end

    always_ff @(posedge clk) begin
      if (rd_bypass) begin
        hold_q <= pend_data_q;
      end else if (read_q) begin
        hold_q <= rdata_live;
      end
    end

    assign rd_data_o = read_q ? rdata_live : hold_q;
  end else begin : g_flop
    logic [WIDTH-1:0] storage[DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk) begin
      if (wr_en_i) begin
        storage[wr_addr_i] <= wr_data_i;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en_i) begin
        rd_data_q <= storage[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;
  end

endmodule
