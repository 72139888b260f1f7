module hoh_pss_search
  import hoh_pkg::*;
#(
    parameter int unsigned REPLICA_W = 10,
    localparam int unsigned ROOTS = 3,
    localparam int unsigned TAP_W = 7,
    localparam int unsigned HALF_FRAMES_W = 4,
    localparam int unsigned COUNT_W = $clog2(PEAK_LIST_LEN + 1)
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic                                                   soft_reset_i,
    input  logic                                                   search_enable_i,
    input  hoh_bw_e                                                bw_i,
    input  logic              [HALF_FRAMES_W-1:0]                  half_frames_i,
    input  logic              [     METRIC_W-1:0]                  threshold_i,
    input  logic                                                   gen_search_replica_ready_i,
    input  logic              [ NUM_ANTENNAS-1:0]                  decim_sample_valid_i,
    input  logic              [ NUM_ANTENNAS-1:0][    INDEX_W-1:0] decim_sample_index_i,
    input  hoh_capture_word_t [ NUM_ANTENNAS-1:0]                  decim_sample_word_i,
    output logic                                                   search_replica_rd_en_o,
    output logic              [        TAP_W-1:0]                  search_replica_rd_addr_o,
    input  logic              [        ROOTS-1:0][2*REPLICA_W-1:0] gen_search_replica_i,
    output logic                                                   search_running_o,
    output logic              [HALF_FRAMES_W-1:0]                  search_half_frames_o,
    output logic                                                   search_ctrl_peaks_valid_o,
    output hoh_peak_t         [PEAK_LIST_LEN-1:0]                  search_ctrl_peaks_o,
    output logic              [      COUNT_W-1:0]                  search_ctrl_peak_count_o
);

  localparam int unsigned WINDOW = 128;
  localparam int unsigned HALF_METRIC_W = 16;
  localparam int unsigned ACC_W = HALF_METRIC_W + 3;
  localparam int unsigned INDEX_LOW_W = INDEX_W / 2;
  localparam int unsigned MIN_HALF_FRAMES = 2;
  localparam int unsigned MAX_HALF_FRAMES = 8;

  typedef struct packed {
    logic [SEARCH_POS_W-1:0] position;
    logic                    first;
    logic                    last;
    logic                    cycle_end;
    logic [INDEX_W-1:0]      index;
  } sample_tag_t;

  // run control
  logic                     running_q;
  logic                     clear;
  logic                     sample_valid;
  logic [ SEARCH_POS_W-1:0] position_q;
  logic [HALF_FRAMES_W-1:0] half_frame_q;
  logic [HALF_FRAMES_W-1:0] cycle_half_frames_q;
  logic [HALF_FRAMES_W-1:0] half_frames_clamped;
  logic                     position_end;
  logic                     half_frame_end;

  assign clear = soft_reset_i || !running_q;
  assign sample_valid = running_q && !soft_reset_i && decim_sample_valid_i[0];

  assign half_frames_clamped =
      (half_frames_i < HALF_FRAMES_W'(MIN_HALF_FRAMES)) ? HALF_FRAMES_W'(MIN_HALF_FRAMES)
      : ((half_frames_i > HALF_FRAMES_W'(MAX_HALF_FRAMES)) ? HALF_FRAMES_W'(MAX_HALF_FRAMES)
      : half_frames_i);
  assign position_end = (position_q == SEARCH_POS_W'(SEARCH_HALF_FRAME - 1));
  assign half_frame_end = (half_frame_q == cycle_half_frames_q - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q           <= 1'b0;
      position_q          <= '0;
      half_frame_q        <= '0;
      cycle_half_frames_q <= HALF_FRAMES_W'(MIN_HALF_FRAMES);
    end else if (soft_reset_i || !search_enable_i) begin
      running_q <= 1'b0;
    end else if (!running_q) begin
      running_q           <= gen_search_replica_ready_i;
      position_q          <= '0;
      half_frame_q        <= '0;
      cycle_half_frames_q <= half_frames_clamped;
    end else if (sample_valid) begin
      position_q <= position_end ? '0 : position_q + 1'b1;
      if (position_end) begin
        half_frame_q <= half_frame_end ? '0 : half_frame_q + 1'b1;
        if (half_frame_end) begin
          cycle_half_frames_q <= half_frames_clamped;
        end
      end
    end
  end

  assign search_running_o = running_q;
  assign search_half_frames_o = running_q ? half_frame_q : '0;

  // window start index, subtracted in two halves
  sample_tag_t                 arrival_tag_q;
  logic                        index_pending_q;
  logic        [INDEX_LOW_W:0] index_low_q;
  logic        [  INDEX_W-1:0] window_span;

  // native samples per search sample times the window length less one
  assign window_span = {(INDEX_W - 32)'(0), (bw_fft_points(bw_i) >> 7) * (WINDOW - 1)};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_tag_q   <= '0;
      index_pending_q <= 1'b0;
      index_low_q     <= '0;
    end else if (sample_valid) begin
      arrival_tag_q.position <= position_q;
      arrival_tag_q.first <= (half_frame_q == '0);
      arrival_tag_q.last <= half_frame_end;
      arrival_tag_q.cycle_end <= half_frame_end && position_end;
      arrival_tag_q.index <= decim_sample_index_i[0];
      index_pending_q <= 1'b1;
      index_low_q <= {1'b0, decim_sample_index_i[0][INDEX_LOW_W-1:0]}
          - {1'b0, window_span[INDEX_LOW_W-1:0]};
    end else if (index_pending_q) begin
      index_pending_q <= 1'b0;
      arrival_tag_q.index <= {
        arrival_tag_q.index[INDEX_W-1:INDEX_LOW_W] - window_span[INDEX_W-1:INDEX_LOW_W]
            - (INDEX_W - INDEX_LOW_W)'(index_low_q[INDEX_LOW_W]),
        index_low_q[INDEX_LOW_W-1:0]
      };
    end
  end

  // correlator
  localparam int unsigned PARTIAL_W = 32;
  localparam int unsigned ENERGY_W = 40;
  localparam int unsigned SEGMENTS = 4;

  logic                                                                           corr_busy;
  logic                                                                           corr_valid;
  logic                                                                           corr_window_valid;
  logic        [ENERGY_W-1:0]                                                     corr_energy;
  logic signed [   ROOTS-1:0][SEGMENTS-1:0][NUM_ANTENNAS-1:0][1:0][PARTIAL_W-1:0] corr_partial;

  hoh_pss_corr #(
      .REPLICA_W(REPLICA_W)
  ) u_corr (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .clear_i               (clear),
      .search_sample_valid_i (sample_valid),
      .search_sample_word_i  (decim_sample_word_i),
      .corr_replica_rd_en_o  (search_replica_rd_en_o),
      .corr_replica_rd_addr_o(search_replica_rd_addr_o),
      .gen_replica_i         (gen_search_replica_i),
      .corr_busy_o           (corr_busy),
      .corr_valid_o          (corr_valid),
      .corr_window_valid_o   (corr_window_valid),
      .corr_energy_o         (corr_energy),
      .corr_partial_o        (corr_partial)
  );

  sample_tag_t hyp_tag_q;
  logic        hyp_window_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hyp_tag_q          <= '0;
      hyp_window_valid_q <= 1'b0;
    end else if (corr_valid) begin
      hyp_tag_q          <= arrival_tag_q;
      hyp_window_valid_q <= corr_window_valid;
    end
  end

  // hypotheses and normalization
  logic                            hyp_busy;
  logic                            hyp_valid;
  logic        [              1:0] hyp_root;
  logic        [HALF_METRIC_W-1:0] hyp_metric;
  logic signed [ SEARCH_HYP_W-1:0] hyp_hypothesis;

  // every bandwidth but 1.4 MHz reaches the searcher through the band stage
  logic                            search_band;

  assign search_band = (bw_i != BW_1M4);

  hoh_pss_hyp u_hyp (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear_i         (clear),
      .search_band_i   (search_band),
      .corr_valid_i    (corr_valid),
      .corr_energy_i   (corr_energy),
      .corr_partial_i  (corr_partial),
      .hyp_busy_o      (hyp_busy),
      .hyp_valid_o     (hyp_valid),
      .hyp_root_o      (hyp_root),
      .hyp_metric_o    (hyp_metric),
      .hyp_hypothesis_o(hyp_hypothesis)
  );

  // gather the three roots
  logic        [ROOTS-1:0][HALF_METRIC_W-1:0] gather_metric_q;
  logic        [ROOTS-1:0][ SEARCH_HYP_W-1:0] gather_hypothesis_q;
  logic                                       read_q;
  sample_tag_t                                acc_tag_q;
  logic                                       acc_window_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_metric_q     <= '0;
      gather_hypothesis_q <= '0;
      read_q              <= 1'b0;
      acc_tag_q           <= '0;
      acc_window_valid_q  <= 1'b0;
    end else begin
      read_q <= hyp_valid && hyp_root == 2'(ROOTS - 1) && !clear;
      if (hyp_valid) begin
        for (int r = 0; r < ROOTS; r++) begin
          if (hyp_root == 2'(r)) begin
            gather_metric_q[r]     <= hyp_metric;
            gather_hypothesis_q[r] <= hyp_hypothesis;
          end
        end
        if (hyp_root == 2'(ROOTS - 1)) begin
          acc_tag_q          <= hyp_tag_q;
          acc_window_valid_q <= hyp_window_valid_q;
        end
      end
    end
  end

  // accumulation read-modify-write
  logic                              old_valid_q;
  logic                              update_valid_q;
  logic                              write_q;
  logic [      ROOTS-1:0][ACC_W-1:0] old_q;
  logic [      ROOTS-1:0][ACC_W-1:0] new_q;
  logic [ROOTS*ACC_W-1:0]            ram_rdata;
  logic                              ram_en;
  logic                              ram_we;

  assign ram_en = read_q || write_q;
  assign ram_we = write_q;

  hoh_ram_sp #(
      .DEPTH(SEARCH_HALF_FRAME),
      .WIDTH(ROOTS * ACC_W)
  ) u_accumulation (
      .clk    (clk),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (acc_tag_q.position),
      .wdata_i(new_q),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      old_valid_q    <= 1'b0;
      update_valid_q <= 1'b0;
      write_q        <= 1'b0;
      old_q          <= '0;
      new_q          <= '0;
    end else begin
      old_valid_q    <= read_q && !clear;
      update_valid_q <= old_valid_q && !clear;
      write_q        <= update_valid_q && !clear;
      if (old_valid_q) begin
        old_q <= ram_rdata;
      end
      if (update_valid_q) begin
        for (int r = 0; r < ROOTS; r++) begin
          if (acc_tag_q.first) begin
            new_q[r] <= acc_window_valid_q ? ACC_W'(gather_metric_q[r]) : '0;
          end else begin
            new_q[r] <= acc_window_valid_q ? old_q[r] + ACC_W'(gather_metric_q[r]) : old_q[r];
          end
        end
      end
    end
  end

  // peak list on the last pass
  logic peaks_busy;

  hoh_pss_peaks #(
      .ACC_W(ACC_W)
  ) u_peaks (
      .clk                  (clk),
      .rst_n                (rst_n),
      .clear_i              (clear),
      .threshold_i          (threshold_i),
      .acc_feed_valid_i     (write_q && acc_tag_q.last && !clear),
      .acc_feed_position_i  (acc_tag_q.position),
      .acc_feed_index_i     (acc_tag_q.index),
      .acc_feed_value_i     (new_q),
      .acc_feed_hypothesis_i(gather_hypothesis_q),
      .acc_feed_end_i       (acc_tag_q.cycle_end),
      .peaks_busy_o         (peaks_busy),
      .peaks_valid_o        (search_ctrl_peaks_valid_o),
      .peaks_list_o         (search_ctrl_peaks_o),
      .peaks_count_o        (search_ctrl_peak_count_o)
  );

  // both antennas of a carrier share the tick
  logic unused_inputs;
  assign unused_inputs = ^{decim_sample_valid_i[1], decim_sample_index_i[1], corr_busy, hyp_busy, peaks_busy};

endmodule
