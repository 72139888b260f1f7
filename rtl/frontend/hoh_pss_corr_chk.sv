module hoh_pss_corr_chk (
    input logic clk,
    input logic rst_n,
    input logic clear_i,
    input logic search_sample_valid_i,
    input logic sweep_q
);

  // a sample may not arrive while the previous window is still being read
  a_sample_after_sweep :
  assert property (@(posedge clk) rst_n && !clear_i && search_sample_valid_i |-> !sweep_q);

endmodule

bind hoh_pss_corr hoh_pss_corr_chk u_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .clear_i              (clear_i),
    .search_sample_valid_i(search_sample_valid_i),
    .sweep_q              (sweep_q)
);
