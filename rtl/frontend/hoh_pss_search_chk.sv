module hoh_pss_search_chk
  import hoh_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 clear,
    input logic                                 running_q,
    input logic                                 gen_search_replica_ready_i,
    input logic [NUM_ANTENNAS-1:0]              decim_sample_valid_i,
    input logic [NUM_ANTENNAS-1:0][INDEX_W-1:0] decim_sample_index_i,
    input logic                                 read_q,
    input logic                                 write_q,
    input logic [SEARCH_POS_W-1:0]              position,
    input logic                                 first
);

  // both antennas of a carrier arrive together with one index
  a_antennas_together :
  assert property (@(posedge clk) rst_n |-> decim_sample_valid_i[0] == decim_sample_valid_i[1]);

  a_antennas_index :
  assert property (@(posedge clk) rst_n && decim_sample_valid_i[0] |->
      decim_sample_index_i[0] == decim_sample_index_i[1]);

  a_run_needs_replicas :
  assert property (@(posedge clk) rst_n && running_q |-> gen_search_replica_ready_i);

  // accumulation ram: one port, read three cycles ahead of the write at the same position
  a_single_port :
  assert property (@(posedge clk) rst_n |-> !(read_q && write_q));

  a_write_after_read :
  assert property (@(posedge clk) rst_n && !clear && write_q |-> $past(
      read_q, 3
  ) && $past(
      position, 3
  ) == position);

  // one write per position and half-frame: writes walk the positions in order
  logic [SEARCH_POS_W-1:0] last_position_q;
  logic                    seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_position_q <= '0;
      seen_q          <= 1'b0;
    end else if (clear) begin
      seen_q <= 1'b0;
    end else if (write_q) begin
      last_position_q <= position;
      seen_q          <= 1'b1;
    end
  end

  a_write_order :
  assert property (@(posedge clk) rst_n && !clear && write_q && seen_q |->
      position == ((last_position_q == SEARCH_POS_W'(SEARCH_HALF_FRAME - 1))
                   ? '0 : last_position_q + 1'b1));

  a_first_write_zero :
  assert property (@(posedge clk) rst_n && !clear && write_q && !seen_q |-> position == '0 &&
      first);

endmodule

bind hoh_pss_search hoh_pss_search_chk u_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .clear                     (clear),
    .running_q                 (running_q),
    .gen_search_replica_ready_i(gen_search_replica_ready_i),
    .decim_sample_valid_i      (decim_sample_valid_i),
    .decim_sample_index_i      (decim_sample_index_i),
    .read_q                    (read_q),
    .write_q                   (write_q),
    .position                  (acc_tag_q.position),
    .first                     (acc_tag_q.first)
);
