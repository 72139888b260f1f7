// a checker reads only the parts of the bound module's buses that its properties need
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module hoh_window_reader_chk
  import hoh_pkg::*;
  import hoh_sched_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 4
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic                                                   start_valid_i,
    input hoh_job_t                                               start_job_i,
    input logic                                                   next_valid_q,
    input logic        [NUM_STREAMS-1:0][1:0]                     capture_rd_en_o,
    input logic        [NUM_STREAMS-1:0][1:0][CAPTURE_ADDR_W-1:0] capture_rd_addr_o,
    input logic                                                   fft_in_valid_o,
    input hoh_fft_in_t                                            fft_in_o
);

  // first beat exactly FFT_SRC_LATENCY after the start, then no gap until last
  logic [FFT_SRC_LATENCY-1:0] fft_start_q;
  logic in_job_q;
  logic [SPAN_W-1:0] beats_q;
  logic [SPAN_W-1:0] expected_q;
  hoh_fft_size_e size_q[FFT_SRC_LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_start_q <= '0;
      in_job_q <= 1'b0;
      beats_q <= '0;
      expected_q <= '0;
      for (int stage = 0; stage < FFT_SRC_LATENCY; stage++) size_q[stage] <= FFT_128;
    end else begin
      fft_start_q <= {
        fft_start_q[FFT_SRC_LATENCY-2:0], start_valid_i && start_job_i.job_type != JOB_CP
      };
      size_q[0] <= start_job_i.size;
      for (int stage = 1; stage < FFT_SRC_LATENCY; stage++) size_q[stage] <= size_q[stage-1];
      if (fft_in_valid_o && fft_in_o.first) begin
        in_job_q <= !fft_in_o.last;
        beats_q <= SPAN_W'(1);
        expected_q <= size_points(size_q[FFT_SRC_LATENCY-1]) >> 1;
      end else if (fft_in_valid_o) begin
        beats_q <= beats_q + 1'b1;
        if (fft_in_o.last) in_job_q <= 1'b0;
      end
    end
  end

  first_on_time_a :
  assert property (@(posedge clk) rst_n && fft_start_q[FFT_SRC_LATENCY-1] |->
      fft_in_valid_o && fft_in_o.first);

  first_only_on_time_a :
  assert property (@(posedge clk) rst_n && fft_in_valid_o && fft_in_o.first |->
      fft_start_q[FFT_SRC_LATENCY-1]);

  contiguous_a :
  assert property (@(posedge clk) rst_n && in_job_q |-> fft_in_valid_o);

  beat_count_a :
  assert property (@(posedge clk) rst_n && in_job_q && fft_in_valid_o && fft_in_o.last |->
      beats_q + 1'b1 == expected_q);

  one_pending_start_a :
  assert property (@(posedge clk) rst_n && start_valid_i |-> !next_valid_q);

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_stream
    distinct_banks_a :
    assert property (@(posedge clk) rst_n && capture_rd_en_o[stream] == 2'b11 |->
        capture_rd_addr_o[stream][0][1:0] != capture_rd_addr_o[stream][1][1:0]);
  end

endmodule

bind hoh_window_reader hoh_window_reader_chk #(.NUM_STREAMS(NUM_STREAMS)) u_chk (.*);
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
