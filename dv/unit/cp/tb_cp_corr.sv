module tb_cp_corr;
  import hoh_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned NUM_ENTRIES = NUM_CARRIERS_MAX * ENTRIES_PER_CARRIER_MAX;
  localparam int RESIDUAL_TOLERANCE = 128;
  // The design's metric is within a few accumulator units of the exact one, which is far less than
  // the step of 128, so the code can only fall on either side of one step boundary.
  localparam int METRIC_TOLERANCE = 1;

  logic clk = 1'b0;
  logic rst_n;

  initial rst_n = 1'b0;

  always #5 clk = !clk;

  logic pair_valid;
  hoh_cp_pair_t pair;
  hoh_bw_e [NUM_CARRIERS_MAX-1:0] cfg_bw;
  logic [15:0] cfg_rho;
  logic [15:0] cfg_prefix_bias;
  logic [NUM_ENTRIES-1:0][GEN_W-1:0] entry_gen;
  logic result_valid;
  hoh_cp_result_t result;
  logic [15:0] invalid_count;
  logic [15:0] drop_count;
  logic [15:0] stale_count;

  hoh_cp_corr u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cp_pair_valid_i   (pair_valid),
      .cp_pair_i         (pair),
      .cfg_bw_i          (cfg_bw),
      .cfg_rho_i         (cfg_rho),
      .cfg_prefix_bias_i (cfg_prefix_bias),
      .entry_gen_i       (entry_gen),
      .cp_result_valid_o (result_valid),
      .cp_result_o       (result),
      .cp_invalid_count_o(invalid_count),
      .cp_drop_count_o   (drop_count),
      .cp_stale_count_o  (stale_count)
  );

  string vectors;
  int errors = 0;
  int results_checked = 0;
  bit in_reset = 1'b0;
  hoh_cp_result_t results[$];
  longint cycle = 0;
  longint last_pair_cycle = 0;
  int latency = -1;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string message);
    errors++;
    $error("%s", message);
    if (errors > 20) $fatal(1, "TEST FAILED: too many errors");
  endtask

  function automatic hoh_fft_size_e size_of(hoh_bw_e bw);
    return bw_fft_size(bw);
  endfunction

  // pairs
  initial begin : drive_pairs
    int fd;
    int code;
    int items;
    bit after_reset;
    after_reset = 1'b0;
    pair_valid = 1'b0;
    pair = '0;
    cfg_bw = '{default: BW_20M};
    cfg_rho = '0;
    cfg_prefix_bias = '0;
    entry_gen = '0;
    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "TEST FAILED: no +vectors");
    fd = $fopen({vectors, ".in"}, "r");
    if (fd == 0) $fatal(1, "TEST FAILED: cannot open %s.in", vectors);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    forever begin
      items = $fscanf(fd, "%d", code);
      if (items != 1) $fatal(1, "TEST FAILED: unreadable stimulus");
      if (code == 0) break;
      if (code == 4) begin
        int rho, bias, bw0, bw1, symbols0, symbols1;
        pair_valid <= 1'b0;
        items = $fscanf(fd, "%d %d %d %d %d %d", rho, bias, bw0, bw1, symbols0, symbols1);
        if (items != 6) $fatal(1, "TEST FAILED: unreadable configuration");
        cfg_rho <= 16'(rho);
        cfg_prefix_bias <= 16'(bias);
        cfg_bw[0] <= hoh_bw_e'(bw0);
        cfg_bw[1] <= hoh_bw_e'(bw1);
        @(posedge clk);
      end else if (code == 5) begin
        int index, gen;
        pair_valid <= 1'b0;
        items = $fscanf(fd, "%d %d", index, gen);
        if (items != 2) $fatal(1, "TEST FAILED: unreadable generation");
        entry_gen[index] <= GEN_W'(gen);
        @(posedge clk);
      end else if (code == 1) begin
        int carrier, entry, gen, invalid_at, gap, reset_at, pairs, symbol, symbols;
        longint   start;
        hoh_tag_t tag;
        items = $fscanf(fd, "%d %d %d %d %d %d %d %d %d", carrier, entry, gen, invalid_at, start, gap,
                        reset_at, symbol, symbols);
        if (items != 9) $fatal(1, "TEST FAILED: unreadable job");
        tag = '0;
        tag.job_type = JOB_CP;
        tag.carrier = CARRIER_W'(carrier);
        tag.entry = ENTRY_W'(entry);
        tag.gen = GEN_W'(gen);
        tag.start_index = INDEX_W'(start);
        tag.symbol = SYMBOL_W'(symbol);
        tag.slot = SLOT_W'(symbols);
        tag.size = size_of(cfg_bw[carrier]);
        pairs = fft_size_points(tag.size) * 3 / 2;
        for (int i = 0; i < pairs; i++) begin
          int er, ei, lr, li;
          items = $fscanf(fd, "%d %d %d %d %d", code, er, ei, lr, li);
          if (items != 5 || code != 2) $fatal(1, "TEST FAILED: unreadable pair");
          if (i == reset_at) begin
            pair_valid <= 1'b0;
            rst_n <= 1'b0;
            in_reset = 1'b1;
            repeat (3) @(posedge clk);
            rst_n <= 1'b1;
            in_reset = 1'b0;
            for (int rest = i + 1; rest < pairs; rest++) begin
              items = $fscanf(fd, "%d %d %d %d %d", code, er, ei, lr, li);
            end
            after_reset = 1'b1;
            break;
          end
          if (invalid_at >= 0 && i >= invalid_at) tag.invalid = 1'b1;
          pair_valid <= 1'b1;
          pair.first <= i == 0;
          pair.last  <= i == pairs - 1;
          pair.tag   <= tag;
          pair.early <= '{re: SAMPLE_W'(er), im: SAMPLE_W'(ei)};
          pair.late  <= '{re: SAMPLE_W'(lr), im: SAMPLE_W'(li)};
          if (i == pairs - 1) last_pair_cycle = cycle;
          @(posedge clk);
          // one pair per cycle, one every two cycles as the reader gives them, or random gaps
          if (gap == 1 || (gap == 2 && $urandom_range(0, 3) == 0)) begin
            pair_valid <= 1'b0;
            @(posedge clk);
          end
        end
        // the next job follows at once after a reset or with gap 0, else after one idle cycle
        if (!after_reset && gap != 0) begin
          pair_valid <= 1'b0;
          @(posedge clk);
        end
        after_reset = 1'b0;
      end else begin
        $fatal(1, "TEST FAILED: unknown stimulus code %0d", code);
      end
    end
    pair_valid <= 1'b0;
  end

  // the result follows the last pair of the completing job by a fixed count of cycles
  always @(posedge clk) begin
    if (rst_n && result_valid) begin
      longint measured;
      measured = cycle - last_pair_cycle - 1;
      if (latency < 0) latency = int'(measured);
      else if (int'(measured) != latency)
        fail($sformatf("latency %0d, was %0d", measured, latency));
      results.push_back(result);
    end
    if (!rst_n && result_valid) fail("result during reset");
  end

  // expected results
  initial begin : check_results
    int fd;
    int truth_fd;
    int code;
    int items;
    wait (vectors.len() > 0);
    fd = $fopen({vectors, ".exp"}, "r");
    truth_fd = $fopen({vectors, ".truth"}, "r");
    if (fd == 0 || truth_fd == 0) $fatal(1, "TEST FAILED: cannot open %s.exp or .truth", vectors);
    forever begin
      items = $fscanf(fd, "%d", code);
      if (items != 1) $fatal(1, "TEST FAILED: unreadable expected file");
      if (code == 0) break;
      if (code == 9) begin
        int invalid, drops, stale;
        items = $fscanf(fd, "%d %d %d", invalid, drops, stale);
        if (results.size() != 0) fail("result beyond the expected ones");
        if (invalid_count != 16'(invalid) || drop_count != 16'(drops) || stale_count != 16'(stale))
          fail($sformatf(
               "counts invalid %0d drop %0d stale %0d, expected %0d %0d %0d",
               invalid_count,
               drop_count,
               stale_count,
               invalid,
               drops,
               stale
               ));
      end else if (code == 3) begin
        int carrier, entry, gen;
        hoh_cp_result_t got;
        items = $fscanf(fd, "%d %d %d", carrier, entry, gen);
        if (items != 3) $fatal(1, "TEST FAILED: unreadable expected result");
        wait (results.size() > 0);
        got = results.pop_front();
        if (got.carrier != CARRIER_W'(carrier) || got.entry != ENTRY_W'(entry) ||
            got.gen != GEN_W'(gen) || got.valid)
          fail($sformatf(
               "result %0d for carrier %0d entry %0d gen %0d valid %0d, expected no usable result",
               results_checked,
               got.carrier,
               got.entry,
               got.gen,
               got.valid
               ));
        $display("cp result %0d: no usable result, as expected", results_checked);
        results_checked++;
      end else begin
        int carrier, entry, gen, extended, certain, accepted;
        hoh_cp_result_t got;
        bit matched;
        bit metric_matched;
        int expected_metric;
        int snr, hypothesis, check_prefix, points, tdd, half;
        longint true_timing, frame_code;
        real true_offset, residual, frame_error;
        longint timing_error;
        hoh_cp_hyp_e chosen;
        matched = 1'b0;
        metric_matched = 1'b0;
        expected_metric = -1;
        frame_error = 0.0;
        items = $fscanf(fd, "%d %d %d %d %d %d", carrier, entry, gen, extended, certain, accepted);
        if (items != 6) $fatal(1, "TEST FAILED: unreadable expected result");
        items = $fscanf(truth_fd, "%d %d %d %d %f %d %d %d %d", snr, hypothesis, check_prefix,
                        true_timing, true_offset, points, tdd, half, frame_code);
        if (items != 9) $fatal(1, "TEST FAILED: unreadable truth");
        wait (results.size() > 0);
        got = results.pop_front();
        if (got.carrier != CARRIER_W'(carrier) || got.entry != ENTRY_W'(entry) ||
            got.gen != GEN_W'(gen) || !got.valid)
          fail($sformatf(
               "result %0d for carrier %0d entry %0d gen %0d",
               results_checked,
               got.carrier,
               got.entry,
               got.gen
               ));
        if (certain != 0 && got.extended_cp != extended[0])
          fail($sformatf(
               "result %0d prefix %0d, expected %0d", results_checked, got.extended_cp, extended));

        // the rule's prefix gives the residual and the metric
        chosen = got.extended_cp ? CP_EXTENDED : CP_NORMAL_TDD;
        for (int a = 0; a < accepted; a++) begin
          longint timing;
          int expected_residual;
          int difference;
          int metric;
          items = $fscanf(fd, "%d %d %d %d", code, timing, expected_residual, metric);
          if (items != 4) $fatal(1, "TEST FAILED: unreadable accepted timing");
          difference = (int'($signed(got.residual[chosen])) * 16 - expected_residual) % (1 << 20);
          if (difference >= (1 << 19)) difference -= 1 << 20;
          if (difference < -(1 << 19)) difference += 1 << 20;
          if (got.timing[chosen] == INDEX_W'(timing) && difference <= RESIDUAL_TOLERANCE &&
              difference >= -RESIDUAL_TOLERANCE) begin
            matched = 1'b1;
            expected_metric = metric;
            if (int'(got.metric) - metric <= METRIC_TOLERANCE &&
                metric - int'(got.metric) <= METRIC_TOLERANCE)
              metric_matched = 1'b1;
          end
        end
        if (!matched)
          fail($sformatf(
               "result %0d timing %0d residual %0d not among the %0d accepted",
               results_checked,
               got.timing[chosen],
               $signed(got.residual[chosen]),
               accepted
               ));
        else if (!metric_matched)
          fail($sformatf(
               "result %0d metric %0d, expected %0d", results_checked, got.metric, expected_metric
               ));

        // every average's timing and residual against the reference of that average
        for (int average = 0; average < CP_HYPOTHESES; average++) begin
          int index, count;
          bit found;
          items = $fscanf(fd, "%d %d %d", code, index, count);
          if (items != 3 || code != 6 || index != average)
            $fatal(1, "TEST FAILED: unreadable timings of average %0d", average);
          found = 1'b0;
          for (int near = 0; near < count; near++) begin
            longint timing;
            int expected_residual;
            int difference;
            items = $fscanf(fd, "%d %d %d", code, timing, expected_residual);
            if (items != 3 || code != 7) $fatal(1, "TEST FAILED: unreadable timing");
            difference = (int'($signed(got.residual[average])) * 16 - expected_residual) % (1 << 20);
            if (difference >= (1 << 19)) difference -= 1 << 20;
            if (difference < -(1 << 19)) difference += 1 << 20;
            if (got.timing[average] == INDEX_W'(timing) && difference <= RESIDUAL_TOLERANCE &&
                difference >= -RESIDUAL_TOLERANCE)
              found = 1'b1;
          end
          if (!found)
            fail($sformatf(
                 "result %0d timing %0d residual %0d of average %0d not among the %0d accepted",
                 results_checked,
                 got.timing[average],
                 $signed(got.residual[average]),
                 average,
                 count
                 ));
        end

        residual = real'($signed(got.residual[hypothesis])) / 65536.0 - true_offset;
        if (residual > 0.5) residual -= 1.0;
        if (residual < -0.5) residual += 1.0;
        timing_error = longint'(got.timing[hypothesis]) - true_timing;
        if (frame_code < 0) begin
          // against the planted truth, loosely, where the SNR leaves no doubt
          if (snr >= 10 && (residual > 0.05 || residual < -0.05 ||
                            longint'(got.timing[hypothesis]) - true_timing > 2 ||
                            longint'(got.timing[hypothesis]) - true_timing < -2 ||
                            (check_prefix != 0 && got.extended_cp != (hypothesis == CP_EXTENDED))))
            fail($sformatf("result %0d far from the planted timing or offset", results_checked));
        end else begin
          // The frame start that the control manual forms from the planted prefix and duplex
          // must lie within one sample of the planted one.
          longint pss;
          longint frame_start;
          pss = longint'(got.timing[hypothesis]) + 5 * points +
              5 * ((hypothesis == CP_EXTENDED) ? points / 4 : points * 9 / 128) +
              ((hypothesis == CP_NORMAL_TDD) ? points / 128 : 0);
          frame_start = pss - (tdd == 0 ? points * 13 / 2 :
                               (hypothesis == CP_EXTENDED) ? points * 71 / 4 : points * 2204 / 128) -
              half * 75 * points;
          frame_error = real'(frame_start) - real'(frame_code) / 256.0;
          timing_error = pss - true_timing;
          if (frame_error > 1.0 || frame_error < -1.0)
            fail($sformatf(
                 "result %0d frame start %0d, %.3f samples from the planted one",
                 results_checked,
                 frame_start,
                 frame_error
                 ));
          if (snr >= 10 && (residual > 0.05 || residual < -0.05))
            fail($sformatf("result %0d far from the planted offset", results_checked));
        end
        $display(
            "cp result %0d: N %0d, %0d dB, rule prefix %0d (planted average %0d), timing error %0d, frame start error %.3f, residual %f, error %f, metric %0d (expected %0d)",
            results_checked, points, snr, got.extended_cp, hypothesis, timing_error, frame_error,
            real'($signed(got.residual[hypothesis])) / 65536.0, residual, got.metric, expected_metric);
        results_checked++;
      end
    end
    repeat (200) @(posedge clk);
    if (results.size() != 0) fail("result beyond the expected ones");
    if (results_checked == 0) fail("nothing was checked");
    $display("cp: %0d results, latency %0d cycles from the last pair", results_checked, latency);
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
