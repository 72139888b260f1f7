module hoh_pss_peaks_chk
  import hoh_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    clear_i,
    input logic      [               METRIC_W-1:0] threshold_i,
    input hoh_peak_t [          PEAK_LIST_LEN-1:0] list_q,
    input logic      [          PEAK_LIST_LEN-1:0] list_valid_q,
    input logic                                    insert,
    input logic                                    check_q,
    input logic                                    acc_feed_valid_i,
    input logic                                    flush_q,
    input logic                                    peaks_valid_o,
    input logic      [$clog2(PEAK_LIST_LEN+1)-1:0] peaks_count_o
);

  // sorted, contiguous and above the threshold
  for (genvar i = 0; i + 1 < PEAK_LIST_LEN; i++) begin : g_sorted
    a_contiguous :
    assert property (@(posedge clk) disable iff (!rst_n) list_valid_q[i+1] |-> list_valid_q[i]);

    a_sorted :
    assert property (@(posedge clk) disable iff (!rst_n)
        list_valid_q[i+1] |-> list_q[i].metric >= list_q[i+1].metric);
  end

  for (genvar i = 0; i < PEAK_LIST_LEN; i++) begin : g_entry
    a_above_threshold :
    assert property (@(posedge clk) disable iff (!rst_n || clear_i) list_valid_q[i] && $stable(
        threshold_i
    ) |-> list_q[i].metric >= threshold_i);

    a_hypothesis_range :
    assert property (@(posedge clk) disable iff (!rst_n) list_valid_q[i] |-> $signed(
        list_q[i].hypothesis
    ) >= -4 && $signed(
        list_q[i].hypothesis
    ) <= 4);
  end

  // feeds are spaced so that every insert finishes first
  a_insert_not_checking :
  assert property (@(posedge clk) disable iff (!rst_n) insert |-> !check_q);

  a_feed_not_flushing :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i) acc_feed_valid_i |-> !flush_q);

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) peaks_valid_o |-> peaks_count_o <= ($clog2(
      PEAK_LIST_LEN + 1
  ))'(PEAK_LIST_LEN));

  a_valid_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) peaks_valid_o |=> !peaks_valid_o);

endmodule

bind hoh_pss_peaks hoh_pss_peaks_chk u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .clear_i         (clear_i),
    .threshold_i     (threshold_i),
    .list_q          (list_q),
    .list_valid_q    (list_valid_q),
    .insert          (insert),
    .check_q         (check_q),
    .acc_feed_valid_i(acc_feed_valid_i),
    .flush_q         (flush_q),
    .peaks_valid_o   (peaks_valid_o),
    .peaks_count_o   (peaks_count_o)
);
