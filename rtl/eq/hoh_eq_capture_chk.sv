// verilator lint_off UNUSEDSIGNAL
module hoh_eq_capture_chk
  import hoh_eq_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       clear,
    input logic       new_symbol,
    input logic       new_discard,
    input logic       beat_dropped,
    input logic       free_buffer_found,
    input logic       free_pbuf_found,
    input logic       beat_reference,
    input logic       power_db_valid,
    input logic       pilots_complete,
    input logic       flush_active_q,
    input logic       final_valid_q,
    input logic [3:0] queue_count_q,
    input logic [2:0] held_count_q,
    input logic       job_valid_o,
    input logic       job_ready_i,
    input logic [NUM_BUFS-1:0] alloc_q,
    input logic       reader_active_i,
    input logic [BUF_W-1:0] reader_buffer
);

  // six buffers and three pilot stores suffice at the specified symbol rate
  a_buffer_free :
  assert property (@(posedge clk) rst_n && !clear && new_symbol && !beat_dropped |->
      free_buffer_found);

  a_pilot_store_free :
  assert property (@(posedge clk) rst_n && !clear && new_symbol && !beat_dropped &&
      beat_reference |->
      free_pbuf_found);

  // queue and held list within their sizes
  a_queue_bound :
  assert property (@(posedge clk) rst_n |-> queue_count_q <= 4'd8);

  a_held_bound :
  assert property (@(posedge clk) rst_n |-> held_count_q <= 3'd3);

  // a reference symbol never completes while a flush is still issuing jobs
  a_no_event_in_flush :
  assert property (@(posedge clk) rst_n && !clear && flush_active_q |-> !power_db_valid);

  // The pilot power reads the order of both sums three cycles after the last pilot, so no second
  // completion may come before then.
  a_complete_spaced :
  assert property (@(posedge clk) rst_n && pilots_complete |=> !pilots_complete [* 3]);

  a_job_pop_valid :
  assert property (@(posedge clk) rst_n && job_ready_i && queue_count_q == '0 |-> !job_valid_o);

  // a symbol buffer stays allocated while the reader reads it
  a_read_buffer_held :
  assert property (@(posedge clk) rst_n && reader_active_i |-> alloc_q[reader_buffer]);

endmodule
// verilator lint_on UNUSEDSIGNAL

bind hoh_eq_capture hoh_eq_capture_chk u_hoh_eq_capture_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .clear            (clear),
    .new_symbol       (new_symbol),
    .new_discard      (new_discard),
    .beat_dropped     (beat_dropped),
    .free_buffer_found(free_buffer_found),
    .free_pbuf_found  (free_pbuf_found),
    .beat_reference   (beat_reference),
    .power_db_valid   (power_db_valid),
    .pilots_complete  (ls_hit && ls_done_next == 2'b11 && ref_q.ls_done != 2'b11),
    .flush_active_q   (flush_active_q),
    .final_valid_q    (final_valid_q),
    .queue_count_q    (queue_count_q),
    .held_count_q     (held_count_q),
    .job_valid_o      (job_valid_o),
    .job_ready_i      (job_ready_i),
    .alloc_q          (alloc_q),
    .reader_active_i  (reader_active_i),
    .reader_buffer    (reader_job_i.buffer)
);
