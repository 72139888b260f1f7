module hoh_pss_peaks
  import hoh_pkg::*;
#(
    parameter  int unsigned ACC_W   = 19,
    localparam int unsigned ROOTS   = 3,
    localparam int unsigned COUNT_W = $clog2(PEAK_LIST_LEN + 1)
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              clear_i,
    input  logic        [     METRIC_W-1:0]                   threshold_i,
    input  logic                                              acc_feed_valid_i,
    input  logic        [ SEARCH_POS_W-1:0]                   acc_feed_position_i,
    input  logic        [      INDEX_W-1:0]                   acc_feed_index_i,
    input  logic        [        ROOTS-1:0][       ACC_W-1:0] acc_feed_value_i,
    input  logic signed [        ROOTS-1:0][SEARCH_HYP_W-1:0] acc_feed_hypothesis_i,
    input  logic                                              acc_feed_end_i,
    output logic                                              peaks_busy_o,
    output logic                                              peaks_valid_o,
    output hoh_peak_t   [PEAK_LIST_LEN-1:0]                   peaks_list_o,
    output logic        [      COUNT_W-1:0]                   peaks_count_o
);

  localparam int unsigned SPAN = 5;
  localparam int unsigned WRAP = SPAN - 1;
  localparam int unsigned FILL_W = 3;
  localparam int unsigned FLUSH_GAP = 96;
  localparam int unsigned GAP_W = 7;
  localparam int unsigned LIST_HELD = PEAK_LIST_LEN + 8;
  localparam int unsigned SIDE_SPAN = 128;
  localparam int unsigned SIDE_SHIFT = 2;
  localparam int unsigned DISTANCE_W = SEARCH_POS_W + 1;
  localparam int unsigned SCALED_W = METRIC_W + SIDE_SHIFT;

  typedef enum logic [1:0] {
    STEP_IDLE,
    STEP_COMPARE,
    STEP_PLACE,
    STEP_REMOVE
  } step_e;

  typedef struct packed {
    logic [SEARCH_POS_W-1:0]            position;
    logic [INDEX_W-1:0]                 index;
    logic [ROOTS-1:0][ACC_W-1:0]        value;
    logic [ROOTS-1:0][SEARCH_HYP_W-1:0] hypothesis;
  } column_t;

  column_t              window_q      [SPAN];
  column_t              saved_q       [WRAP];
  logic    [FILL_W-1:0] fill_q;
  logic    [FILL_W-1:0] saved_count_q;
  logic                 flush_q;
  logic    [FILL_W-1:0] flush_count_q;
  logic    [ GAP_W-1:0] flush_gap_q;
  logic                 emit_q;

  logic                 shift;
  column_t              shift_column;
  logic                 flush_feed;

  assign flush_feed = flush_q && flush_gap_q == '0 && flush_count_q != FILL_W'(WRAP);
  assign shift      = acc_feed_valid_i || flush_feed;

  always_comb begin
    shift_column = saved_q[0];
    for (int i = 0; i < int'(WRAP); i++) begin
      if (flush_count_q == FILL_W'(i)) begin
        shift_column = saved_q[i];
      end
    end
    if (acc_feed_valid_i) begin
      shift_column.position   = acc_feed_position_i;
      shift_column.index      = acc_feed_index_i;
      shift_column.value      = acc_feed_value_i;
      shift_column.hypothesis = acc_feed_hypothesis_i;
    end
  end

  // window of five positions, newest in slot 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < int'(SPAN); i++) begin
        window_q[i] <= '0;
      end
      for (int i = 0; i < int'(WRAP); i++) begin
        saved_q[i] <= '0;
      end
      fill_q        <= '0;
      saved_count_q <= '0;
    end else if (clear_i || emit_q) begin
      fill_q        <= '0;
      saved_count_q <= '0;
    end else if (shift) begin
      window_q[0] <= shift_column;
      for (int i = 1; i < int'(SPAN); i++) begin
        window_q[i] <= window_q[i-1];
      end
      if (fill_q != FILL_W'(SPAN)) begin
        fill_q <= fill_q + 1'b1;
      end
      if (acc_feed_valid_i && saved_count_q != FILL_W'(WRAP)) begin
        saved_q[saved_count_q[1:0]] <= shift_column;
        saved_count_q <= saved_count_q + 1'b1;
      end
    end
  end

  // wrap-around feeds after the last position, spaced for the inserts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q       <= 1'b0;
      flush_count_q <= '0;
      flush_gap_q   <= '0;
      emit_q        <= 1'b0;
    end else if (clear_i) begin
      flush_q       <= 1'b0;
      flush_count_q <= '0;
      flush_gap_q   <= '0;
      emit_q        <= 1'b0;
    end else begin
      emit_q <= 1'b0;
      if (acc_feed_valid_i && acc_feed_end_i) begin
        flush_q       <= 1'b1;
        flush_count_q <= '0;
        flush_gap_q   <= GAP_W'(FLUSH_GAP - 1);
      end else if (flush_q) begin
        if (flush_gap_q != '0) begin
          flush_gap_q <= flush_gap_q - 1'b1;
        end else if (flush_count_q == FILL_W'(WRAP)) begin
          flush_q <= 1'b0;
          emit_q  <= 1'b1;
        end else begin
          flush_count_q <= flush_count_q + 1'b1;
          flush_gap_q   <= GAP_W'(FLUSH_GAP - 1);
        end
      end
    end
  end

  // local maximum at the center slot; earlier neighbours win ties
  logic [ROOTS-1:0] survivor;

  always_comb begin
    for (int r = 0; r < ROOTS; r++) begin
      survivor[r] = (fill_q == FILL_W'(SPAN))
          && (METRIC_W'(window_q[2].value[r]) >= threshold_i)
          && (window_q[2].value[r] > window_q[3].value[r])
          && (window_q[2].value[r] > window_q[4].value[r])
          && (window_q[2].value[r] >= window_q[1].value[r])
          && (window_q[2].value[r] >= window_q[0].value[r]);
    end
  end

  // one candidate at a time over the three roots
  logic                check_q;
  step_e               step_q;
  logic    [      1:0] insert_root_q;
  logic    [ROOTS-1:0] insert_pending_q;
  column_t             insert_column_q;
  logic    [      1:0] next_root;

  always_comb begin
    next_root = '0;
    for (int r = ROOTS - 1; r >= 0; r--) begin
      if (insert_pending_q[r]) begin
        next_root = 2'(r);
      end
    end
  end

  hoh_peak_t candidate;

  always_comb begin
    candidate          = '0;
    candidate.root     = insert_root_q;
    candidate.position = insert_column_q.position;
    candidate.index    = insert_column_q.index;
    for (int r = 0; r < ROOTS; r++) begin
      if (insert_root_q == 2'(r)) begin
        candidate.hypothesis = insert_column_q.hypothesis[r];
        candidate.metric     = METRIC_W'(insert_column_q.value[r]);
      end
    end
  end

  hoh_peak_t [LIST_HELD-1:0]                 list_q;
  logic      [LIST_HELD-1:0]                 list_valid_q;

  // side-peak rule against every entry of the candidate's root
  logic      [LIST_HELD-1:0][DISTANCE_W-1:0] ahead;
  logic      [LIST_HELD-1:0][DISTANCE_W-1:0] behind;
  logic      [LIST_HELD-1:0][DISTANCE_W-1:0] distance;
  logic      [LIST_HELD-1:0]                 near;
  logic      [LIST_HELD-1:0]                 blocks;
  logic      [LIST_HELD-1:0]                 removes;

  always_comb begin
    for (int i = 0; i < LIST_HELD; i++) begin
      ahead[i] = DISTANCE_W'(candidate.position) - DISTANCE_W'(list_q[i].position);
      behind[i] = DISTANCE_W'(list_q[i].position) - DISTANCE_W'(candidate.position);
      distance[i] = ahead[i][DISTANCE_W-1] ? behind[i] : ahead[i];
      near[i] = list_valid_q[i] && list_q[i].root == candidate.root
          && (distance[i] < DISTANCE_W'(SIDE_SPAN)
              || distance[i] > DISTANCE_W'(SEARCH_HALF_FRAME - SIDE_SPAN));
      blocks[i] = near[i]
          && SCALED_W'(list_q[i].metric) > (SCALED_W'(candidate.metric) << SIDE_SHIFT);
      removes[i] = near[i]
          && SCALED_W'(candidate.metric) > (SCALED_W'(list_q[i].metric) << SIDE_SHIFT);
    end
  end

  logic [LIST_HELD-1:0] block_q;
  logic [LIST_HELD-1:0] remove_q;
  logic                 insert;
  logic [LIST_HELD-1:0] greater;
  logic [LIST_HELD-1:0] removed_before;

  assign insert = step_q == STEP_PLACE && block_q == '0;

  always_comb begin
    for (int i = 0; i < LIST_HELD; i++) begin
      greater[i] = !list_valid_q[i] || (candidate.metric > list_q[i].metric);
    end
  end

  for (genvar i = 0; i < LIST_HELD; i++) begin : g_removed_before
    assign removed_before[i] = |remove_q[i:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q          <= 1'b0;
      step_q           <= STEP_IDLE;
      insert_root_q    <= '0;
      insert_pending_q <= '0;
      insert_column_q  <= '0;
      block_q          <= '0;
    end else if (clear_i) begin
      check_q          <= 1'b0;
      step_q           <= STEP_IDLE;
      insert_root_q    <= '0;
      insert_pending_q <= '0;
      block_q          <= '0;
    end else begin
      check_q <= shift;
      if (check_q) begin
        insert_pending_q <= survivor;
        insert_column_q  <= window_q[2];
      end
      unique case (step_q)
        STEP_IDLE: begin
          if (!check_q && insert_pending_q != '0) begin
            insert_root_q <= next_root;
            step_q        <= STEP_COMPARE;
          end
        end
        STEP_COMPARE: begin
          block_q <= blocks;
          for (int r = 0; r < ROOTS; r++) begin
            if (insert_root_q == 2'(r)) begin
              insert_pending_q[r] <= 1'b0;
            end
          end
          step_q <= STEP_PLACE;
        end
        STEP_PLACE: begin
          step_q <= STEP_REMOVE;
        end
        STEP_REMOVE: begin
          if (remove_q == '0) begin
            step_q <= STEP_IDLE;
          end
        end
      endcase
    end
  end

  // sorted list: parallel insert, then one removal a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_q       <= '0;
      list_valid_q <= '0;
      remove_q     <= '0;
    end else if (clear_i || emit_q) begin
      list_valid_q <= '0;
      remove_q     <= '0;
    end else if (step_q == STEP_COMPARE) begin
      remove_q <= removes;
    end else if (step_q == STEP_PLACE) begin
      if (insert) begin
        for (int i = 0; i < LIST_HELD; i++) begin
          if (greater[i]) begin
            if (i == 0 || !greater[i-1]) begin
              list_q[i]       <= candidate;
              list_valid_q[i] <= 1'b1;
              remove_q[i]     <= 1'b0;
            end else begin
              list_q[i]       <= list_q[i-1];
              list_valid_q[i] <= list_valid_q[i-1];
              remove_q[i]     <= remove_q[i-1];
            end
          end
        end
      end else begin
        remove_q <= '0;
      end
    end else if (step_q == STEP_REMOVE && remove_q != '0) begin
      for (int i = 0; i < LIST_HELD - 1; i++) begin
        if (removed_before[i]) begin
          list_q[i]       <= list_q[i+1];
          list_valid_q[i] <= list_valid_q[i+1];
          remove_q[i]     <= remove_q[i+1];
        end
      end
      if (removed_before[LIST_HELD-1]) begin
        list_valid_q[LIST_HELD-1] <= 1'b0;
        remove_q[LIST_HELD-1]     <= 1'b0;
      end
    end
  end

  // hand-over
  logic [COUNT_W-1:0] count;

  always_comb begin
    count = '0;
    for (int i = 0; i < PEAK_LIST_LEN; i++) begin
      count = count + COUNT_W'(list_valid_q[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peaks_valid_o <= 1'b0;
      peaks_list_o  <= '0;
      peaks_count_o <= '0;
    end else begin
      peaks_valid_o <= emit_q && !clear_i;
      if (emit_q) begin
        peaks_count_o <= count;
        for (int i = 0; i < PEAK_LIST_LEN; i++) begin
          peaks_list_o[i] <= list_valid_q[i] ? list_q[i] : '0;
        end
      end
    end
  end

  assign peaks_busy_o = flush_q || emit_q || check_q || insert_pending_q != '0 || step_q != STEP_IDLE;

endmodule
