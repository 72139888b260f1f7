module tb_hoh_pss_search;
  import hoh_pkg::*;

  localparam int unsigned REPLICA_W = 10;
  localparam int unsigned ROOTS = 3;
  localparam int unsigned WINDOW = 128;
  localparam int unsigned SAMPLE_PERIOD = 176;
  localparam real METRIC_REL_TOL = 0.012;
  localparam real METRIC_ABS_TOL = 8.0;
  localparam real HYPOTHESIS_MARGIN = 0.03;
  localparam logic [INDEX_W-1:0] INDEX_BASE = 48'h0123_4567_0000;
  localparam int unsigned MAX_ENTRIES = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic soft_reset = 1'b0;
  logic enable = 1'b0;
  logic [3:0] half_frames;
  hoh_bw_e bw = BW_1M4;
  logic [METRIC_W-1:0] threshold;
  logic replica_ready = 1'b0;
  logic [NUM_ANTENNAS-1:0] sample_valid = '0;
  logic [NUM_ANTENNAS-1:0][INDEX_W-1:0] sample_index = '0;
  hoh_capture_word_t [NUM_ANTENNAS-1:0] sample_word = '0;
  logic rd_en;
  logic [6:0] rd_addr;
  logic [ROOTS-1:0][2*REPLICA_W-1:0] replica_data = '0;
  logic running;
  logic [3:0] half_frames_done;
  logic peaks_valid;
  hoh_peak_t [PEAK_LIST_LEN-1:0] peaks;
  logic [$clog2(PEAK_LIST_LEN+1)-1:0] peak_count;

  always #1 clk = ~clk;

  hoh_pss_search #(
      .REPLICA_W(REPLICA_W)
  ) dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .soft_reset_i              (soft_reset),
      .search_enable_i           (enable),
      .bw_i                      (bw),
      .half_frames_i             (half_frames),
      .threshold_i               (threshold),
      .gen_search_replica_ready_i(replica_ready),
      .decim_sample_valid_i      (sample_valid),
      .decim_sample_index_i      (sample_index),
      .decim_sample_word_i       (sample_word),
      .search_replica_rd_en_o    (rd_en),
      .search_replica_rd_addr_o  (rd_addr),
      .gen_search_replica_i      (replica_data),
      .search_running_o          (running),
      .search_half_frames_o      (half_frames_done),
      .search_ctrl_peaks_valid_o (peaks_valid),
      .search_ctrl_peaks_o       (peaks),
      .search_ctrl_peak_count_o  (peak_count)
  );

  string prefix;
  int config_half_frames;
  int config_threshold;
  int config_bw;
  longint index_step = 1;
  int sample_count;
  int cycle_count;
  int replica_re[ROOTS][WINDOW];
  int replica_im[ROOTS][WINDOW];
  int input_invalid[];
  int input_re[2][];
  int input_im[2][];
  int metric_valid[];
  real metric_best[ROOTS][];
  int metric_hypothesis[ROOTS][];
  real metric_second[ROOTS][];
  int list_count[];
  int list_root[][MAX_ENTRIES];
  int list_position[][MAX_ENTRIES];
  int list_hypothesis[][MAX_ENTRIES];
  real list_metric[][MAX_ENTRIES];
  longint list_index[][MAX_ENTRIES];
  int list_required[][MAX_ENTRIES];
  int errors = 0;
  int cycle = 0;
  int watchdog_limit = 1000;
  int metrics_checked = 0;
  int hypotheses_checked = 0;
  int lists_seen = 0;
  real worst_metric_error = 0.0;

  function automatic real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  task automatic fail(string message);
    $error("%s", message);
    errors++;
  endtask

  task automatic load_vectors();
    int fd;
    int a;
    int b;
    if (!$value$plusargs("prefix=%s", prefix)) $fatal(1, "no +prefix");
    fd = $fopen({prefix, "_config.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s_config.txt", prefix);
    if ($fscanf(
            fd,
            "%d %d %d %d %d",
            config_half_frames,
            config_threshold,
            sample_count,
            cycle_count,
            config_bw
        ) != 5)
      $fatal(1, "bad config");
    $fclose(fd);
    fd = $fopen({prefix, "_replica.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open replica file");
    for (int r = 0; r < ROOTS; r++) begin
      for (int t = 0; t < WINDOW; t++) begin
        if ($fscanf(fd, "%d %d", replica_re[r][t], replica_im[r][t]) != 2)
          $fatal(1, "short replica file");
      end
    end
    $fclose(fd);
    input_invalid = new[sample_count];
    metric_valid  = new[sample_count];
    for (int antenna = 0; antenna < 2; antenna++) begin
      input_re[antenna] = new[sample_count];
      input_im[antenna] = new[sample_count];
    end
    for (int r = 0; r < ROOTS; r++) begin
      metric_best[r] = new[sample_count];
      metric_hypothesis[r] = new[sample_count];
      metric_second[r] = new[sample_count];
    end
    fd = $fopen({prefix, "_input.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open input file");
    for (int n = 0; n < sample_count; n++) begin
      if ($fscanf(
              fd,
              "%d %d %d %d %d %d",
              input_invalid[n],
              input_re[0][n],
              input_im[0][n],
              a,
              input_re[1][n],
              input_im[1][n]
          ) != 6)
        $fatal(1, "short input file");
    end
    $fclose(fd);
    fd = $fopen({prefix, "_metric.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open metric file");
    for (int n = 0; n < sample_count; n++) begin
      if ($fscanf(fd, "%d", metric_valid[n]) != 1) $fatal(1, "short metric file");
      for (int r = 0; r < ROOTS; r++) begin
        if ($fscanf(
                fd, "%f %d %f", metric_best[r][n], metric_hypothesis[r][n], metric_second[r][n]
            ) != 3)
          $fatal(1, "short metric file");
      end
    end
    $fclose(fd);
    list_count = new[cycle_count];
    list_root = new[cycle_count];
    list_position = new[cycle_count];
    list_hypothesis = new[cycle_count];
    list_metric = new[cycle_count];
    list_index = new[cycle_count];
    list_required = new[cycle_count];
    fd = $fopen({prefix, "_peaks.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open peaks file");
    for (int c = 0; c < cycle_count; c++) begin
      if ($fscanf(fd, "%d", list_count[c]) != 1 || list_count[c] > int'(MAX_ENTRIES))
        $fatal(1, "bad peaks file");
      for (int e = 0; e < list_count[c]; e++) begin
        if ($fscanf(
                fd,
                "%d %d %d %f %d %d",
                list_root[c][e],
                list_position[c][e],
                list_hypothesis[c][e],
                list_metric[c][e],
                list_index[c][e],
                list_required[c][e]
            ) != 6)
          $fatal(1, "short peaks file");
      end
    end
    $fclose(fd);
    b = 0;
    half_frames = 4'(config_half_frames);
    threshold = METRIC_W'(config_threshold);
    bw = hoh_bw_e'(config_bw);
    index_step = longint'(bw_fft_points(bw) >> 7);
    watchdog_limit = (2 * sample_count + 8) * int'(SAMPLE_PERIOD) + 4000;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // replica port, one cycle read latency
  always @(posedge clk) begin
    if (rd_en) begin
      for (int r = 0; r < ROOTS; r++) begin
        replica_data[r] <= {REPLICA_W'(replica_im[r][rd_addr]), REPLICA_W'(replica_re[r][rd_addr])};
      end
    end
  end

  // per-half-frame metric of each valid window against the model
  always @(posedge clk) begin
    if (rst_n && dut.hyp_valid && dut.hyp_window_valid_q) begin
      longint n;
      int r;
      real model;
      real got;
      real limit;
      n = (longint'(dut.hyp_tag_q.index) - longint'(INDEX_BASE)) / index_step + longint'(WINDOW - 1);
      r = int'(dut.hyp_root);
      if (n < 0 || n >= longint'(sample_count) || metric_valid[n] == 0) begin
        fail($sformatf("window ending at %0d counted valid", n));
      end else begin
        model = metric_best[r][n] > 65535.0 ? 65535.0 : metric_best[r][n];
        got   = real'(dut.hyp_metric);
        limit = METRIC_REL_TOL * model + METRIC_ABS_TOL;
        if (magnitude(got - model) > limit) begin
          fail($sformatf("sample %0d root %0d: metric %0.0f, model %0.1f", n, r, got, model));
        end
        if (magnitude(got - model) / (model + 1.0) > worst_metric_error) begin
          worst_metric_error = magnitude(got - model) / (model + 1.0);
        end
        metrics_checked++;
        if (metric_best[r][n] - metric_second[r][n] > HYPOTHESIS_MARGIN * metric_best[r][n] + 2.0 * METRIC_ABS_TOL) begin
          if (int'(dut.hyp_hypothesis) != metric_hypothesis[r][n]) begin
            fail($sformatf(
                 "sample %0d root %0d: hypothesis %0d, model %0d",
                 n,
                 r,
                 int'(dut.hyp_hypothesis),
                 metric_hypothesis[r][n]
                 ));
          end
          hypotheses_checked++;
        end
      end
    end
    if (rst_n && dut.hyp_valid && !dut.hyp_window_valid_q) begin
      longint n;
      n = (longint'(dut.hyp_tag_q.index) - longint'(INDEX_BASE)) / index_step + longint'(WINDOW - 1);
      if (n >= 0 && n < longint'(sample_count) && metric_valid[n] != 0) begin
        fail($sformatf("window ending at %0d counted invalid", n));
      end
    end
  end

  // fixed latencies from the sample that completes a window
  localparam int WRITE_LATENCY = 182;
  localparam int LIST_LATENCY = 664;

  int arrival_cycle[longint];
  int last_arrival = 0;

  always @(posedge clk) begin
    if (sample_valid[0] && running) begin
      arrival_cycle[longint'(sample_index[0])] = cycle;
      // the last sample of a search cycle
      if ((longint'(sample_index[0] - INDEX_BASE) / index_step + 1) % (9600 * longint'(config_half_frames)) == 0) begin
        last_arrival = cycle;
      end
    end
    if (rst_n && dut.write_q) begin
      longint key;
      key = longint'(dut.acc_tag_q.index) + longint'(WINDOW - 1) * index_step;
      if (!arrival_cycle.exists(key) || cycle - arrival_cycle[key] != WRITE_LATENCY) begin
        fail($sformatf(
             "accumulation write %0d cycles after the sample, expected %0d",
             arrival_cycle.exists(
                 key
             ) ? cycle - arrival_cycle[key] : -1,
             WRITE_LATENCY
             ));
      end
    end
    if (rst_n && peaks_valid && cycle - last_arrival != LIST_LATENCY) begin
      fail($sformatf(
           "peak list %0d cycles after the last sample, expected %0d",
           cycle - last_arrival,
           LIST_LATENCY
           ));
    end
  end

  // peak lists against the model
  always @(posedge clk) begin
    if (rst_n && peaks_valid) begin
      int c;
      int required;
      bit matched  [MAX_ENTRIES];
      c = lists_seen;
      if (c >= cycle_count) begin
        fail("more peak lists than search cycles");
      end else begin
        required = 0;
        for (int e = 0; e < list_count[c]; e++) begin
          matched[e] = 1'b0;
          required += list_required[c][e];
        end
        if (int'(peak_count) < required || int'(peak_count) > list_count[c]) begin
          fail($sformatf(
               "cycle %0d: %0d peaks, model %0d required of %0d",
               c,
               peak_count,
               required,
               list_count[c]
               ));
        end
        for (int i = 1; i < int'(peak_count); i++) begin
          if (peaks[i].metric > peaks[i-1].metric) begin
            fail($sformatf(
                 "cycle %0d: peak %0d metric %0d above peak %0d metric %0d",
                 c,
                 i,
                 peaks[i].metric,
                 i - 1,
                 peaks[i-1].metric
                 ));
          end
        end
        for (int i = 0; i < int'(peak_count); i++) begin
          int found;
          found = -1;
          for (int e = 0; e < list_count[c]; e++) begin
            if (!matched[e] && int'(peaks[i].root) == list_root[c][e]
                && int'(peaks[i].position) == list_position[c][e]) begin
              found = e;
            end
          end
          if (found < 0) begin
            fail($sformatf(
                 "cycle %0d: unexpected peak root %0d position %0d metric %0d",
                 c,
                 peaks[i].root,
                 peaks[i].position,
                 peaks[i].metric
                 ));
            continue;
          end
          matched[found] = 1'b1;
          if (magnitude(
                  real'(peaks[i].metric) - list_metric[c][found]
              ) > METRIC_REL_TOL * list_metric[c][found] +
                  real'(config_half_frames) * METRIC_ABS_TOL) begin
            fail($sformatf(
                 "cycle %0d peak %0d: metric %0d, model %0.1f",
                 c,
                 i,
                 peaks[i].metric,
                 list_metric[c][found]
                 ));
          end
          if ((longint'(peaks[i].index) - longint'(INDEX_BASE)) / index_step != list_index[c][found]) begin
            fail($sformatf(
                 "cycle %0d peak %0d: index offset %0d, model %0d",
                 c,
                 i,
                 (longint'(peaks[i].index) - longint'(INDEX_BASE)) / index_step,
                 list_index[c][found]
                 ));
          end
          begin
            longint n;
            int r;
            n = list_index[c][found] + longint'(WINDOW - 1);
            r = list_root[c][found];
            if (metric_best[r][n] - metric_second[r][n]
                > HYPOTHESIS_MARGIN * metric_best[r][n] + 2.0 * METRIC_ABS_TOL) begin
              if (int'($signed(peaks[i].hypothesis)) != list_hypothesis[c][found]) begin
                fail($sformatf(
                     "cycle %0d peak %0d: hypothesis %0d, model %0d",
                     c,
                     i,
                     int'($signed(
                         peaks[i].hypothesis
                     )),
                     list_hypothesis[c][found]
                     ));
              end
            end
          end
        end
        for (int e = 0; e < list_count[c]; e++) begin
          if (list_required[c][e] != 0 && !matched[e]) begin
            fail($sformatf(
                 "cycle %0d: missing peak root %0d position %0d",
                 c,
                 list_root[c][e],
                 list_position[c][e]
                 ));
          end
        end
        $display("cycle %0d: %0d peaks listed", c, peak_count);
        for (int i = 0; i < int'(peak_count); i++) begin
          $display("  root %0d position %0d hypothesis %0d metric %0d", peaks[i].root,
                   peaks[i].position, int'($signed(peaks[i].hypothesis)), peaks[i].metric);
        end
      end
      lists_seen++;
    end
  end

  // half-frames done, counted from the samples taken since the search started
  longint samples_taken = 0;
  int half_frame_checks = 0;
  int later_half_frame_checks = 0;

  always @(posedge clk) begin
    if (!running || soft_reset) begin
      samples_taken = 0;
      if (rst_n && !running && half_frames_done !== 4'd0)
        fail($sformatf("half-frame count %0d while the search is stopped", half_frames_done));
    end else if (sample_valid[0]) begin
      int expected;
      expected = int'((samples_taken / 9600) % longint'(config_half_frames));
      if (half_frames_done !== 4'(expected))
        fail($sformatf(
             "half-frame count %0d after %0d samples, expected %0d",
             half_frames_done,
             samples_taken,
             expected
             ));
      half_frame_checks++;
      if (expected != 0) later_half_frame_checks++;
      samples_taken++;
    end
  end

  int pre_samples = 0;

  task automatic feed(int count);
    for (int n = 0; n < count; n++) begin
      for (int antenna = 0; antenna < 2; antenna++) begin
        sample_valid[antenna] <= 1'b1;
        sample_index[antenna] <= INDEX_BASE + INDEX_W'(longint'(n) * index_step);
        sample_word[antenna].invalid <= (input_invalid[n] != 0);
        sample_word[antenna].value.re <= SAMPLE_W'(input_re[antenna][n]);
        sample_word[antenna].value.im <= SAMPLE_W'(input_im[antenna][n]);
      end
      @(posedge clk);
      sample_valid <= '0;
      repeat (SAMPLE_PERIOD - 1) @(posedge clk);
    end
  endtask

  initial begin
    load_vectors();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (10) @(posedge clk);
    enable <= 1'b1;
    repeat (20) @(posedge clk);
    if (running) fail("search running before the replicas are ready");
    replica_ready <= 1'b1;
    wait (running);
    @(posedge clk);
    if ($value$plusargs("pre_samples=%d", pre_samples)) begin
      // a partial run, then a soft reset somewhere inside a sample period
      feed(pre_samples);
      repeat ($urandom_range(1, SAMPLE_PERIOD - 1)) @(posedge clk);
      soft_reset <= 1'b1;
      repeat ($urandom_range(1, 4)) @(posedge clk);
      soft_reset <= 1'b0;
      @(posedge clk);
      if (peaks_valid || lists_seen != 0) fail("peak list from the interrupted cycle");
      wait (running);
      @(posedge clk);
    end
    feed(sample_count);
    repeat (600) @(posedge clk);
    if (lists_seen != cycle_count)
      fail($sformatf("%0d peak lists, expected %0d", lists_seen, cycle_count));
    if (later_half_frame_checks == 0)
      fail(
          $sformatf(
          "half-frame count never checked past the first half-frame (%0d checks)", half_frame_checks
          ));
    $display("%0d metrics checked, %0d hypotheses checked, worst relative metric error %f",
             metrics_checked, hypotheses_checked, worst_metric_error);
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
