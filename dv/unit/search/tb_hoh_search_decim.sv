module tb_hoh_search_decim;
  import hoh_pkg::*;

  localparam real PI = 3.14159265358979323846;
  localparam real AMPLITUDE = 16000.0;
  localparam real GAIN_TOLERANCE = 5.0e-4;
  localparam real PHASE_TOLERANCE = 2.0e-3;
  localparam int unsigned MEASURED_OUTPUTS = 24;
  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned MAX_TONES = 256;
  localparam logic [INDEX_W-1:0] INDEX_BASE = 48'h0000_00ff_ff80;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic soft_reset = 1'b0;
  hoh_bw_e bw = BW_1M4;
  logic in_valid = 1'b0;
  logic [INDEX_W-1:0] in_index = '0;
  hoh_capture_word_t in_word = '0;
  logic out_valid;
  logic [INDEX_W-1:0] out_index;
  hoh_capture_word_t out_word;

  always #1 clk = ~clk;

  hoh_search_decim dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .soft_reset_i          (soft_reset),
      .bw_i                  (bw),
      .ingress_sample_valid_i(in_valid),
      .ingress_sample_index_i(in_index),
      .ingress_sample_word_i (in_word),
      .decim_sample_valid_o  (out_valid),
      .decim_sample_index_o  (out_index),
      .decim_sample_word_o   (out_word)
  );

  int cycle = 0;
  int errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  function automatic real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  task automatic fail(string message);
    $error("%s", message);
    errors++;
  endtask

  function automatic int group_delay(int code);
    case (code)
      0: return 0;
      1: return 39;
      2: return 87;
      3: return 183;
      4: return 269;
      default: return 375;
    endcase
  endfunction

  function automatic int factor(int code);
    case (code)
      0: return 1;
      1: return 2;
      2: return 4;
      3: return 8;
      4: return 12;
      default: return 16;
    endcase
  endfunction

  function automatic int period(int code, longint n);
    case (code)
      0: return 176;
      1: return 88;
      2: return 44;
      3: return 22;
      4: return (n % 3 == 2) ? 14 : 15;
      default: return 11;
    endcase
  endfunction

  // processing latency from the ingress pulse of the last sample used
  function automatic int latency(int code);
    case (code)
      0: return 2;
      1: return 52;
      2: return 68;
      3: return 84;
      4: return 79;
      default: return 94;
    endcase
  endfunction

  int input_cycle[longint];
  int latency_errors = 0;

  always @(posedge clk) begin
    if (in_valid) input_cycle[longint'(in_index)] = cycle;
    if (out_valid) begin
      longint last_used;
      last_used = longint'(out_index) + longint'(group_delay(int'(bw)));
      if (!input_cycle.exists(
              last_used
          ) || cycle - input_cycle[last_used] != latency(
              int'(bw)
          )) begin
        latency_errors++;
        if (latency_errors < 5) begin
          fail($sformatf(
               "bw %0d: output %0d cycles after its last sample, expected %0d",
               int'(bw),
               input_cycle.exists(
                   last_used
               ) ? cycle - input_cycle[last_used] : -1,
               latency(
                   int'(bw)
               )
               ));
        end
      end
    end
  end

  // output capture
  longint captured_index[$];
  real captured_re[$];
  real captured_im[$];
  bit captured_invalid[$];

  always @(posedge clk) begin
    if (out_valid) begin
      captured_index.push_back(longint'(out_index));
      captured_re.push_back(real'(out_word.value.re));
      captured_im.push_back(real'(out_word.value.im));
      captured_invalid.push_back(out_word.invalid);
    end
  end

  // one run: soft reset, then samples at the native tick
  task automatic run(int code, real frequency, int samples, ref bit invalid_at[]);
    @(posedge clk);
    soft_reset <= 1'b1;
    @(posedge clk);
    soft_reset <= 1'b0;
    bw <= hoh_bw_e'(code);
    captured_index.delete();
    captured_re.delete();
    captured_im.delete();
    captured_invalid.delete();
    input_cycle.delete();
    repeat (3) @(posedge clk);
    for (int n = 0; n < samples; n++) begin
      real angle;
      angle = 2.0 * PI * (frequency * real'(n) - $floor(frequency * real'(n)));
      in_valid <= 1'b1;
      in_index <= INDEX_BASE + INDEX_W'(n);
      in_word.invalid <= invalid_at[n];
      in_word.value.re <= SAMPLE_W'($rtoi($floor(AMPLITUDE * $cos(angle) + 0.5)));
      in_word.value.im <= SAMPLE_W'($rtoi($floor(AMPLITUDE * $sin(angle) + 0.5)));
      @(posedge clk);
      in_valid <= 1'b0;
      repeat (period(code, longint'(n)) - 1) @(posedge clk);
    end
    repeat (400) @(posedge clk);
  endtask

  int tone_count;
  int tone_code[MAX_TONES];
  int tone_pass[MAX_TONES];
  real tone_frequency[MAX_TONES];
  real tone_gain_re[MAX_TONES];
  real tone_gain_im[MAX_TONES];

  initial begin
    int fd;
    string path;
    bit none[];
    real worst_pass_db[6];
    real worst_stop_db[6];
    real worst_band_db[6];
    if (!$value$plusargs("vectors=%s", path)) path = "build/search/decim_tones.txt";
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    if ($fscanf(fd, "%d", tone_count) != 1 || tone_count > int'(MAX_TONES))
      $fatal(1, "bad tone file");
    for (int i = 0; i < tone_count; i++) begin
      if ($fscanf(
              fd,
              "%d %d %f %f %f",
              tone_code[i],
              tone_pass[i],
              tone_frequency[i],
              tone_gain_re[i],
              tone_gain_im[i]
          ) != 5) begin
        $fatal(1, "short tone file");
      end
    end
    $fclose(fd);
    for (int b = 0; b < 6; b++) begin
      worst_pass_db[b] = 0.0;
      worst_stop_db[b] = -200.0;
      worst_band_db[b] = -200.0;
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // tones: gain, phase at the labelled index, and the label spacing
    for (int i = 0; i < tone_count; i++) begin
      int  code;
      int  delay;
      int  samples;
      int  used;
      real num_re;
      real num_im;
      real den;
      real gain_re;
      real gain_im;
      real error;
      real magnitude_db;
      code = tone_code[i];
      delay = group_delay(code);
      samples = 2 * delay + 2 + (int'(MEASURED_OUTPUTS) + 2) * factor(code);
      none = new[samples];
      run(code, tone_frequency[i], samples, none);
      used = 0;
      num_re = 0.0;
      num_im = 0.0;
      den = 0.0;
      for (int m = 0; m < captured_index.size(); m++) begin
        longint relative;
        real angle;
        relative = captured_index[m] - longint'(INDEX_BASE);
        if (m > 0 && captured_index[m] - captured_index[m-1] != longint'(factor(code))) begin
          fail($sformatf("bw %0d: label step %0d", code, captured_index[m] - captured_index[m-1]));
        end
        if (relative - delay < 0 || relative + delay >= samples) begin
          if (!captured_invalid[m])
            fail($sformatf("bw %0d: output %0d valid before its span filled", code, m));
          continue;
        end
        if (captured_invalid[m]) begin
          fail($sformatf("bw %0d: output %0d flagged invalid", code, m));
        end
        angle = 2.0 * PI *
            (tone_frequency[i] * real'(relative) - $floor(tone_frequency[i] * real'(relative)));
        num_re += captured_re[m] * $cos(angle) + captured_im[m] * $sin(angle);
        num_im += captured_im[m] * $cos(angle) - captured_re[m] * $sin(angle);
        den += AMPLITUDE;
        used++;
      end
      if (used < int'(MEASURED_OUTPUTS)) begin
        fail($sformatf("bw %0d tone %0d: %0d outputs measured", code, i, used));
        continue;
      end
      gain_re = num_re / den;
      gain_im = num_im / den;
      error = $sqrt((gain_re - tone_gain_re[i]) ** 2 + (gain_im - tone_gain_im[i]) ** 2);
      magnitude_db = 20.0 * $log10($sqrt(gain_re ** 2 + gain_im ** 2) + 1.0e-12);
      if (error > GAIN_TOLERANCE) begin
        fail($sformatf(
             "bw %0d f %f: gain %f %fj, model %f %fj",
             code,
             tone_frequency[i],
             gain_re,
             gain_im,
             tone_gain_re[i],
             tone_gain_im[i]
             ));
      end
      if (tone_pass[i] == 1) begin
        if (magnitude(gain_im) > PHASE_TOLERANCE) begin
          fail(
              $sformatf(
              "bw %0d f %f: phase at the labelled index off by %f", code, tone_frequency[i], gain_im
              ));
        end
        if (magnitude(magnitude_db) > magnitude(worst_pass_db[code]))
          worst_pass_db[code] = magnitude_db;
      end else if (tone_pass[i] == 2) begin
        if (magnitude_db > worst_band_db[code]) worst_band_db[code] = magnitude_db;
      end else if (magnitude_db > worst_stop_db[code]) begin
        worst_stop_db[code] = magnitude_db;
      end
    end

    // invalid flag across the span
    for (int code = 0; code < 6; code++) begin
      int delay;
      int samples;
      bit marks[];
      delay   = group_delay(code);
      samples = 4 * delay + 40 * factor(code) + 8;
      marks   = new[samples];
      for (int k = 0; k < 3; k++) begin
        marks[$urandom_range(2*delay+1, samples-1)] = 1'b1;
      end
      run(code, 0.01, samples, marks);
      for (int m = 0; m < captured_index.size(); m++) begin
        longint relative;
        bit expected;
        relative = captured_index[m] - longint'(INDEX_BASE);
        expected = (relative - delay < 0) || (relative + delay >= samples);
        for (longint n = relative - delay; n <= relative + delay; n++) begin
          if (n >= 0 && n < samples && marks[n]) expected = 1'b1;
        end
        if (captured_invalid[m] != expected) begin
          fail($sformatf(
               "bw %0d output at %0d: invalid %0b, expected %0b",
               code,
               relative,
               captured_invalid[m],
               expected
               ));
        end
      end
    end

    for (int b = 0; b < 6; b++) begin
      $display(
          "bw %0d: group delay %0d, worst passband %f dB, worst alias %f dB, worst band stop %f dB",
          b, group_delay(b), worst_pass_db[b], worst_stop_db[b], worst_band_db[b]);
    end
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
