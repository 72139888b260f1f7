module hoh_ram_1r1w_chk #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64
) (
    input logic                     clk,
    input logic                     wr_en_i,
    input logic [$clog2(DEPTH)-1:0] wr_addr_i,
    input logic [        WIDTH-1:0] wr_data_i,
    input logic                     rd_en_i,
    input logic [$clog2(DEPTH)-1:0] rd_addr_i,
    input logic [        WIDTH-1:0] rd_data_o
);

  // control known
  a_enables_known :
  assert property (@(posedge clk) !$isunknown({wr_en_i, rd_en_i}));

  a_write_known :
  assert property (@(posedge clk) wr_en_i |-> !$isunknown({wr_addr_i, wr_data_i}));

  a_read_known :
  assert property (@(posedge clk) rd_en_i |-> !$isunknown(rd_addr_i));

  // address range
  a_write_in_range :
  assert property (@(posedge clk) wr_en_i |-> 32'(wr_addr_i) < DEPTH);

  a_read_in_range :
  assert property (@(posedge clk) rd_en_i |-> 32'(rd_addr_i) < DEPTH);

  // A read and a write of one address in one cycle are legal and return the old word. The
  // macro form serves such reads from its write buffer, so the case must be exercised.
  c_same_address :
  cover property (@(posedge clk) wr_en_i && rd_en_i && wr_addr_i == rd_addr_i);

  c_read_just_written :
  cover property (@(posedge clk) wr_en_i ##1 rd_en_i && rd_addr_i == $past(wr_addr_i));

  // verilator lint_off UNUSEDSIGNAL
  logic [WIDTH-1:0] unused_rdata;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_rdata = rd_data_o;

endmodule

bind hoh_ram_1r1w hoh_ram_1r1w_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_hoh_ram_1r1w_chk (
    .clk      (clk),
    .wr_en_i  (wr_en_i),
    .wr_addr_i(wr_addr_i),
    .wr_data_i(wr_data_i),
    .rd_en_i  (rd_en_i),
    .rd_addr_i(rd_addr_i),
    .rd_data_o(rd_data_o)
);
