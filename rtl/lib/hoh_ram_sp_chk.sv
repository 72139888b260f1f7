module hoh_ram_sp_chk #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32
) (
    input logic                     clk,
    input logic                     en_i,
    input logic                     we_i,
    input logic [$clog2(DEPTH)-1:0] addr_i,
    input logic [        WIDTH-1:0] wdata_i,
    input logic [        WIDTH-1:0] rdata_o
);

  // control known
  a_enable_known :
  assert property (@(posedge clk) !$isunknown(en_i));

  a_access_known :
  assert property (@(posedge clk) en_i |-> !$isunknown({we_i, addr_i}));

  a_write_data_known :
  assert property (@(posedge clk) en_i && we_i |-> !$isunknown(wdata_i));

  // address range
  a_address_in_range :
  assert property (@(posedge clk) en_i |-> 32'(addr_i) < DEPTH);

  // read after write
  c_read_after_write :
  cover property (@(posedge clk) en_i && we_i ##1 en_i && !we_i && $stable(addr_i));

  // verilator lint_off UNUSEDSIGNAL
  logic [WIDTH-1:0] unused_rdata;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_rdata = rdata_o;

endmodule

bind hoh_ram_sp hoh_ram_sp_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_hoh_ram_sp_chk (
    .clk    (clk),
    .en_i   (en_i),
    .we_i   (we_i),
    .addr_i (addr_i),
    .wdata_i(wdata_i),
    .rdata_o(rdata_o)
);
