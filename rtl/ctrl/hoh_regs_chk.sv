// a checker reads only the parts of the bound module's buses that its properties need
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module hoh_regs_chk
  import hoh_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = NUM_CARRIERS_MAX
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   s_axil_awvalid,
    input logic                   s_axil_awready,
    input logic                   s_axil_wvalid,
    input logic                   s_axil_wready,
    input logic                   s_axil_bvalid,
    input logic                   s_axil_bready,
    input logic [            1:0] s_axil_bresp,
    input logic                   s_axil_arvalid,
    input logic                   s_axil_arready,
    input logic                   s_axil_rvalid,
    input logic                   s_axil_rready,
    input logic [AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [            1:0] s_axil_rresp,
    input logic                   do_write,
    input logic                   do_read,
    input logic                   aw_valid_q,
    input logic                   w_valid_q,
    input logic                   b_valid_q,
    input logic [AXIL_ADDR_W-1:0] aw_addr_q,
    input logic [AXIL_ADDR_W-1:0] ar_addr_q,
    input logic                   write_sel_q,
    input logic [AXIL_ADDR_W-1:0] acc_addr_q,
    input logic                   acc_error,
    input logic [AXIL_DATA_W-1:0] acc_rdata,
    input logic                   in_sss,
    input logic                   in_sign,
    input logic                   in_pilot,
    input logic                   table_ok
);

  // nothing is accepted in reset
  ready_low_in_reset_a :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  // responses hold until taken
  b_hold_a :
  assert property (@(posedge clk) rst_n && s_axil_bvalid && !s_axil_bready |=>
      !rst_n || (s_axil_bvalid && $stable(
      s_axil_bresp
  )));

  r_hold_a :
  assert property (@(posedge clk) rst_n && s_axil_rvalid && !s_axil_rready |=>
      !rst_n || (s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  )));

  // one response per request, one request of each kind in flight
  logic [1:0] writes_q;
  logic [1:0] reads_q;
  logic aw_taken_q;
  logic w_taken_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_q <= '0;
      reads_q <= '0;
      aw_taken_q <= 1'b0;
      w_taken_q <= 1'b0;
    end else begin
      logic aw;
      logic w;
      logic pair;
      aw = aw_taken_q || (s_axil_awvalid && s_axil_awready);
      w = w_taken_q || (s_axil_wvalid && s_axil_wready);
      pair = aw && w;
      aw_taken_q <= aw && !pair;
      w_taken_q <= w && !pair;
      writes_q <= writes_q + 2'(pair) - 2'(s_axil_bvalid && s_axil_bready);
      reads_q <= reads_q + 2'(s_axil_arvalid && s_axil_arready) -
          2'(s_axil_rvalid && s_axil_rready);
    end
  end

  write_in_flight_a :
  assert property (@(posedge clk) rst_n |-> writes_q <= 2'd2);

  write_response_once_a :
  assert property (@(posedge clk) rst_n && s_axil_bvalid |-> writes_q != 2'd0);

  read_in_flight_a :
  assert property (@(posedge clk) rst_n |-> reads_q <= 2'd2);

  read_response_once_a :
  assert property (@(posedge clk) rst_n && s_axil_rvalid |-> reads_q != 2'd0);

  // the registered choice of the next access matches the channels
  write_choice_a :
  assert property (@(posedge clk) rst_n |-> write_sel_q == (aw_valid_q && w_valid_q && !b_valid_q));

  access_address_a :
  assert property (@(posedge clk) rst_n |->
      acc_addr_q[AXIL_ADDR_W-1:2] == (write_sel_q ? aw_addr_q[AXIL_ADDR_W-1:2]
                                                  : ar_addr_q[AXIL_ADDR_W-1:2]));

  one_access_a :
  assert property (@(posedge clk) rst_n |-> !(do_write && do_read));

  // the read data needs no gating by the error
  read_error_data_a :
  assert property (@(posedge clk) rst_n && do_read && acc_error |-> acc_rdata == '0);

  // a read goes to a table exactly when it has no error in a table region
  read_table_a :
  assert property (@(posedge clk) rst_n && do_read |->
      table_ok == (!acc_error && (in_sss || in_sign || in_pilot)));

endmodule

bind hoh_regs hoh_regs_chk #(.NUM_CARRIERS(NUM_CARRIERS)) u_chk (.*);
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
