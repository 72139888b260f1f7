package hoh_ram_pkg;

  // the FIFO reads only the flop limit
  // verilator lint_off UNUSEDPARAM

  // arrays up to this size stay in flops
  localparam int unsigned FLOP_MAX_BITS = 4096;

  // macro catalogue, area in 0.01 um2 including the placement halo
  localparam int unsigned MACRO_COUNT = 12;
  localparam int unsigned FIRST_REGFILE = 9;
  localparam int unsigned MACRO_DEPTH[MACRO_COUNT] = '{
      2048,
      256,
      256,
      256,
      128,
      64,
      64,
      64,
      64,
      128,
      64,
      32
  };
  localparam int unsigned MACRO_WIDTH[MACRO_COUNT] = '{
      39,
      32,
      34,
      256,
      64,
      21,
      25,
      28,
      256,
      64,
      64,
      46
  };
  localparam longint unsigned MACRO_AREA[MACRO_COUNT] = '{
      415070,
      56856,
      59478,
      327800,
      53043,
      14455,
      17110,
      18630,
      189230,
      46474,
      39552,
      20966
  };

  // smallest tiling of depth x width among the single-port macros or the register files
  function automatic int unsigned cheapest_macro(bit regfile, int unsigned depth,
                                                 int unsigned width);
    longint unsigned best_area = 0;
    int unsigned best = regfile ? FIRST_REGFILE : 0;
    int unsigned first = best;
    int unsigned last = regfile ? MACRO_COUNT : FIRST_REGFILE;
    for (int unsigned m = first; m < last; m++) begin
      int unsigned rows = (depth + MACRO_DEPTH[m] - 1) / MACRO_DEPTH[m];
      int unsigned cols = (width + MACRO_WIDTH[m] - 1) / MACRO_WIDTH[m];
      longint unsigned area = 64'(rows) * 64'(cols) * MACRO_AREA[m];
      if (m == first || area < best_area) begin
        best_area = area;
        best = m;
      end
    end
    return best;
  endfunction

  // verilator lint_on UNUSEDPARAM

endpackage
