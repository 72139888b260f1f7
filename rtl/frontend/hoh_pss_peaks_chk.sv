module hoh_pss_peaks_chk
  import hoh_pkg::*;
#(
    parameter int unsigned LIST_HELD  = PEAK_LIST_LEN,
    parameter int unsigned SIDE_SPAN  = 128,
    parameter int unsigned SIDE_SHIFT = 2
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    clear_i,
    input logic      [               METRIC_W-1:0] threshold_i,
    input hoh_peak_t [              LIST_HELD-1:0] list_q,
    input logic      [              LIST_HELD-1:0] list_valid_q,
    input logic                                    insert,
    input logic                                    check_q,
    input logic                                    shift,
    input logic                                    busy,
    input logic                                    emit_q,
    input logic                                    acc_feed_valid_i,
    input logic                                    flush_q,
    input logic                                    peaks_valid_o,
    input logic      [$clog2(PEAK_LIST_LEN+1)-1:0] peaks_count_o
);

  // sorted, contiguous and above the threshold
  for (genvar i = 0; i + 1 < LIST_HELD; i++) begin : g_sorted
    a_contiguous :
    assert property (@(posedge clk) rst_n && list_valid_q[i+1] |-> list_valid_q[i]);

    a_sorted :
    assert property (@(posedge clk) rst_n && list_valid_q[i+1] |->
        list_q[i].metric >= list_q[i+1].metric);
  end

  for (genvar i = 0; i < LIST_HELD; i++) begin : g_entry
    a_above_threshold :
    assert property (@(posedge clk) rst_n && !clear_i && list_valid_q[i] && $stable(
        threshold_i
    ) |-> list_q[i].metric >= threshold_i);

    a_hypothesis_range :
    assert property (@(posedge clk) rst_n && list_valid_q[i] |-> $signed(
        list_q[i].hypothesis
    ) >= -4 && $signed(
        list_q[i].hypothesis
    ) <= 4);
  end

  // no entry of a settled list hides another of its root
  function automatic logic hides(
      logic [1:0] stronger_root, logic [SEARCH_POS_W-1:0] stronger_position,
      logic [METRIC_W-1:0] stronger_metric, logic [1:0] weaker_root,
      logic [SEARCH_POS_W-1:0] weaker_position, logic [METRIC_W-1:0] weaker_metric);
    int distance;
    distance = int'(stronger_position) - int'(weaker_position);
    if (distance < 0) distance = -distance;
    if (SEARCH_HALF_FRAME - distance < distance) distance = SEARCH_HALF_FRAME - distance;
    return stronger_root == weaker_root && distance < int'(SIDE_SPAN)
        && longint'(stronger_metric) > (longint'(weaker_metric) << SIDE_SHIFT);
  endfunction

  logic side_peak_left;

  always_comb begin
    side_peak_left = 1'b0;
    for (int i = 0; i < int'(LIST_HELD); i++) begin
      for (int j = 0; j < int'(LIST_HELD); j++) begin
        if (i != j && list_valid_q[i] && list_valid_q[j] && hides(
                list_q[i].root,
                list_q[i].position,
                list_q[i].metric,
                list_q[j].root,
                list_q[j].position,
                list_q[j].metric
            )) begin
          side_peak_left = 1'b1;
        end
      end
    end
  end

  a_side_peaks_removed :
  assert property (@(posedge clk) rst_n && !busy |-> !side_peak_left);

  // feeds and the hand-over are spaced so that every candidate is settled first
  a_feed_settled :
  assert property (@(posedge clk) rst_n && !clear_i && shift |-> !busy);

  a_emit_settled :
  assert property (@(posedge clk) rst_n && !clear_i && emit_q |-> !busy);

  a_insert_not_checking :
  assert property (@(posedge clk) rst_n && insert |-> !check_q);

  a_feed_not_flushing :
  assert property (@(posedge clk) rst_n && !clear_i && acc_feed_valid_i |-> !flush_q);

  a_count :
  assert property (@(posedge clk) rst_n && peaks_valid_o |-> peaks_count_o <= ($clog2(
      PEAK_LIST_LEN + 1
  ))'(PEAK_LIST_LEN));

  a_valid_pulse :
  assert property (@(posedge clk) rst_n && peaks_valid_o |=> !rst_n || !peaks_valid_o);

endmodule

bind hoh_pss_peaks hoh_pss_peaks_chk #(
    .LIST_HELD (LIST_HELD),
    .SIDE_SPAN (SIDE_SPAN),
    .SIDE_SHIFT(SIDE_SHIFT)
) u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .clear_i         (clear_i),
    .threshold_i     (threshold_i),
    .list_q          (list_q),
    .list_valid_q    (list_valid_q),
    .insert          (insert),
    .check_q         (check_q),
    .shift           (shift),
    .busy            (check_q || insert_pending_q != '0 || step_q != STEP_IDLE),
    .emit_q          (emit_q),
    .acc_feed_valid_i(acc_feed_valid_i),
    .flush_q         (flush_q),
    .peaks_valid_o   (peaks_valid_o),
    .peaks_count_o   (peaks_count_o)
);
