// the checker reads only the framing fields of the pairs
// verilator lint_off UNUSEDSIGNAL
module hoh_cp_corr_chk
  import hoh_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  cp_pair_valid_i,
    input hoh_cp_pair_t                          cp_pair_i,
    input logic                                  complete,
    input logic         [              3:0]      complete_count,
    input logic         [       SLOT_W-1:0]      complete_target,
    input logic         [     SYMBOL_W-1:0]      complete_symbol,
    input logic                                  cp_result_valid_o,
    input logic                                  result_dropped,
    input logic         [CP_HYPOTHESES-1:0][1:0] bank_read,
    input logic         [CP_HYPOTHESES-1:0][1:0] bank_write
);

  localparam int unsigned RESULT_WITHIN = 256;

  // pair stream
  logic in_job_q;
  int unsigned pairs_q;
  hoh_tag_t first_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_job_q <= 1'b0;
      pairs_q <= 0;
      first_tag_q <= '0;
    end else if (cp_pair_valid_i) begin
      in_job_q <= !cp_pair_i.last;
      pairs_q  <= cp_pair_i.first ? 1 : pairs_q + 1;
      if (cp_pair_i.first) first_tag_q <= cp_pair_i.tag;
    end
  end

  a_pair_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(cp_pair_valid_i));

  a_pair_job_type :
  assert property (@(posedge clk) rst_n && cp_pair_valid_i |-> cp_pair_i.tag.job_type == JOB_CP);

  a_pair_first_opens :
  assert property (@(posedge clk) rst_n && cp_pair_valid_i |-> cp_pair_i.first == !in_job_q);

  a_pair_same_job :
  assert property (@(posedge clk) rst_n && cp_pair_valid_i && !cp_pair_i.first |->
      cp_pair_i.tag.carrier == first_tag_q.carrier && cp_pair_i.tag.entry == first_tag_q.entry &&
      cp_pair_i.tag.gen == first_tag_q.gen &&
      cp_pair_i.tag.start_index == first_tag_q.start_index &&
      cp_pair_i.tag.size == first_tag_q.size);

  a_pair_count :
  assert property (@(posedge clk) rst_n && cp_pair_valid_i && cp_pair_i.last |->
      (cp_pair_i.first ? 1 : pairs_q + 1) == fft_size_points(
      cp_pair_i.tag.size
  ) * 3 / 2);

  // one result per average, at the last job placed, with no more symbols than the job's K
  a_complete_count :
  assert property (@(posedge clk) rst_n && complete |->
      32'(complete_count) < ((complete_target == 0) ? 1 : 32'(complete_target)));
  a_complete_last_job :
  assert property (@(posedge clk) rst_n && complete |->
      32'(complete_symbol) + 1 >= ((complete_target == 0) ? 1 : 32'(complete_target)));

  int unsigned owed_q;
  int unsigned age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= 0;
      age_q  <= 0;
    end else begin
      owed_q <= owed_q + 32'(complete) - 32'(cp_result_valid_o) - 32'(result_dropped);
      age_q  <= (owed_q == 0) ? 0 : age_q + 1;
    end
  end

  a_result_owed :
  assert property (@(posedge clk) rst_n && (cp_result_valid_o || result_dropped) |-> owed_q == 1);

  a_one_owed :
  assert property (@(posedge clk) rst_n |-> owed_q <= 1);

  a_result_in_time :
  assert property (@(posedge clk) rst_n |-> age_q < RESULT_WITHIN);

  // a job never reads the bank it writes, and jobs do not meet on one bank
  for (genvar prefix = 0; prefix < CP_HYPOTHESES; prefix++) begin : g_prefix
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      a_bank_one_access :
      assert property (@(posedge clk) rst_n |->
          !(bank_read[prefix][bank] && bank_write[prefix][bank]));
    end
  end

endmodule
// verilator lint_on UNUSEDSIGNAL

bind hoh_cp_corr hoh_cp_corr_chk u_hoh_cp_corr_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cp_pair_valid_i  (cp_pair_valid_i),
    .cp_pair_i        (cp_pair_i),
    .complete         (complete),
    .complete_count   (context_q[job_context_q].count),
    .complete_target  (pair_q.tag.slot),
    .complete_symbol  (pair_q.tag.symbol),
    .cp_result_valid_o(cp_result_valid_o),
    .result_dropped   (count_stale_result),
    .bank_read        (bank_read),
    .bank_write       (bank_write)
);
