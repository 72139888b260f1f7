module tb_post_fft;
  import hoh_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam real TOLERANCE = 2.0;
  localparam real MIN_SNR_DB = 75.0;
  // Rounding the phase to the 16-bit angle leaves no mean rotation, and its spread averages out
  // over the elements of a case to well below this bound of a quarter angle step (2^-18 turn).
  localparam real PI = 3.14159265358979;
  localparam real BIAS_LIMIT = 2.0 * PI / 262144.0;

  logic clk = 1'b0;
  logic rst_n;

  initial rst_n = 1'b0;

  always #5 clk = !clk;

  logic fft_valid;
  hoh_fft_out_t fft_beat;
  hoh_cell_cfg_t [NUM_CELLS_MAX-1:0] cell_cfg;
  logic elem_valid;
  hoh_elem_beat_t elem_beat;

  hoh_post_fft u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .fft_post_valid_i (fft_valid),
      .fft_post_beat_i  (fft_beat),
      .post_elem_valid_o(elem_valid),
      .post_elem_beat_o (elem_beat)
  );

  string vectors;
  int stimulus_fd;
  int expect_fd;
  int errors = 0;
  int jobs_checked = 0;
  int elements_checked = 0;
  longint cycle = 0;
  real error_power = 0.0;
  real error_cross = 0.0;
  real signal_power = 0.0;
  real worst = 0.0;
  int latency = -1;
  longint first_in_cycle[$];
  bit stimulus_done = 1'b0;
  event reset_done;
  bit in_reset = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string message);
    errors++;
    $error("%s", message);
    if (errors > 20) $fatal(1, "TEST FAILED: too many errors");
  endtask

  // stimulus
  task automatic drive_idle();
    fft_valid <= 1'b0;
    fft_beat  <= '0;
    @(posedge clk);
  endtask

  // The cell table is modelled here, because a job takes its pilot shift from the table when it
  // is made. A reseed line changes an identity at one beat of the next job.
  initial begin : drive_beats
    int code;
    int items;
    int reseed_index;
    int reseed_id;
    int reseed_beat;
    reseed_index = -1;
    cell_cfg  = '0;
    fft_valid = 1'b0;
    fft_beat  = '0;
    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "TEST FAILED: no +vectors");
    stimulus_fd = $fopen({vectors, ".in"}, "r");
    if (stimulus_fd == 0) $fatal(1, "TEST FAILED: cannot open %s.in", vectors);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    forever begin
      items = $fscanf(stimulus_fd, "%d", code);
      if (items != 1) $fatal(1, "TEST FAILED: unreadable stimulus");
      if (code == 0) break;
      if (code == 3) begin
        int index;
        int cell_id;
        items = $fscanf(stimulus_fd, "%d %d", index, cell_id);
        if (items != 2) $fatal(1, "TEST FAILED: unreadable cell line");
        cell_cfg[index].cell_id = CELL_ID_W'(cell_id);
        cell_cfg[index].state   = CELL_TRACK;
      end else if (code == 4) begin
        items = $fscanf(stimulus_fd, "%d %d %d", reseed_index, reseed_id, reseed_beat);
        if (items != 3) $fatal(1, "TEST FAILED: unreadable reseed line");
      end else if (code == 1) begin
        int
            job_type,
            size,
            inverse,
            ifo,
            symbol,
            extended,
            carrier,
            entry,
            exponent,
            gap,
            reset_beat,
            wraps;
        longint start, ramp;
        hoh_tag_t tag;
        int beats;
        items = $fscanf(
            stimulus_fd,
            "%d %d %d %d %d %d %d %d %d %d %d %d %d %d",
            job_type,
            size,
            inverse,
            ifo,
            start,
            ramp,
            symbol,
            extended,
            carrier,
            entry,
            exponent,
            gap,
            reset_beat,
            wraps
        );
        if (items != 14) $fatal(1, "TEST FAILED: unreadable job line");
        tag = '0;
        tag.job_type = hoh_job_type_e'(job_type);
        tag.size = hoh_fft_size_e'(size);
        tag.inverse = inverse[0];
        tag.ifo = IFO_W'(ifo);
        tag.start_index = INDEX_W'(start);
        tag.start_wraps = WRAPS_W'(wraps);
        tag.ramp_step = PHASE_W'(ramp);
        tag.symbol = SYMBOL_W'(symbol);
        tag.extended_cp = extended[0];
        tag.carrier = CARRIER_W'(carrier);
        tag.entry = ENTRY_W'(entry);
        tag.slot = SLOT_W'($urandom_range(0, 19));
        tag.gen = GEN_W'($urandom_range(0, 15));
        tag.pilot_shift = PILOT_SHIFT_W'(cell_cfg[carrier*8+entry].cell_id % 6);
        beats = fft_size_points(tag.size) / 2;
        repeat (gap) drive_idle();
        for (int j = 0; j < beats; j++) begin
          int re0, im0, re1, im1;
          items = $fscanf(stimulus_fd, "%d %d %d %d %d", code, re0, im0, re1, im1);
          if (items != 5 || code != 2) $fatal(1, "TEST FAILED: unreadable beat line");
          if (reseed_index >= 0 && j == reseed_beat) begin
            cell_cfg[reseed_index].cell_id = CELL_ID_W'(reseed_id);
            reseed_index = -1;
          end
          if (j == reset_beat) begin
            // reset in mid-job, then start the next job in the first cycle after it
            fft_valid <= 1'b0;
            rst_n <= 1'b0;
            in_reset = 1'b1;
            repeat (3) @(posedge clk);
            rst_n <= 1'b1;
            in_reset = 1'b0;
            ->reset_done;
            for (int rest = j + 1; rest < beats; rest++) begin
              items = $fscanf(stimulus_fd, "%d %d %d %d %d", code, re0, im0, re1, im1);
            end
            break;
          end
          fft_valid <= 1'b1;
          fft_beat.first <= j == 0;
          fft_beat.last <= j == beats - 1;
          fft_beat.tag <= tag;
          fft_beat.exponent <= EXP_W'(exponent);
          fft_beat.bin0 <= '{re: SAMPLE_W'(re0), im: SAMPLE_W'(im0)};
          fft_beat.bin1 <= '{re: SAMPLE_W'(re1), im: SAMPLE_W'(im1)};
          if (j == 0 && reset_beat < 0) first_in_cycle.push_back(cycle);
          @(posedge clk);
        end
      end else begin
        $fatal(1, "TEST FAILED: unknown stimulus code %0d", code);
      end
    end
    fft_valid <= 1'b0;
    stimulus_done = 1'b1;
  end

  // checker
  initial begin : check_elements
    int code;
    int items;
    expect_fd = 0;
    wait (vectors.len() > 0);
    expect_fd = $fopen({vectors, ".exp"}, "r");
    if (expect_fd == 0) $fatal(1, "TEST FAILED: cannot open %s.exp", vectors);
    forever begin
      int skip, count, job_type, entry, exponent, inverse, size;
      int seen;
      items = $fscanf(expect_fd, "%d", code);
      if (items != 1) $fatal(1, "TEST FAILED: unreadable expected file");
      if (code == 0) break;
      items = $fscanf(expect_fd, "%d %d %d %d %d %d %d", skip, count, job_type, entry, exponent,
                      inverse, size);
      if (items != 7) $fatal(1, "TEST FAILED: unreadable expected job");
      if (skip != 0) begin
        for (int e = 0; e < count; e++) begin
          int lane, kind, port, k, re, im;
          items = $fscanf(expect_fd, "%d %d %d %d %d %d %d", code, lane, kind, port, k, re, im);
        end
        // nothing of this job may appear before the reset, and nothing after it
        @(reset_done);
        continue;
      end

      // first beat of the job
      do @(posedge clk); while (!(elem_valid === 1'b1 && !in_reset));
      if (!elem_beat.first) fail("job does not begin with first");
      if (first_in_cycle.size() > 0) begin
        longint measured;
        measured = cycle - first_in_cycle.pop_front() - 1;
        if (latency < 0) latency = int'(measured);
        else if (latency != int'(measured))
          fail($sformatf("latency %0d, was %0d", measured, latency));
      end
      seen = 0;
      for (int beat = 0; beat < fft_size_points(hoh_fft_size_e'(size)) / 2; beat++) begin
        if (beat > 0) begin
          @(posedge clk);
          if (!elem_valid) fail("gap inside a job");
          if (elem_beat.first) fail("first inside a job");
        end
        if (elem_beat.last != (beat == fft_size_points(hoh_fft_size_e'(size)) / 2 - 1))
          fail($sformatf("last on beat %0d", beat));
        if (elem_beat.tag.job_type != hoh_job_type_e'(job_type) || elem_beat.tag.entry != ENTRY_W'(entry))
          fail("tag not passed through");
        if (elem_beat.exponent != EXP_W'(exponent))
          fail($sformatf("exponent %0d, expected %0d", elem_beat.exponent, exponent));
        for (int lane = 0; lane < 2; lane++) begin
          hoh_elem_t elem;
          elem = (lane == 0) ? elem_beat.elem0 : elem_beat.elem1;
          if (elem_beat.lane_valid[lane]) begin
            int exp_lane, kind, port, k, re, im;
            real d_re, d_im, e_re, e_im, distance;
            if (seen >= count) begin
              fail($sformatf("extra element k=%0d in job %0d", elem.k, jobs_checked));
              continue;
            end
            items =
                $fscanf(expect_fd, "%d %d %d %d %d %d %d", code, exp_lane, kind, port, k, re, im);
            if (items != 7) $fatal(1, "TEST FAILED: unreadable expected element");
            seen++;
            if (exp_lane != lane || elem.k != SUBC_W'(k) || elem.kind != hoh_elem_kind_e'(kind) ||
                elem.port != port[0])
              fail($sformatf(
                   "job %0d element lane %0d k %0d kind %0d port %0d, expected %0d %0d %0d %0d",
                   jobs_checked,
                   lane,
                   elem.k,
                   elem.kind,
                   elem.port,
                   exp_lane,
                   k,
                   kind,
                   port
                   ));
            e_re = re / 256.0;
            e_im = im / 256.0;
            d_re = real'(elem.value.re) - e_re;
            d_im = real'(elem.value.im) - e_im;
            distance = (d_re * d_re + d_im * d_im) ** 0.5;
            if (inverse != 0) begin
              if (d_re != 0.0 || d_im != 0.0) fail($sformatf("tap %0d changed", k));
            end else begin
              error_power += d_re * d_re + d_im * d_im;
              error_cross += e_re * d_im - e_im * d_re;
              signal_power += e_re * e_re + e_im * e_im;
              if (distance > worst) worst = distance;
              if (distance > TOLERANCE)
                fail($sformatf(
                     "job %0d k %0d value (%0d, %0d), expected (%f, %f)",
                     jobs_checked,
                     k,
                     elem.value.re,
                     elem.value.im,
                     e_re,
                     e_im
                     ));
            end
            elements_checked++;
          end
        end
      end
      if (seen != count)
        fail($sformatf("job %0d gave %0d elements, expected %0d", jobs_checked, seen, count));
      jobs_checked++;
    end

    // nothing more may come out
    repeat (100) begin
      @(posedge clk);
      if (elem_valid) fail("beat after the last job");
    end
    if (signal_power > 0.0) begin
      real snr;
      real bias;
      snr  = 10.0 * $ln(signal_power / (error_power + 1e-30)) / $ln(10.0);
      // mean phase error, weighted by element power
      bias = error_cross / signal_power;
      $display(
          "post: %0d jobs, %0d elements, worst error %f LSB, SNR %f dB, phase bias %e rad, latency %0d cycles",
          jobs_checked, elements_checked, worst, snr, bias, latency);
      if (snr < MIN_SNR_DB) fail($sformatf("SNR %f dB below %f dB", snr, MIN_SNR_DB));
      if (bias > BIAS_LIMIT || bias < -BIAS_LIMIT)
        fail($sformatf("phase bias %e rad beyond %e rad", bias, BIAS_LIMIT));
    end else begin
      $display("post: %0d jobs, %0d elements, latency %0d cycles", jobs_checked, elements_checked,
               latency);
    end
    if (jobs_checked == 0 || elements_checked == 0) fail("nothing was checked");
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  // no beat while in reset
  always @(posedge clk) begin
    if (!rst_n && elem_valid) fail("output during reset");
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
