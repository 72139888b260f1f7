// testbench arithmetic mixes int, longint and field widths on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module tb_rotator;

  import hoh_pkg::*;
  import hoh_sched_pkg::*;
  import sched_ref_pkg::*;

  localparam int SETUP = 8;
  localparam int SIDE_W = 20;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  logic start_valid;
  logic [INDEX_W-1:0] start_index;
  hoh_read_mode_e start_mode;
  logic [SPAN_W-1:0] start_points;
  hoh_rot_params_t start_params;
  logic [1:0] in_valid;
  logic in_first;
  hoh_cplx_t [1:0] in_sample;
  logic [SIDE_W-1:0] in_side;
  logic [1:0] out_valid;
  hoh_cplx_t [1:0] out_sample;
  logic [1:0][PHASE_W-1:0] out_phase;
  logic [SIDE_W-1:0] out_side;

  hoh_rotator #(
      .SIDE_W(SIDE_W)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid_i (start_valid),
      .start_index_i (start_index),
      .start_mode_i  (start_mode),
      .start_points_i(start_points),
      .start_params_i(start_params),
      .in_valid_i    (in_valid),
      .in_first_i    (in_first),
      .in_sample_i   (in_sample),
      .in_side_i     (in_side),
      .out_valid_o   (out_valid),
      .out_sample_o  (out_sample),
      .out_phase_o   (out_phase),
      .out_side_o    (out_side)
  );

  typedef struct {
    bit                valid;
    longint            index;
    hoh_cplx_t sample;
    logic [31:0]       phase;
  } lane_expect_t;

  lane_expect_t expect_lane0[int];
  lane_expect_t expect_lane1[int];
  int beat_id;
  int errors;
  int checked;
  int max_error;
  string test_name;
  longint cycle;

  // sfdr capture
  bit capture_on;
  real capture_re[$];
  real capture_im[$];

  always @(posedge clk) begin
    cycle++;
    if (cycle > 2_000_000) $fatal(1, "watchdog: %s ran too long", test_name);
    for (int lane = 0; lane < 2; lane++) begin
      if (out_valid[lane]) begin
        lane_expect_t expected;
        int id;
        id = int'(out_side);
        if (lane == 0 ? !expect_lane0.exists(id) : !expect_lane1.exists(id)) begin
          $error("rotator: output beat %0d lane %0d was not driven", id, lane);
          errors++;
        end else begin
          hoh_cplx_t want;
          int diff;
          if (lane == 0) expected = expect_lane0[id];
          else expected = expect_lane1[id];
          if (out_phase[lane] != expected.phase) begin
            $error("rotator: index %0d phase %h, expected %h", expected.index, out_phase[lane],
                   expected.phase);
            errors++;
          end
          want = rotator_sample(expected.sample, expected.phase);
          diff = out_sample[lane].re - want.re;
          if (diff < 0) diff = -diff;
          if (diff > max_error) max_error = diff;
          diff = out_sample[lane].im - want.im;
          if (diff < 0) diff = -diff;
          if (diff > max_error) max_error = diff;
          if (max_error > 2) begin
            $error("rotator: index %0d sample off by %0d", expected.index, max_error);
            errors++;
            max_error = 0;
          end
          if (capture_on && lane == 0) begin
            capture_re.push_back(real'(out_sample[0].re));
            capture_im.push_back(real'(out_sample[0].im));
            capture_re.push_back(real'(out_sample[1].re));
            capture_im.push_back(real'(out_sample[1].im));
          end
          checked++;
          if (lane == 0) expect_lane0.delete(id);
          else expect_lane1.delete(id);
        end
      end
    end
  end

  typedef struct {
    hoh_read_mode_e  mode;
    int              points;
    longint unsigned first_index;
    hoh_rot_params_t params;
    bit              constant_input;
    int              gap;
  } job_t;

  function automatic int job_beats(job_t job);
    return job.mode == READ_CP ? 3 * job.points : job.points / 2;
  endfunction

  // jobs back to back: a start comes SETUP cycles before its first beat, so it can fall
  // inside the previous job's beats exactly as the reader issues them
  task automatic run_jobs(job_t jobs[$]);
    longint start_at[$];
    longint finish;
    longint at;
    int current;
    at = 0;
    foreach (jobs[index]) begin
      start_at.push_back(at);
      at += job_beats(jobs[index]) + jobs[index].gap;
    end
    finish  = at + SETUP + 2;
    current = -1;
    for (longint tick = 0; tick < finish; tick++) begin
      int beat;
      @(posedge clk);
      start_valid <= 1'b0;
      in_valid <= '0;
      in_first <= 1'b0;
      foreach (jobs[index]) begin
        if (start_at[index] == tick) begin
          start_valid  <= 1'b1;
          start_index  <= INDEX_W'(jobs[index].first_index);
          start_mode   <= jobs[index].mode;
          start_points <= SPAN_W'(jobs[index].points);
          start_params <= jobs[index].params;
        end
        if (tick >= start_at[index] + SETUP && tick < start_at[index] + SETUP + job_beats(
                jobs[index]
            )) begin
          current = index;
        end
      end
      if (current < 0) continue;
      beat = int'(tick - start_at[current] - SETUP);
      if (beat < 0 || beat >= job_beats(jobs[current])) continue;
      begin
        longint unsigned lane_index[2];
        hoh_cplx_t value[2];
        bit lane_on[2];
        job_t job;
        job = jobs[current];
        case (job.mode)
          READ_STRIDE3: begin
            lane_index[0] = job.first_index + beat / 256 + 6 * (beat % 256);
            lane_index[1] = lane_index[0] + 3;
            lane_on = '{1'b1, 1'b1};
          end
          READ_CP: begin
            lane_index[0] = job.first_index + beat / 2 + ((beat % 2) ? job.points : 0);
            lane_index[1] = 0;
            lane_on = '{1'b1, 1'b0};
          end
          default: begin
            lane_index[0] = job.first_index + 2 * beat;
            lane_index[1] = lane_index[0] + 1;
            lane_on = '{1'b1, 1'b1};
          end
        endcase
        for (int lane = 0; lane < 2; lane++) begin
          lane_index[lane] = lane_index[lane] & 48'hffff_ffff_ffff;
          if (job.constant_input) begin
            value[lane].re = 16'sd32000;
            value[lane].im = 16'sd0;
          end else begin
            value[lane].re = 16'($urandom_range(0, 32767)) - 16'sd16384;
            value[lane].im = 16'($urandom_range(0, 32767)) - 16'sd16384;
          end
        end
        beat_id = (beat_id + 1) % (1 << SIDE_W);
        expect_lane0[beat_id] = '{
            1'b1,
            lane_index[0],
            value[0],
            rotator_phase(job.params, lane_index[0])
        };
        if (lane_on[1]) begin
          expect_lane1[beat_id] = '{
              1'b1,
              lane_index[1],
              value[1],
              rotator_phase(job.params, lane_index[1])
          };
        end
        in_valid <= {lane_on[1], lane_on[0]};
        in_first <= beat == 0;
        in_sample[0] <= value[0];
        in_sample[1] <= value[1];
        in_side <= SIDE_W'(beat_id);
      end
    end
    @(posedge clk);
    in_valid <= '0;
    start_valid <= 1'b0;
  endtask

  function automatic hoh_rot_params_t random_params(longint unsigned first_index, int span);
    hoh_rot_params_t params;
    int choice;
    params.freq_old = $urandom();
    params.offset_old = $urandom();
    params.freq_new = $urandom();
    // continuous at m
    choice = $urandom_range(0, 3);
    case (choice)
      0: params.effective_index = INDEX_W'(first_index - $urandom_range(0, 5000));
      1: params.effective_index = INDEX_W'(first_index + span + $urandom_range(0, 5000));
      default: params.effective_index = INDEX_W'(first_index + $urandom_range(0, span));
    endcase
    params.offset_new = params.offset_old +
        32'((64'(params.freq_old - params.freq_new) * 64'(params.effective_index[31:0])));
    return params;
  endfunction

  task automatic test_phase_exact();
    job_t jobs[$];
    for (int index = 0; index < 60; index++) begin
      job_t job;
      int   pick;
      pick = $urandom_range(0, 5);
      job.mode = pick < 3 ? READ_LINEAR : pick < 5 ? READ_STRIDE3 : READ_CP;
      job.points = job.mode == READ_STRIDE3 ? 1536 : (pick == 0 ? 2048 : 128);
      job.first_index = {$urandom(), $urandom()} & 48'hffff_ffff_ffff;
      // windows across the 2^32 and 2^48 wraps as well
      if (index % 10 == 3) job.first_index = 48'h0000_ffff_ff00;
      if (index % 10 == 7) job.first_index = 48'hffff_ffff_fe00;
      job.params =
          random_params(job.first_index, job.mode == READ_CP ? 5 * job.points / 2 : job.points);
      job.constant_input = 1'b0;
      job.gap = $urandom_range(0, 3) == 0 ? $urandom_range(1, 20) : 0;
      jobs.push_back(job);
    end
    run_jobs(jobs);
    repeat (20) @(posedge clk);
    if (expect_lane0.size() != 0 || expect_lane1.size() != 0 || checked < 10000) begin
      $error("rotator: %0d and %0d samples missing, %0d checked", expect_lane0.size(),
             expect_lane1.size(), checked);
      errors++;
    end
  endtask

  // spur level of one tone on bin tone of 4096
  task automatic measure_sfdr(int tone, logic [31:0] offset, output real sfdr);
    localparam int LENGTH = 4096;
    real re[LENGTH];
    real im[LENGTH];
    real carrier;
    real spur;
    hoh_rot_params_t params;
    longint unsigned first_index;
    capture_re.delete();
    capture_im.delete();
    first_index = 48'h0123_4567_8000;
    params.freq_old = 32'(tone) << 20;
    params.offset_old = offset;
    params.freq_new = params.freq_old;
    params.offset_new = offset;
    params.effective_index = '0;
    capture_on = 1'b1;
    begin
      job_t jobs[$];
      job_t job;
      job.mode = READ_LINEAR;
      job.points = 2048;
      job.first_index = first_index;
      job.params = params;
      job.constant_input = 1'b1;
      job.gap = 0;
      jobs.push_back(job);
      job.first_index = first_index + 2048;
      jobs.push_back(job);
      run_jobs(jobs);
    end
    repeat (20) @(posedge clk);
    capture_on = 1'b0;
    for (int index = 0; index < LENGTH; index++) begin
      re[index] = capture_re[index];
      im[index] = capture_im[index];
    end
    fft_in_place(re, im);
    carrier = 0.0;
    spur = 0.0;
    for (int bin = 0; bin < LENGTH; bin++) begin
      real power;
      power = re[bin] * re[bin] + im[bin] * im[bin];
      if (bin == tone) carrier = power;
      else if (power > spur) spur = power;
    end
    if (spur <= 0.0) spur = 1.0e-30;
    sfdr = 10.0 * $log10(carrier / spur);
  endtask

  // radix-2 decimation in time, written for this measurement
  task automatic fft_in_place(ref real re[4096], ref real im[4096]);
    int length;
    int bits;
    length = 4096;
    bits   = 12;
    for (int index = 0; index < length; index++) begin
      int reversed;
      reversed = 0;
      for (int bit_index = 0; bit_index < bits; bit_index++) begin
        reversed |= ((index >> bit_index) & 1) << (bits - 1 - bit_index);
      end
      if (reversed > index) begin
        real swap;
        swap = re[index];
        re[index] = re[reversed];
        re[reversed] = swap;
        swap = im[index];
        im[index] = im[reversed];
        im[reversed] = swap;
      end
    end
    for (int size = 2; size <= length; size *= 2) begin
      real angle;
      angle = -2.0 * 3.14159265358979323846 / size;
      for (int base = 0; base < length; base += size) begin
        for (int pair = 0; pair < size / 2; pair++) begin
          real wr;
          real wi;
          real tr;
          real ti;
          wr = $cos(angle * pair);
          wi = $sin(angle * pair);
          tr = wr * re[base+pair+size/2] - wi * im[base+pair+size/2];
          ti = wr * im[base+pair+size/2] + wi * re[base+pair+size/2];
          re[base+pair+size/2] = re[base+pair] - tr;
          im[base+pair+size/2] = im[base+pair] - ti;
          re[base+pair] = re[base+pair] + tr;
          im[base+pair] = im[base+pair] + ti;
        end
      end
    end
  endtask

  task automatic test_sfdr();
    real sfdr;
    int  tones[3];
    tones = '{333, 1001, 2047};
    foreach (tones[pick]) begin
      measure_sfdr(tones[pick], $urandom(), sfdr);
      $display("rotator sfdr: bin %0d of 4096, %0.1f dB", tones[pick], sfdr);
      if (sfdr < 80.0) begin
        $error("rotator: spur level %0.1f dB below the carrier, 80 dB needed", sfdr);
        errors++;
      end
    end
  endtask

  initial begin
    errors = 0;
    checked = 0;
    max_error = 0;
    beat_id = 0;
    cycle = 0;
    capture_on = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "sched_rotator_phase_exact";
    start_valid = 1'b0;
    start_index = '0;
    start_mode = READ_LINEAR;
    start_points = '0;
    start_params = '0;
    in_valid = '0;
    in_first = 1'b0;
    in_sample = '0;
    in_side = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    case (test_name)
      "sched_rotator_phase_exact": test_phase_exact();
      "sched_rotator_sfdr": test_sfdr();
      default: begin
        $error("unknown test %s", test_name);
        errors++;
      end
    endcase
    if (errors == 0) begin
      $display("%s: %0d samples checked, largest sample error %0d", test_name, checked, max_error);
      $display("TEST PASSED");
    end else begin
      $error("%s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
