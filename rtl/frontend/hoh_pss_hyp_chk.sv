module hoh_pss_hyp_chk (
    input logic clk,
    input logic rst_n,
    input logic clear_i,
    input logic corr_valid_i,
    input logic run_q,
    input logic hyp_valid_o,
    input logic [1:0] hyp_root_o
);

  // partials are read in place, so a new window may not finish before the last root is loaded
  a_window_after_hypotheses :
  assert property (@(posedge clk) rst_n && !clear_i && corr_valid_i |-> !run_q);

  // roots before the last, delayed ten cycles and dropped by a clear
  logic [9:0] next_root_due_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_root_due_q <= '0;
    end else if (clear_i) begin
      next_root_due_q <= '0;
    end else begin
      next_root_due_q <= {next_root_due_q[8:0], hyp_valid_o && hyp_root_o != 2'd2};
    end
  end

  a_root_order :
  assert property (@(posedge clk) rst_n && !clear_i && next_root_due_q[9] |->
      hyp_valid_o && hyp_root_o == $past(
      hyp_root_o, 10
  ) + 1'b1);

  a_root_range :
  assert property (@(posedge clk) rst_n && hyp_valid_o |-> hyp_root_o != 2'd3);

endmodule

bind hoh_pss_hyp hoh_pss_hyp_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear_i     (clear_i),
    .corr_valid_i(corr_valid_i),
    .run_q       (run_q),
    .hyp_valid_o (hyp_valid_o),
    .hyp_root_o  (hyp_root_o)
);
