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
  assert property (@(posedge clk) rst_n && gen_sched_job_valid_o && !gen_sched_job_ready_i |=>
      !rst_n || (gen_sched_job_valid_o && $stable(
      gen_sched_job_entry
  ) && $stable(
      gen_sched_job_type
  )));

  a_job_replica :
  assert property (@(posedge clk) rst_n && gen_sched_job_valid_o |->
      gen_sched_job_type == JOB_REPLICA);

  // started jobs and their input beats
  a_start_replica :
  assert property (@(posedge clk) rst_n && sched_gen_start_i |->
      sched_gen_job_type == JOB_REPLICA && sched_gen_job_entry < ENTRY_W'(3));

  // Starts are delayed and beats counted in registers that the reset clears, in place of
  // sequences under a disable clause, which cost the simulator far more. A count of 64 or more
  // means that no start or first beat lies within the last 64 cycles.
  logic [15:0] start_delay_q;
  logic [ 6:0] since_start_q;
  logic [ 6:0] since_first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_delay_q <= '0;
      since_start_q <= 7'd64;
      since_first_q <= 7'd64;
    end else begin
      start_delay_q <= {start_delay_q[14:0], sched_gen_start_i};
      if (sched_gen_start_i) begin
        since_start_q <= 7'd1;
      end else if (since_start_q < 7'd64) begin
        since_start_q <= since_start_q + 7'd1;
      end
      if (gen_fft_valid_o && gen_fft_first) begin
        since_first_q <= 7'd1;
      end else if (since_first_q < 7'd64) begin
        since_first_q <= since_first_q + 7'd1;
      end
    end
  end

  a_first_beat_latency :
  assert property (@(posedge clk) rst_n && start_delay_q[15] |-> gen_fft_valid_o && gen_fft_first);

  // 64 beats from the first to the last, and no new first beat inside the block
  a_first_not_last :
  assert property (@(posedge clk) rst_n && gen_fft_valid_o && gen_fft_first |-> !gen_fft_last);

  a_beats_contiguous :
  assert property (@(posedge clk) rst_n && since_first_q < 7'd64 |->
      gen_fft_valid_o && !gen_fft_first && (gen_fft_last == (since_first_q == 7'd63)));

  // a new job may start only once the previous one has issued its last beat
  a_start_spacing :
  assert property (@(posedge clk) rst_n && sched_gen_start_i |-> since_start_q == 7'd64);

  a_no_overlap :
  assert property (@(posedge clk) rst_n && start_delay_q[12] |-> !issue_q || beat_q == 6'd63);

  // both taps of a beat go to different banks
  a_bank_split :
  assert property (@(posedge clk) rst_n && write_valid_q[0] && write_valid_q[1] &&
      write_root_q[0] == write_root_q[1] |->
      write_tap_q[0][0] != write_tap_q[1][0]);

  a_ready_holds :
  assert property (@(posedge clk) rst_n && gen_search_replica_ready_o |=>
      !rst_n || gen_search_replica_ready_o);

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
