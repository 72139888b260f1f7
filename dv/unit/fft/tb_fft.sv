module tb_fft;
  import hoh_pkg::*;

  localparam int unsigned LATENCY = 2116;
  localparam int unsigned JOBS_MAX = 256;
  localparam int unsigned BEATS_MAX = 32768;
  localparam int unsigned BINS_MAX = 65536;
  localparam int unsigned SIZE_CODES = 6;

  logic                       clk;
  logic                       rst_n;
  logic                       fft_in_valid;
  hoh_fft_in_t                fft_in;
  logic                       fft_out_valid;
  hoh_fft_out_t               fft_out;
  logic                       fft_busy;
  logic                       fft_busy_clear;
  logic         [CYCLE_W-1:0] fft_busy_cycles;

  hoh_fft u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .fft_in_valid_i   (fft_in_valid),
      .fft_in_i         (fft_in),
      .fft_out_valid_o  (fft_out_valid),
      .fft_out_o        (fft_out),
      .fft_busy_o       (fft_busy),
      .fft_busy_clear_i (fft_busy_clear),
      .fft_busy_cycles_o(fft_busy_cycles)
  );

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  // job list, input beats and expected spectra
  int       job_count;
  int       job_size_code    [ JOBS_MAX];
  int       job_points       [ JOBS_MAX];
  int       job_inverse      [ JOBS_MAX];
  int       job_gap          [ JOBS_MAX];
  int       job_reset_after  [ JOBS_MAX];
  int       job_exponent_low [ JOBS_MAX];
  int       job_exponent_high[ JOBS_MAX];
  real      job_min_sqnr     [ JOBS_MAX];
  int       job_bin_offset   [ JOBS_MAX];
  int       job_beat_offset  [ JOBS_MAX];
  hoh_tag_t job_tag          [ JOBS_MAX];
  longint   job_start_cycle  [ JOBS_MAX];
  int       beat_sample      [BEATS_MAX] [4];
  real      expected_re      [ BINS_MAX];
  real      expected_im      [ BINS_MAX];
  string    vector_dir;

  task automatic load_vectors();
    int fd;
    int status;
    int bin_total = 0;
    int beat_total = 0;
    if (!$value$plusargs("vectors=%s", vector_dir)) begin
      $fatal(1, "no +vectors= directory given");
    end
    fd = $fopen({vector_dir, "/jobs.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/jobs.txt", vector_dir);
    status = $fscanf(fd, "%d", job_count);
    if (status != 1 || job_count > JOBS_MAX) $fatal(1, "bad job count");
    for (int job = 0; job < job_count; job++) begin
      status = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %f",
          job_size_code[job],
          job_points[job],
          job_inverse[job],
          job_gap[job],
          job_reset_after[job],
          job_exponent_low[job],
          job_exponent_high[job],
          job_min_sqnr[job]
      );
      if (status != 8) $fatal(1, "bad job line %0d", job);
      job_bin_offset[job]  = bin_total;
      job_beat_offset[job] = beat_total;
      bin_total += job_points[job];
      beat_total += job_points[job] / 2;
    end
    $fclose(fd);
    if (bin_total > BINS_MAX || beat_total > BEATS_MAX) $fatal(1, "vectors too large");
    fd = $fopen({vector_dir, "/beats.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open beats.txt");
    for (int beat = 0; beat < beat_total; beat++) begin
      status = $fscanf(
          fd,
          "%d %d %d %d",
          beat_sample[beat][0],
          beat_sample[beat][1],
          beat_sample[beat][2],
          beat_sample[beat][3]
      );
      if (status != 4) $fatal(1, "bad beat line %0d", beat);
    end
    $fclose(fd);
    fd = $fopen({vector_dir, "/expected.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open expected.txt");
    for (int bin = 0; bin < bin_total; bin++) begin
      status = $fscanf(fd, "%f %f", expected_re[bin], expected_im[bin]);
      if (status != 2) $fatal(1, "bad expected line %0d", bin);
    end
    $fclose(fd);
  endtask

  function automatic hoh_tag_t random_tag(int job);
    hoh_tag_t tag;
    tag.job_type    = hoh_job_type_e'($urandom_range(6, 0));
    tag.carrier     = CARRIER_W'($urandom);
    tag.antenna     = 1'($urandom);
    tag.entry       = ENTRY_W'($urandom);
    tag.gen         = GEN_W'($urandom);
    tag.slot        = SLOT_W'($urandom);
    tag.symbol      = SYMBOL_W'($urandom);
    tag.position    = 2'($urandom);
    tag.start_index = {16'($urandom), 32'($urandom)};
    tag.size        = hoh_fft_size_e'(job_size_code[job]);
    tag.inverse     = job_inverse[job] != 0;
    tag.extended_cp = 1'($urandom);
    tag.pilot_shift = PILOT_SHIFT_W'($urandom_range(5, 0));
    tag.ifo         = IFO_W'($urandom);
    tag.ramp_step   = 32'($urandom);
    tag.grid_valid  = 1'($urandom);
    tag.grid        = GRID_W'($urandom);
    tag.pdp_valid   = 1'($urandom);
    tag.pdp         = PDP_W'($urandom);
    tag.param_set   = PARAM_SET_W'($urandom);
    tag.start_wraps = WRAPS_W'($urandom_range(2, 0));
    tag.invalid     = 1'($urandom);
    return tag;
  endfunction

  // cycle count and watchdog
  longint cycle;
  longint watchdog_limit;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $fatal(1, "watchdog: no completion after %0d cycles", cycle);
    end
  end

  // output job state
  int     out_beat;
  int     out_job;
  int     out_exponent;
  real    got_re          [      2048];
  real    got_im          [      2048];
  int     peak_mantissa;
  longint out_first_cycle;

  // jobs started and not yet seen at the output, in order
  int     started         [         $];
  int     jobs_checked;
  int     jobs_dropped;
  int     latency_seen    [SIZE_CODES] [2];
  real    sqnr_worst      [SIZE_CODES] [2];
  int     sqnr_jobs       [SIZE_CODES] [2];

  // driver
  task automatic drive_job(int job);
    int beat_base = job_beat_offset[job];
    int beats = job_points[job] / 2;
    int invalid_beat;
    job_tag[job] = random_tag(job);
    // an invalid job flags one beat only, and the output tag must carry the flag
    invalid_beat = job_tag[job].invalid ? $urandom_range(beats - 1, 0) : -1;
    for (int beat = 0; beat < beats; beat++) begin
      hoh_tag_t beat_tag;
      beat_tag = job_tag[job];
      beat_tag.invalid = beat == invalid_beat;
      if (job_reset_after[job] >= 0 && beat == job_reset_after[job]) begin
        fft_in_valid <= 1'b0;
        apply_reset();
        // the rest of this job is never sent, and the next one starts on the first edge
        // after reset
        if (beat == 0) begin
          jobs_dropped++;
        end
        return;
      end
      fft_in_valid      <= 1'b1;
      fft_in.first      <= beat == 0;
      fft_in.last       <= beat == beats - 1;
      fft_in.tag        <= beat_tag;
      fft_in.sample0.re <= SAMPLE_W'(beat_sample[beat_base+beat][0]);
      fft_in.sample0.im <= SAMPLE_W'(beat_sample[beat_base+beat][1]);
      fft_in.sample1.re <= SAMPLE_W'(beat_sample[beat_base+beat][2]);
      fft_in.sample1.im <= SAMPLE_W'(beat_sample[beat_base+beat][3]);
      if (beat == 0) begin
        job_start_cycle[job] = cycle + 1;
        started.push_back(job);
      end
      @(posedge clk);
    end
  endtask

  task automatic apply_reset();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    jobs_dropped += started.size() + (out_beat != 0 ? 1 : 0);
    started.delete();
    out_beat = 0;
    rst_n <= 1'b1;
  endtask

  // monitor

  function automatic int max_magnitude(int peak, hoh_cplx_t value);
    int re = int'(value.re);
    int im = int'(value.im);
    if (re < 0) re = -re;
    if (im < 0) im = -im;
    if (re > peak) peak = re;
    if (im > peak) peak = im;
    return peak;
  endfunction

  function automatic int output_beats(int job);
    return job_points[job] / 2;
  endfunction

  task automatic finish_job();
    int  job = out_job;
    int  base = job_bin_offset[job];
    int  latency = int'(out_first_cycle - job_start_cycle[job]);
    int  size = job_size_code[job];
    int  inverse = job_inverse[job];
    real signal = 0.0;
    real noise = 0.0;
    real sqnr;
    for (int bin = 0; bin < job_points[job]; bin++) begin
      real scale = 2.0 ** out_exponent;
      real error_re = expected_re[base+bin] - got_re[bin] * scale;
      real error_im = expected_im[base+bin] - got_im[bin] * scale;
      signal += expected_re[base+bin] ** 2 + expected_im[base+bin] ** 2;
      noise += error_re ** 2 + error_im ** 2;
    end
    if (signal == 0.0) begin
      if (noise != 0.0) $fatal(1, "job %0d: zero input gave a nonzero output", job);
      sqnr = 999.0;
    end else if (noise == 0.0) begin
      sqnr = 999.0;
    end else begin
      sqnr = 10.0 * $log10(signal / noise);
    end
    if (sqnr < job_min_sqnr[job]) begin
      $fatal(1, "job %0d (%0d points, inverse %0d): SQNR %.2f dB below %.1f dB", job,
             job_points[job], inverse, sqnr, job_min_sqnr[job]);
    end
    if (out_exponent < job_exponent_low[job] || out_exponent > job_exponent_high[job]) begin
      $fatal(1, "job %0d (%0d points): exponent %0d outside %0d..%0d", job, job_points[job],
             out_exponent, job_exponent_low[job], job_exponent_high[job]);
    end
    if (job_points[job] != 1536 && signal != 0.0 && peak_mantissa < 2 ** 14) begin
      $fatal(1, "job %0d: largest mantissa %0d is not normalized", job, peak_mantissa);
    end
    if (latency != LATENCY) begin
      $fatal(1, "job %0d (%0d points): latency %0d, expected %0d", job, job_points[job], latency,
             LATENCY);
    end
    latency_seen[size][inverse] = latency;
    if (job_min_sqnr[job] >= 65.0) begin
      if (sqnr_jobs[size][inverse] == 0 || sqnr < sqnr_worst[size][inverse]) begin
        sqnr_worst[size][inverse] = sqnr;
      end
      sqnr_jobs[size][inverse]++;
    end
    jobs_checked++;
  endtask

  always @(posedge clk) begin
    if (rst_n && fft_out_valid) begin
      if (out_beat == 0) begin
        if (!fft_out.first) $fatal(1, "output beat without first marker at job start");
        if (started.size() == 0) $fatal(1, "output with no job in flight");
        out_job = started.pop_front();
        out_exponent = int'(fft_out.exponent);
        out_first_cycle = cycle;
        peak_mantissa = 0;
      end else if (fft_out.first) begin
        $fatal(1, "first marker inside job %0d at beat %0d", out_job, out_beat);
      end
      if (fft_out.tag !== job_tag[out_job]) begin
        $fatal(1, "job %0d: tag changed on its way through", out_job);
      end
      if (int'(fft_out.exponent) != out_exponent) begin
        $fatal(1, "job %0d: exponent changed inside the job", out_job);
      end
      got_re[2*out_beat] = real'(fft_out.bin0.re);
      got_im[2*out_beat] = real'(fft_out.bin0.im);
      got_re[2*out_beat+1] = real'(fft_out.bin1.re);
      got_im[2*out_beat+1] = real'(fft_out.bin1.im);
      peak_mantissa = max_magnitude(peak_mantissa, fft_out.bin0);
      peak_mantissa = max_magnitude(peak_mantissa, fft_out.bin1);
      if (out_beat == output_beats(out_job) - 1) begin
        if (!fft_out.last) $fatal(1, "job %0d: no last marker on its last beat", out_job);
        finish_job();
        out_beat = 0;
      end else begin
        if (fft_out.last) $fatal(1, "job %0d: last marker at beat %0d", out_job, out_beat);
        out_beat++;
      end
    end
  end

  // input beats counted at the port, against the busy counter, which sees each beat a cycle later
  longint beats_driven;
  logic   beat_seen;

  always @(posedge clk) begin
    beat_seen <= rst_n && fft_in_valid;
    if (!rst_n || fft_busy_clear) begin
      beats_driven <= 0;
    end else if (beat_seen) begin
      beats_driven <= beats_driven + 1;
    end
    if (rst_n && fft_busy != beat_seen) $fatal(1, "busy flag differs from the last input beat");
  end

  // stimulus
  initial begin
    static string names[SIZE_CODES] = '{"128", "256", "512", "1024", "2048", "1536"};
    static int total_cycles = 0;
    cycle = 0;
    jobs_checked = 0;
    jobs_dropped = 0;
    out_beat = 0;
    beats_driven = 0;
    beat_seen = 1'b0;
    watchdog_limit = 64'd1000000;
    rst_n = 1'b0;
    fft_in_valid = 1'b0;
    fft_in = '0;
    fft_busy_clear = 1'b0;
    load_vectors();
    for (int job = 0; job < job_count; job++) begin
      total_cycles += job_points[job] / 2 + job_gap[job] + 8;
    end
    watchdog_limit = 64'(total_cycles) + 64'(2 * LATENCY + 1000);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int job = 0; job < job_count; job++) begin
      // valid drops only for a gap, so one time step never holds two writes of it
      if (job_gap[job] > 0) begin
        fft_in_valid <= 1'b0;
        repeat (job_gap[job]) @(posedge clk);
      end
      fft_busy_clear <= job == 1;
      drive_job(job);
    end
    fft_busy_clear <= 1'b0;
    fft_in_valid   <= 1'b0;
    while (started.size() != 0 || out_beat != 0) @(posedge clk);
    repeat (20) @(posedge clk);
    if (fft_out_valid) $fatal(1, "output after the last job");
    if (fft_busy) $fatal(1, "busy with nothing in flight");
    if (jobs_checked + jobs_dropped != job_count) begin
      $fatal(1, "checked %0d and dropped %0d of %0d jobs", jobs_checked, jobs_dropped, job_count);
    end
    if (fft_busy_cycles != CYCLE_W'(beats_driven)) begin
      $fatal(1, "busy counter %0d, testbench drove %0d input beats", fft_busy_cycles,
             beats_driven);
    end
    $display("jobs checked %0d, dropped by reset %0d, cycles %0d", jobs_checked, jobs_dropped,
             cycle);
    $display("points  direction  jobs  worst SQNR (dB)  latency (cycles)");
    for (int size = 0; size < SIZE_CODES; size++) begin
      for (int inverse = 0; inverse < 2; inverse++) begin
        if (sqnr_jobs[size][inverse] != 0) begin
          $display("%6s  %9s  %4d  %15.2f  %16d", names[size],
                   inverse != 0 ? "inverse" : "forward", sqnr_jobs[size][inverse],
                   sqnr_worst[size][inverse], latency_seen[size][inverse]);
        end
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
