module tb_hoh_pss_gen;
  import hoh_pkg::*;

  localparam int unsigned READERS = 2;
  localparam int unsigned REPLICA_W = 10;
  localparam int unsigned ROOTS = 3;
  localparam int unsigned FFT_LATENCY = 150;
  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam int unsigned TAP_TOLERANCE = 1;
  localparam int unsigned BIN_TOLERANCE = 1;
  localparam real PI = 3.14159265358979323846;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [CYCLE_W-1:0] now = '0;
  logic job_valid;
  logic job_ready;
  hoh_job_t job;
  logic start;
  hoh_job_t start_job;
  logic fft_valid;
  hoh_fft_in_t fft_in;
  logic elem_valid;
  hoh_elem_beat_t elem_beat;
  logic [READERS-1:0] rd_en;
  logic [READERS-1:0][6:0] rd_addr;
  logic [READERS-1:0][ROOTS-1:0][2*REPLICA_W-1:0] replica;
  logic replica_ready;

  always #1 clk = ~clk;

  hoh_pss_gen #(
      .READERS  (READERS),
      .REPLICA_W(REPLICA_W)
  ) dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .sched_now_i               (now),
      .gen_sched_job_valid_o     (job_valid),
      .gen_sched_job_ready_i     (job_ready),
      .gen_sched_job_o           (job),
      .sched_gen_start_i         (start),
      .sched_gen_job_i           (start_job),
      .gen_fft_valid_o           (fft_valid),
      .gen_fft_in_o              (fft_in),
      .post_elem_valid_i         (elem_valid),
      .post_elem_beat_i          (elem_beat),
      .search_replica_rd_en_i    (rd_en),
      .search_replica_rd_addr_i  (rd_addr),
      .gen_search_replica_o      (replica),
      .gen_search_replica_ready_o(replica_ready)
  );

  int expected_bin_re[ROOTS][128];
  int expected_bin_im[ROOTS][128];
  int expected_tap_re[ROOTS][128];
  int expected_tap_im[ROOTS][128];
  int errors = 0;
  int cycle = 0;

  function automatic real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  task automatic fail(string message);
    $error("%s", message);
    errors++;
  endtask

  initial begin
    int fd;
    string path;
    if (!$value$plusargs("vectors=%s", path)) begin
      path = "build/search/pss_gen_expected.txt";
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    for (int r = 0; r < ROOTS; r++) begin
      for (int b = 0; b < 128; b++) begin
        if ($fscanf(fd, "%d %d", expected_bin_re[r][b], expected_bin_im[r][b]) != 2) begin
          $fatal(1, "short vector file");
        end
      end
      for (int t = 0; t < 128; t++) begin
        if ($fscanf(fd, "%d %d", expected_tap_re[r][t], expected_tap_im[r][t]) != 2) begin
          $fatal(1, "short vector file");
        end
      end
    end
    $fclose(fd);
  end

  // watchdog and time
  always @(posedge clk) begin
    cycle <= cycle + 1;
    now   <= now + 1'b1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog expired at cycle %0d", cycle);
    end
  end

  // scheduler model
  hoh_job_t accepted[$];
  int start_cycle[$];
  int jobs_accepted = 0;

  always @(posedge clk) begin
    if (start) begin
      start_cycle.push_back(cycle);
    end
    if (rst_n && job_valid && job_ready) begin
      if (job.job_type != JOB_REPLICA || job.size != FFT_128 || !job.inverse) begin
        fail("job descriptor fields");
      end
      if (job.entry != ENTRY_W'(jobs_accepted)) begin
        fail("job order");
      end
      accepted.push_back(job);
      jobs_accepted++;
    end
  end

  initial begin
    job_ready = 1'b0;
    start = 1'b0;
    start_job = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    // backpressure on the job port
    while (jobs_accepted < ROOTS) begin
      @(posedge clk);
      job_ready <= ($urandom_range(0, 3) == 0);
    end
    job_ready <= 1'b0;
    repeat ($urandom_range(5, 40)) @(posedge clk);
    // first two jobs back to back, the third after a gap
    for (int j = 0; j < ROOTS; j++) begin
      start     <= 1'b1;
      start_job <= accepted[j];
      @(posedge clk);
      start <= 1'b0;
      repeat (j == 0 ? 63 : 63 + $urandom_range(0, 30)) @(posedge clk);
    end
  end

  // fft model: input checks, inverse transform in real arithmetic
  int beat_count = 0;
  int job_count = 0;
  int in_re[128];
  int in_im[128];
  typedef struct {
    hoh_tag_t tag;
    int exponent;
    int mantissa_re[128];
    int mantissa_im[128];
    int ready_cycle;
  } result_t;
  result_t results[$];

  task automatic transform(hoh_tag_t tag);
    real value_re[128];
    real value_im[128];
    real peak = 0.0;
    int exponent = 0;
    result_t result;
    for (int t = 0; t < 128; t++) begin
      value_re[t] = 0.0;
      value_im[t] = 0.0;
      for (int b = 0; b < 128; b++) begin
        real angle = 2.0 * PI * real'(b * t) / 128.0;
        value_re[t] += real'(in_re[b]) * $cos(angle) - real'(in_im[b]) * $sin(angle);
        value_im[t] += real'(in_re[b]) * $sin(angle) + real'(in_im[b]) * $cos(angle);
      end
      if (magnitude(value_re[t]) > peak) peak = magnitude(value_re[t]);
      if (magnitude(value_im[t]) > peak) peak = magnitude(value_im[t]);
    end
    while (peak / (2.0 ** exponent) >= 32767.0) exponent++;
    result.tag = tag;
    result.exponent = exponent;
    for (int t = 0; t < 128; t++) begin
      result.mantissa_re[t] = $rtoi($floor(value_re[t] / (2.0 ** exponent) + 0.5));
      result.mantissa_im[t] = $rtoi($floor(value_im[t] / (2.0 ** exponent) + 0.5));
    end
    result.ready_cycle = cycle + FFT_LATENCY;
    results.push_back(result);
  endtask

  always @(posedge clk) begin
    if (rst_n && fft_valid) begin
      int root;
      root = int'(fft_in.tag.entry);
      if (beat_count == 0) begin
        if (job_count >= start_cycle.size() || cycle != start_cycle[job_count] + 16) begin
          fail($sformatf("first beat at cycle %0d, start at %0d", cycle, start_cycle[job_count]));
        end
        if (!fft_in.first) fail("first flag missing");
      end else if (fft_in.first) begin
        fail("first flag inside a job");
      end
      if (fft_in.last != (beat_count == 63)) fail("last flag");
      if (fft_in.tag.job_type != JOB_REPLICA) fail("tag job type");
      in_re[2*beat_count]   = int'(fft_in.sample0.re);
      in_im[2*beat_count]   = int'(fft_in.sample0.im);
      in_re[2*beat_count+1] = int'(fft_in.sample1.re);
      in_im[2*beat_count+1] = int'(fft_in.sample1.im);
      beat_count++;
      if (beat_count == 64) begin
        for (int b = 0; b < 128; b++) begin
          if (magnitude(
                  in_re[b] - expected_bin_re[root][b]
              ) > BIN_TOLERANCE || magnitude(
                  in_im[b] - expected_bin_im[root][b]
              ) > BIN_TOLERANCE) begin
            fail($sformatf(
                 "root %0d bin %0d: %0d %0d, expected %0d %0d",
                 root,
                 b,
                 in_re[b],
                 in_im[b],
                 expected_bin_re[root][b],
                 expected_bin_im[root][b]
                 ));
          end
        end
        transform(fft_in.tag);
        beat_count = 0;
        job_count++;
      end
    end else if (rst_n && beat_count != 0) begin
      fail("gap inside a job");
      beat_count = 0;
    end
  end

  // post-fft model: tap elements two per cycle, other job types in between
  initial begin
    elem_valid = 1'b0;
    elem_beat  = '0;
    forever begin
      @(posedge clk);
      elem_valid <= 1'b0;
      elem_beat  <= '0;
      if (results.size() != 0 && cycle >= results[0].ready_cycle) begin
        result_t result;
        result = results.pop_front();
        for (int j = 0; j < 64; j++) begin
          elem_valid               <= 1'b1;
          elem_beat.first          <= (j == 0);
          elem_beat.last           <= (j == 63);
          elem_beat.tag            <= result.tag;
          elem_beat.exponent       <= EXP_W'(result.exponent);
          elem_beat.lane_valid     <= 2'b11;
          elem_beat.elem0.kind     <= ELEM_TAP;
          elem_beat.elem0.k        <= SUBC_W'(2 * j);
          elem_beat.elem0.value.re <= SAMPLE_W'(result.mantissa_re[2*j]);
          elem_beat.elem0.value.im <= SAMPLE_W'(result.mantissa_im[2*j]);
          elem_beat.elem1.kind     <= ELEM_TAP;
          elem_beat.elem1.k        <= SUBC_W'(2 * j + 1);
          elem_beat.elem1.value.re <= SAMPLE_W'(result.mantissa_re[2*j+1]);
          elem_beat.elem1.value.im <= SAMPLE_W'(result.mantissa_im[2*j+1]);
          @(posedge clk);
        end
        elem_valid <= 1'b0;
      end else if ($urandom_range(0, 7) == 0) begin
        // a channel-estimator tap beat that the generator must ignore
        elem_valid               <= 1'b1;
        elem_beat.tag.job_type   <= JOB_CIR;
        elem_beat.tag.entry      <= ENTRY_W'($urandom_range(0, 2));
        elem_beat.lane_valid     <= 2'b11;
        elem_beat.elem0.kind     <= ELEM_TAP;
        elem_beat.elem0.k        <= SUBC_W'($urandom_range(0, 127));
        elem_beat.elem0.value.re <= 16'sh7fff;
        elem_beat.elem1.kind     <= ELEM_TAP;
        elem_beat.elem1.k        <= SUBC_W'($urandom_range(0, 127));
        elem_beat.elem1.value.im <= 16'sh7fff;
      end
    end
  end

  // read back both copies once ready
  int ready_rise = -1;

  initial begin
    rd_en   = '0;
    rd_addr = '0;
    wait (rst_n);
    while (!replica_ready) begin
      @(posedge clk);
      if (job_count < ROOTS && replica_ready) fail("ready before the last job");
    end
    ready_rise = cycle;
    if (results.size() != 0) fail("ready with results outstanding");
    for (int reader = 0; reader < READERS; reader++) begin
      for (int t = 0; t < 128; t++) begin
        @(posedge clk);
        rd_en <= '0;
        rd_en[reader] <= 1'b1;
        rd_addr[reader] <= 7'(t);
        @(posedge clk);
        rd_en <= '0;
        @(negedge clk);
        for (int r = 0; r < ROOTS; r++) begin
          int got_re;
          int got_im;
          got_re = int'($signed(replica[reader][r][REPLICA_W-1:0]));
          got_im = int'($signed(replica[reader][r][2*REPLICA_W-1:REPLICA_W]));
          if (magnitude(
                  got_re - expected_tap_re[r][t]
              ) > TAP_TOLERANCE || magnitude(
                  got_im - expected_tap_im[r][t]
              ) > TAP_TOLERANCE) begin
            fail($sformatf(
                 "reader %0d root %0d tap %0d: %0d %0d, expected %0d %0d",
                 reader,
                 r,
                 t,
                 got_re,
                 got_im,
                 expected_tap_re[r][t],
                 expected_tap_im[r][t]
                 ));
          end
        end
      end
    end
    if (jobs_accepted != ROOTS || job_count != ROOTS) fail("job count");
    if (job_valid) fail("job request after the third");
    if (errors != 0) begin
      $fatal(1, "%0d mismatches", errors);
    end
    $display("replicas ready at cycle %0d, %0d taps checked per copy", ready_rise, ROOTS * 128);
    $display("TEST PASSED");
    $finish;
  end

endmodule
