module hoh_fft_chk
  import hoh_pkg::*;
#(
    parameter int unsigned LATENCY = 1
) (
    input logic         clk,
    input logic         rst_n,
    input logic         fft_in_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input hoh_fft_in_t  fft_in_i,
    input logic         fft_out_valid_o,
    input hoh_fft_out_t fft_out_o,
    // verilator lint_on UNUSEDSIGNAL
    input logic         fft_busy_o
);

  function automatic int unsigned job_beats(hoh_fft_size_e size);
    return fft_size_points(size) / 2;
  endfunction

  // input job framing
  logic        in_job_q;
  int unsigned in_beats_q;
  int unsigned in_expected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_job_q      <= 1'b0;
      in_beats_q    <= 0;
      in_expected_q <= 0;
    end else if (fft_in_valid_i) begin
      in_job_q   <= !fft_in_i.last;
      in_beats_q <= fft_in_i.first ? 1 : in_beats_q + 1;
      if (fft_in_i.first) begin
        in_expected_q <= job_beats(fft_in_i.tag.size);
      end
    end
  end

  a_in_contiguous :
  assert property (@(posedge clk) rst_n && in_job_q |-> fft_in_valid_i);

  a_in_first_outside_job :
  assert property (@(posedge clk) rst_n && fft_in_valid_i |-> fft_in_i.first == !in_job_q);

  a_in_last_count :
  assert property (@(posedge clk) rst_n && fft_in_valid_i && !fft_in_i.first |->
      fft_in_i.last == (in_beats_q + 1 == in_expected_q));

  a_in_first_not_last :
  assert property (@(posedge clk) rst_n && fft_in_valid_i && fft_in_i.first |-> !fft_in_i.last);

  // output job framing
  logic        out_job_q;
  int unsigned out_beats_q;
  int unsigned out_expected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_job_q      <= 1'b0;
      out_beats_q    <= 0;
      out_expected_q <= 0;
    end else if (fft_out_valid_o) begin
      out_job_q   <= !fft_out_o.last;
      out_beats_q <= fft_out_o.first ? 1 : out_beats_q + 1;
      if (fft_out_o.first) begin
        out_expected_q <= job_beats(fft_out_o.tag.size);
      end
    end
  end

  a_out_contiguous :
  assert property (@(posedge clk) rst_n && out_job_q |-> fft_out_valid_o);

  a_out_first_outside_job :
  assert property (@(posedge clk) rst_n && fft_out_valid_o |-> fft_out_o.first == !out_job_q);

  a_out_last_count :
  assert property (@(posedge clk) rst_n && fft_out_valid_o && !fft_out_o.first |->
      fft_out_o.last == (out_beats_q + 1 == out_expected_q));

  a_out_job_constant :
  assert property (@(posedge clk) rst_n && fft_out_valid_o && !fft_out_o.first |->
      fft_out_o.tag == $past(
      fft_out_o.tag
  ) && fft_out_o.exponent == $past(
      fft_out_o.exponent
  ));

  // one latency for every size and direction
  // first and last input beats, delayed by the latency and cleared by the reset
  logic [LATENCY-1:0] first_delay_q;
  logic [LATENCY-1:0] last_delay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_delay_q <= '0;
      last_delay_q  <= '0;
    end else begin
      first_delay_q <= LATENCY'({first_delay_q, fft_in_valid_i && fft_in_i.first});
      last_delay_q  <= LATENCY'({last_delay_q, fft_in_valid_i && fft_in_i.last});
    end
  end

  a_latency_first :
  assert property (@(posedge clk) rst_n && first_delay_q[LATENCY-1] |->
      fft_out_valid_o && fft_out_o.first);

  a_latency_last :
  assert property (@(posedge clk) rst_n && last_delay_q[LATENCY-1] |->
      fft_out_valid_o && fft_out_o.last);

  a_busy_input :
  assert property (@(posedge clk) rst_n |-> fft_busy_o == $past(fft_in_valid_i));

  c_back_to_back :
  cover property (@(posedge clk)
      rst_n && fft_in_valid_i && fft_in_i.last ##1 rst_n && fft_in_valid_i && fft_in_i.first
      && fft_in_i.tag.size != $past(
      fft_in_i.tag.size
  ));

endmodule

bind hoh_fft hoh_fft_chk #(
    .LATENCY(LATENCY)
) u_hoh_fft_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .fft_in_valid_i (fft_in_valid_i),
    .fft_in_i       (fft_in_i),
    .fft_out_valid_o(fft_out_valid_o),
    .fft_out_o      (fft_out_o),
    .fft_busy_o     (fft_busy_o)
);
