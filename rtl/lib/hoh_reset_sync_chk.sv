module hoh_reset_sync_chk (
    input logic clk,
    input logic rst_n_async_i,
    input logic rst_n_o
);

  // assert at once, release after two edges
  a_assert_follows :
  assert property (@(posedge clk) !rst_n_async_i |-> !rst_n_o);

  a_release_late :
  assert property (@(posedge clk) $rose(
      rst_n_o
  ) |-> $past(
      rst_n_async_i, 1
  ) && $past(
      rst_n_async_i, 2
  ));

  a_release_known :
  assert property (@(posedge clk) rst_n_async_i |-> !$isunknown(rst_n_o));

endmodule

bind hoh_reset_sync hoh_reset_sync_chk u_hoh_reset_sync_chk (
    .clk          (clk),
    .rst_n_async_i(rst_n_async_i),
    .rst_n_o      (rst_n_o)
);
