module hoh_ram_sp
  import hoh_ram_pkg::*;
#(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

  localparam bit USE_MACRO = DEPTH * WIDTH > FLOP_MAX_BITS;
  localparam int unsigned MACRO = cheapest_macro(1'b0, DEPTH, WIDTH);
  localparam int unsigned TILE_DEPTH = MACRO_DEPTH[MACRO];
  localparam int unsigned TILE_WIDTH = MACRO_WIDTH[MACRO];
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;

  if (USE_MACRO) begin : g_macro
    localparam int unsigned FULL_ADDR_W = ROW_W + TILE_ADDR_W;
    localparam int unsigned WIDE_W = COLS * TILE_WIDTH;

    logic [FULL_ADDR_W-1:0] addr_full;
    logic [      ROW_W-1:0] row;
    logic [     WIDE_W-1:0] wdata_wide;
    // verilator lint_off UNUSEDSIGNAL
    logic [     WIDE_W-1:0] rdata_wide [ROWS];
    // verilator lint_on UNUSEDSIGNAL
    logic [      WIDTH-1:0] rdata_live;
    logic                   read_q;
    logic [      WIDTH-1:0] hold_q;

    // zero extension by assignment, because a cast is flagged as useless when the widths match
    always_comb begin
      addr_full = '0;
      addr_full[$clog2(DEPTH)-1:0] = addr_i;
    end
    assign row = addr_full[FULL_ADDR_W-1-:ROW_W];
    always_comb begin
      wdata_wide = '0;
      wdata_wide[WIDTH-1:0] = wdata_i;
    end

    // tiles
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_enable;

      assign row_enable = en_i && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (MACRO == 0) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we_i),
              .addr_in(addr_full[TILE_ADDR_W-1:0]),
              .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO == 1) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we_i),
              .addr_in(addr_full[TILE_ADDR_W-1:0]),
              .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO == 2) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we_i),
              .addr_in(addr_full[TILE_ADDR_W-1:0]),
              .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO == 3) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we_i),
              .addr_in(addr_full[TILE_ADDR_W-1:0]),
              .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO == 4) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we_i),
              .addr_in(addr_full[TILE_ADDR_W-1:0]),
              .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO == 5) begin : g_64x21
          fakeram7_64x21 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we_i),
              .addr_in(addr_full[TILE_ADDR_W-1:0]),
              .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO == 6) begin : g_64x25
          fakeram7_64x25 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we_i),
              .addr_in(addr_full[TILE_ADDR_W-1:0]),
              .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO == 7) begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we_i),
              .addr_in(addr_full[TILE_ADDR_W-1:0]),
              .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we_i),
              .addr_in(addr_full[TILE_ADDR_W-1:0]),
              .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    // read select and hold
    always_ff @(posedge clk) begin
      read_q <= en_i && !we_i;
    end

    if (ROWS == 1) begin : g_one_row
      assign rdata_live = rdata_wide[0][WIDTH-1:0];
    end else begin : g_rows
      logic [ROW_W-1:0] read_row_q;

      always_ff @(posedge clk) begin
        if (en_i && !we_i) begin
          read_row_q <= row;
        end
      end

      assign rdata_live = rdata_wide[read_row_q][WIDTH-1:0];
    end

    // the macro output is not kept after the read cycle, so a copy holds it until the next read
    always_ff @(posedge clk) begin
      if (read_q) begin
        hold_q <= rdata_live;
      end
    end

    assign rdata_o = read_q ? rdata_live : hold_q;
  end else begin : g_flop
    logic [WIDTH-1:0] storage [DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (en_i && we_i) begin
        storage[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk) begin
      if (en_i && !we_i) begin
        rdata_q <= storage[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

endmodule
