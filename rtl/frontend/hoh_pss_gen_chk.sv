module hoh_pss_gen_chk
  import hoh_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        gen_sched_job_valid_o,
    input logic                        gen_sched_job_ready_i,
    input hoh_job_type_e               gen_sched_job_type,
    input logic          [ENTRY_W-1:0] gen_sched_job_entry,
    input logic                        sched_gen_start_i,
    input hoh_job_type_e               sched_gen_job_type,
    input logic          [ENTRY_W-1:0] sched_gen_job_entry,
    input logic                        gen_fft_valid_o,
    input logic                        gen_fft_first,
    input logic                        gen_fft_last,
    input logic                        issue_q,
    input logic          [        5:0] beat_q,
    input logic                        write_valid_q             [2],
    input logic          [        1:0] write_root_q              [2],
    input logic          [        6:0] write_tap_q               [2],
    input logic                        gen_search_replica_ready_o
);

  // job handshake
  a_job_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      gen_sched_job_valid_o && !gen_sched_job_ready_i |=> gen_sched_job_valid_o
      && $stable(
      gen_sched_job_entry
  ) && $stable(
      gen_sched_job_type
  ));

  a_job_replica :
  assert property (@(posedge clk) disable iff (!rst_n)
      gen_sched_job_valid_o |-> gen_sched_job_type == JOB_REPLICA);

  // started jobs and their input beats
  a_start_replica :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_gen_start_i |-> sched_gen_job_type == JOB_REPLICA
      && sched_gen_job_entry < ENTRY_W'(3));

  a_first_beat_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_gen_start_i |-> ##16 gen_fft_valid_o && gen_fft_first);

  a_beats_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      gen_fft_valid_o && gen_fft_first |-> (gen_fft_valid_o && !gen_fft_last) [* 63]
      ##1 gen_fft_valid_o && gen_fft_last);

  // a new job may start only once the previous one has issued its last beat
  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_gen_start_i |=> !sched_gen_start_i [* 63]);

  a_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_gen_start_i |-> ##13 !issue_q || beat_q == 6'd63);

  // both taps of a beat go to different banks
  a_bank_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid_q[0] && write_valid_q[1] && write_root_q[0] == write_root_q[1]
      |-> write_tap_q[0][0] != write_tap_q[1][0]);

  a_ready_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      gen_search_replica_ready_o |=> gen_search_replica_ready_o);

endmodule

bind hoh_pss_gen hoh_pss_gen_chk u_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .gen_sched_job_valid_o     (gen_sched_job_valid_o),
    .gen_sched_job_ready_i     (gen_sched_job_ready_i),
    .gen_sched_job_type        (gen_sched_job_o.job_type),
    .gen_sched_job_entry       (gen_sched_job_o.entry),
    .sched_gen_start_i         (sched_gen_start_i),
    .sched_gen_job_type        (sched_gen_job_i.job_type),
    .sched_gen_job_entry       (sched_gen_job_i.entry),
    .gen_fft_valid_o           (gen_fft_valid_o),
    .gen_fft_first             (gen_fft_in_o.first),
    .gen_fft_last              (gen_fft_in_o.last),
    .issue_q                   (issue_q),
    .beat_q                    (beat_q),
    .write_valid_q             (write_valid_q),
    .write_root_q              (write_root_q),
    .write_tap_q               (write_tap_q),
    .gen_search_replica_ready_o(gen_search_replica_ready_o)
);
