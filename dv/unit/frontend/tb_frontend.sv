module tb_frontend;
  import hoh_pkg::*;

  // the model mixes int and longint arithmetic on purpose
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  localparam int CARRIERS = 2;
  localparam int STREAMS = 4;
  localparam int LANES = 2;
  localparam longint unsigned INDEX_MASK = (64'd1 << INDEX_W) - 1;
  localparam int PPS_LATENCY = 3;
  localparam int READ_LATENCY = 2;

  typedef struct {
    longint cycle;
    logic [31:0] data;
    logic user;
  } beat_t;

  typedef struct {
    longint cycle;
    longint unsigned index;
    hoh_capture_word_t word;
  } sample_t;

  typedef struct {
    longint cycle;
    longint unsigned index;
    int unsigned phase;
  } capture_t;

  // clock, reset and stimulus
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [CARRIERS-1:0] carrier_enable = '0;
  logic [CARRIERS-1:0] soft_reset = '0;
  hoh_bw_e carrier_bw[CARRIERS];
  logic [INDEX_W-1:0] carrier_preload[CARRIERS];
  logic pps_raw = 1'b0;
  logic pps_sync;
  logic tvalid[STREAMS];
  logic [31:0] tdata[STREAMS];
  logic [0:0] tuser[STREAMS];
  logic [1:0] rd_en[STREAMS];
  logic [CAPTURE_ADDR_W-1:0] rd_addr[STREAMS][LANES];

  always #1 clk = ~clk;

  // design outputs
  logic tb_start[CARRIERS];
  logic tb_running[CARRIERS];
  logic tb_tick[CARRIERS];
  logic [INDEX_W-1:0] tb_index[CARRIERS];
  logic [7:0] tb_phase[CARRIERS];
  logic [18:0] tb_frame_pos[CARRIERS];
  logic tb_frame_wrap[CARRIERS];
  hoh_bw_e tb_bw[CARRIERS];
  logic tb_pps[CARRIERS];
  logic [1:0] tb_pps_valid[CARRIERS];
  logic [1:0][INDEX_W-1:0] tb_pps_index[CARRIERS];
  logic [1:0][7:0] tb_pps_phase[CARRIERS];
  logic [31:0] tb_pps_count[CARRIERS];
  logic tready[STREAMS];
  logic beat[STREAMS];
  logic sample_valid[STREAMS];
  logic [INDEX_W-1:0] sample_index[STREAMS];
  hoh_capture_word_t sample_word[STREAMS];
  logic [31:0] gap_count[STREAMS];
  logic [31:0] overrun_count[STREAMS];
  logic [31:0] overflow_count[STREAMS];
  logic [31:0] discard_count[STREAMS];
  hoh_capture_word_t rd_data[STREAMS][LANES];
  logic [1:0] rd_valid[STREAMS];

  // design under test
  hoh_sync_2ff u_pps_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (pps_raw),
      .q_o  (pps_sync)
  );

  for (genvar c = 0; c < CARRIERS; c++) begin : g_carrier
    hoh_timebase u_timebase (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .soft_reset_i           (soft_reset[c]),
        .enable_i               (carrier_enable[c]),
        .bw_i                   (carrier_bw[c]),
        .index_preload_i        (carrier_preload[c]),
        .ingress_timebase_beat_i(beat[2*c]),
        .pps_sync_i             (pps_sync),
        .timebase_start_o       (tb_start[c]),
        .timebase_running_o     (tb_running[c]),
        .timebase_tick_o        (tb_tick[c]),
        .timebase_index_o       (tb_index[c]),
        .timebase_phase_o       (tb_phase[c]),
        .timebase_frame_pos_o   (tb_frame_pos[c]),
        .timebase_frame_wrap_o  (tb_frame_wrap[c]),
        .timebase_bw_o          (tb_bw[c]),
        .timebase_pps_o         (tb_pps[c]),
        .timebase_pps_valid_o   (tb_pps_valid[c]),
        .timebase_pps_index_o   (tb_pps_index[c]),
        .timebase_pps_phase_o   (tb_pps_phase[c]),
        .timebase_pps_count_o   (tb_pps_count[c])
    );
  end

  for (genvar s = 0; s < STREAMS; s++) begin : g_stream
    logic [CAPTURE_ADDR_W-1:0] lane_addr[LANES];
    hoh_capture_word_t lane_data[LANES];

    hoh_ingress u_ingress (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .soft_reset_i            (soft_reset[s/2]),
        .enable_i                (carrier_enable[s/2]),
        .s_axis_tvalid_i         (tvalid[s]),
        .s_axis_tready_o         (tready[s]),
        .s_axis_tdata_i          (tdata[s]),
        .s_axis_tuser_i          (tuser[s]),
        .timebase_start_i        (tb_start[s/2]),
        .timebase_running_i      (tb_running[s/2]),
        .timebase_tick_i         (tb_tick[s/2]),
        .timebase_index_i        (tb_index[s/2]),
        .ingress_beat_o          (beat[s]),
        .ingress_sample_valid_o  (sample_valid[s]),
        .ingress_sample_index_o  (sample_index[s]),
        .ingress_sample_word_o   (sample_word[s]),
        .ingress_gap_count_o     (gap_count[s]),
        .ingress_overrun_count_o (overrun_count[s]),
        .ingress_overflow_count_o(overflow_count[s]),
        .ingress_discard_count_o (discard_count[s])
    );

    assign lane_addr[0]  = rd_addr[s][0];
    assign lane_addr[1]  = rd_addr[s][1];
    assign rd_data[s][0] = lane_data[0];
    assign rd_data[s][1] = lane_data[1];

    hoh_capture_ram u_capture (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .stop_i                (soft_reset[s/2] || !tb_running[s/2]),
        .ingress_sample_valid_i(sample_valid[s]),
        .ingress_sample_index_i(sample_index[s][CAPTURE_ADDR_W-1:0]),
        .ingress_sample_word_i (sample_word[s]),
        .rd_en_i               (rd_en[s]),
        .rd_addr_i             (lane_addr),
        .rd_data_o             (lane_data),
        .rd_valid_o            (rd_valid[s])
    );
  end

  // bandwidth facts written out for the model
  function automatic int unsigned model_half(hoh_bw_e bw);
    case (bw)
      BW_1M4:  return 88;
      BW_3M:   return 44;
      BW_5M:   return 22;
      BW_10M:  return 11;
      BW_15M:  return 7;
      default: return 5;
    endcase
  endfunction

  // cycles per block of samples; 15 MHz is 44 cycles per 3 samples
  function automatic int unsigned model_block_cycles(hoh_bw_e bw);
    case (bw)
      BW_1M4:  return 176;
      BW_3M:   return 88;
      BW_5M:   return 44;
      BW_10M:  return 22;
      BW_15M:  return 44;
      default: return 11;
    endcase
  endfunction

  function automatic int unsigned model_block_samples(hoh_bw_e bw);
    return (bw == BW_15M) ? 3 : 1;
  endfunction

  function automatic longint unsigned model_samples_per_ms(hoh_bw_e bw);
    case (bw)
      BW_1M4:  return 1920;
      BW_3M:   return 3840;
      BW_5M:   return 7680;
      BW_10M:  return 15360;
      BW_15M:  return 23040;
      default: return 30720;
    endcase
  endfunction

  // tolerated jitter, half a period less one cycle, rounded down
  function automatic int model_jitter_limit(hoh_bw_e bw);
    case (bw)
      BW_1M4:  return 87;
      BW_3M:   return 43;
      BW_5M:   return 21;
      BW_10M:  return 10;
      BW_15M:  return 6;
      default: return 4;
    endcase
  endfunction

  // model state per carrier
  longint cyc = 0;
  bit m_enabled[CARRIERS];
  bit m_running[CARRIERS];
  longint m_c0[CARRIERS];
  hoh_bw_e m_bw[CARRIERS];
  longint unsigned m_preload[CARRIERS];
  bit m_period_end[CARRIERS];
  longint unsigned m_prev_index[CARRIERS];
  bit m_prev_soft[CARRIERS];
  bit m_prev_rst;
  longint m_tick_count[CARRIERS];
  longint m_wrap_count[CARRIERS];

  // model state per stream
  bit m_rec_open[STREAMS];
  int m_rec_count[STREAMS];
  hoh_capture_word_t m_rec_word[STREAMS];
  longint unsigned m_rec_index[STREAMS];
  longint unsigned m_gaps[STREAMS];
  longint unsigned m_overruns[STREAMS];
  longint unsigned m_overflows[STREAMS];
  longint unsigned m_discards[STREAMS];
  longint unsigned m_published[STREAMS];
  longint unsigned m_valid_words[STREAMS];
  sample_t exp_publish[STREAMS][$];
  longint unsigned run_first[STREAMS];
  longint run_count[STREAMS];
  longint run_latest[STREAMS];
  hoh_capture_word_t mem_word[STREAMS][CAPTURE_DEPTH];
  longint unsigned mem_index[STREAMS][CAPTURE_DEPTH];
  bit mem_set[STREAMS][CAPTURE_DEPTH];

  // stimulus queues and reads
  beat_t beats[STREAMS][$];
  sample_t exp_read[STREAMS][LANES][$];
  int reader_mode[STREAMS];
  int reader_left[STREAMS];
  int reader_step[STREAMS];
  longint reader_base[STREAMS];
  bit reader_on[STREAMS];
  longint reads_done[STREAMS];
  longint reads_bypass[STREAMS];
  int read_patterns[STREAMS][5];

  // pps
  longint pps_rises[$];
  capture_t exp_pps[CARRIERS][$];
  capture_t last_pps[CARRIERS];
  bit last_pps_valid[CARRIERS];
  longint pps_seen[CARRIERS];
  bit pps_prev = 1'b0;
  bit pps_hit[CARRIERS][3][256];
  capture_t pps_log[CARRIERS][$];

  // counts taken from the ports alone
  longint dut_ticks[CARRIERS];
  longint dut_wraps[CARRIERS];
  longint dut_wrap_cycle[CARRIERS];
  logic [1:0] next_enable[STREAMS];
  logic [CAPTURE_ADDR_W-1:0] next_address[STREAMS][LANES];

  longint errors = 0;
  longint watchdog_limit = 1_000_000;
  string test_case;

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cyc, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // period of a cycle from the phase-setting beat
  function automatic void model_period(int c, longint cycle, output longint unsigned index,
                                       output int unsigned phase, output int unsigned length);
    longint offset = cycle - m_c0[c] + model_half(m_bw[c]);
    longint block = offset / model_block_cycles(m_bw[c]);
    longint rest = offset % model_block_cycles(m_bw[c]);
    longint k;
    if (m_bw[c] == BW_15M) begin
      if (rest < 15) begin
        k = 0;
        phase = rest;
        length = 15;
      end else if (rest < 30) begin
        k = 1;
        phase = rest - 15;
        length = 15;
      end else begin
        k = 2;
        phase = rest - 30;
        length = 14;
      end
      k += 3 * block;
    end else begin
      k = block;
      phase = rest;
      length = model_block_cycles(m_bw[c]);
    end
    index = (m_preload[c] + longint'(k)) & INDEX_MASK;
  endfunction

  function automatic longint unsigned frame_samples(hoh_bw_e bw);
    return model_samples_per_ms(bw) * 10;
  endfunction

  // one clock edge: compare the cycle that ended, then drive the next
  task automatic step();
    bit rst = !rst_n;
    bit start[CARRIERS];
    bit active[CARRIERS];
    bit tick[CARRIERS];
    longint unsigned index[CARRIERS];
    int unsigned phase[CARRIERS];
    int unsigned length[CARRIERS];
    bit handshake[STREAMS];

    for (int s = 0; s < STREAMS; s++) begin
      handshake[s] = tvalid[s] && tready[s];
    end

    // time base
    for (int c = 0; c < CARRIERS; c++) begin
      bit expect_ready = m_enabled[c] && !soft_reset[c] && !rst;
      for (int s = 2 * c; s < 2 * c + 2; s++) begin
        if (tready[s] !== expect_ready) fail($sformatf("stream %0d tready %0b", s, tready[s]));
      end
      start[c] = m_enabled[c] && !m_running[c] && handshake[2*c] && !rst;
      if (start[c]) m_c0[c] = cyc;
      active[c] = (m_running[c] || start[c]) && !rst;
      tick[c]   = m_period_end[c] && !m_prev_soft[c] && !m_prev_rst && !rst;
      if (tb_tick[c] !== tick[c]) fail($sformatf("carrier %0d tick %0b", c, tb_tick[c]));
      if (tb_start[c] !== start[c]) fail($sformatf("carrier %0d start %0b", c, tb_start[c]));
      if (tb_running[c] !== (m_running[c] && !rst)) fail($sformatf("carrier %0d running", c));
      if (tick[c]) m_tick_count[c]++;
      if (active[c]) begin
        longint unsigned position;
        model_period(c, cyc, index[c], phase[c], length[c]);
        position = ((index[c] - m_preload[c]) & INDEX_MASK) % frame_samples(m_bw[c]);
        if (tb_index[c] !== index[c][INDEX_W-1:0] || tb_phase[c] !== phase[c][7:0])
          fail($sformatf(
               "carrier %0d index %0h phase %0d, expected %0h %0d",
               c,
               tb_index[c],
               tb_phase[c],
               index[c],
               phase[c]
               ));
        if (tb_frame_pos[c] !== position[18:0])
          fail($sformatf(
               "carrier %0d frame position %0d, expected %0d", c, tb_frame_pos[c], position));
        if (tb_frame_wrap[c] !== (tick[c] && position == 0))
          fail($sformatf("carrier %0d frame wrap %0b", c, tb_frame_wrap[c]));
        if (tb_bw[c] !== m_bw[c]) fail($sformatf("carrier %0d bandwidth", c));
        if (tick[c] && position == 0) m_wrap_count[c]++;
      end else if (tb_frame_wrap[c] !== 1'b0) begin
        fail($sformatf("carrier %0d frame wrap while stopped", c));
      end
    end

    // ingress
    for (int s = 0; s < STREAMS; s++) begin
      int c = s / 2;
      if (rst) begin
        exp_publish[s].delete();
        m_rec_open[s] = 0;
        continue;
      end
      if (tick[c] && m_rec_open[s] && !soft_reset[c]) begin
        sample_t sample;
        sample.cycle = cyc + 1;
        sample.index = m_rec_index[s];
        if (m_rec_count[s] == 0) begin
          sample.word = '{invalid: 1'b1, value: '0};
          m_gaps[s]++;
        end else begin
          sample.word = m_rec_word[s];
          if (m_rec_count[s] > 1) sample.word.invalid = 1'b1;
        end
        if (!sample.word.invalid) m_valid_words[s]++;
        exp_publish[s].push_back(sample);
        mem_word[s][sample.index%CAPTURE_DEPTH]  = sample.word;
        mem_index[s][sample.index%CAPTURE_DEPTH] = sample.index;
        mem_set[s][sample.index%CAPTURE_DEPTH]   = 1'b1;
        if (run_count[s] == 0) run_first[s] = sample.index;
        run_count[s]++;
        run_latest[s] = cyc + 1;
        m_rec_open[s] = 0;
      end
      if (active[c] && (tick[c] || start[c])) begin
        m_rec_open[s]  = 1;
        m_rec_count[s] = 0;
        m_rec_index[s] = index[c];
      end
      if (handshake[s]) begin
        if (active[c]) begin
          if (m_rec_count[s] == 0) begin
            m_rec_word[s] = '{invalid: tuser[s][0], value: tdata[s]};
            if (tuser[s][0]) m_overflows[s]++;
          end else begin
            m_overruns[s]++;
          end
          m_rec_count[s]++;
        end else begin
          m_discards[s]++;
        end
      end
    end

    // published samples
    for (int s = 0; s < STREAMS; s++) begin
      bit expected = exp_publish[s].size() > 0 && exp_publish[s][0].cycle == cyc;
      if (sample_valid[s] !== expected) begin
        fail($sformatf("stream %0d sample valid %0b, expected %0b", s, sample_valid[s], expected));
      end else if (expected) begin
        sample_t sample = exp_publish[s].pop_front();
        if (sample_index[s] !== sample.index[INDEX_W-1:0] || sample_word[s] !== sample.word)
          fail($sformatf(
               "stream %0d sample %0h %0h, expected %0h %0h",
               s,
               sample_index[s],
               sample_word[s],
               sample.index,
               sample.word
               ));
        m_published[s]++;
      end
    end

    // pps
    if (pps_raw && !pps_prev) pps_rises.push_back(cyc);
    pps_prev = pps_raw;
    while (pps_rises.size() > 0 && pps_rises[0] + 2 < cyc) void'(pps_rises.pop_front());
    for (int c = 0; c < CARRIERS; c++) begin
      bit expected;
      if (pps_rises.size() > 0 && pps_rises[0] + 2 == cyc && m_running[c] &&
          pps_rises[0] >= m_c0[c] && !soft_reset[c] && !rst)
      begin
        capture_t capture;
        int unsigned length_unused;
        capture.cycle = cyc + 1;
        model_period(c, pps_rises[0], capture.index, capture.phase, length_unused);
        exp_pps[c].push_back(capture);
        pps_log[c].push_back(capture);
        pps_hit[c][((capture.index-m_preload[c])&INDEX_MASK)%3][capture.phase] = 1'b1;
      end
      expected = exp_pps[c].size() > 0 && exp_pps[c][0].cycle == cyc;
      if (rst) begin
        expected = 0;
        exp_pps[c].delete();
      end
      if (tb_pps[c] !== expected) begin
        fail($sformatf("carrier %0d pps pulse %0b, expected %0b", c, tb_pps[c], expected));
      end else if (expected) begin
        capture_t capture = exp_pps[c].pop_front();
        pps_seen[c]++;
        if (tb_pps_index[c][0] !== capture.index[INDEX_W-1:0] ||
            tb_pps_phase[c][0] !== capture.phase[7:0] || tb_pps_count[c] !== pps_seen[c][31:0] ||
            tb_pps_valid[c][0] !== 1'b1)
          fail($sformatf(
               "carrier %0d pps %0h %0d count %0d, expected %0h %0d %0d",
               c,
               tb_pps_index[c][0],
               tb_pps_phase[c][0],
               tb_pps_count[c],
               capture.index,
               capture.phase,
               pps_seen[c]
               ));
        if (last_pps_valid[c] &&
            (tb_pps_index[c][1] !== last_pps[c].index[INDEX_W-1:0] ||
             tb_pps_phase[c][1] !== last_pps[c].phase[7:0] || tb_pps_valid[c][1] !== 1'b1))
          fail($sformatf("carrier %0d older pps %0h %0d", c, tb_pps_index[c][1], tb_pps_phase[c][1]
               ));
        last_pps[c] = capture;
        last_pps_valid[c] = 1'b1;
      end
    end

    // capture reads
    for (int s = 0; s < STREAMS; s++) begin
      for (int l = 0; l < LANES; l++) begin
        bit expected = exp_read[s][l].size() > 0 && exp_read[s][l][0].cycle == cyc;
        if (rst) begin
          exp_read[s][l].delete();
          expected = 0;
        end
        if (rd_valid[s][l] !== expected) begin
          fail($sformatf("stream %0d lane %0d read valid %0b", s, l, rd_valid[s][l]));
        end else if (expected) begin
          sample_t sample = exp_read[s][l].pop_front();
          if (rd_data[s][l] !== sample.word)
            fail($sformatf(
                 "stream %0d lane %0d read of %0h gave %0h, expected %0h",
                 s,
                 l,
                 sample.index,
                 rd_data[s][l],
                 sample.word
                 ));
          reads_done[s]++;
        end
      end
    end

    // next cycle of the model
    for (int c = 0; c < CARRIERS; c++) begin
      bit enable_next = carrier_enable[c] && !soft_reset[c] && !rst;
      if (active[c]) begin
        m_period_end[c] = m_running[c] && phase[c] == length[c] - 1;
      end else begin
        m_period_end[c] = 0;
      end
      if (carrier_enable[c] && !m_enabled[c] && !soft_reset[c] && !rst) begin
        m_bw[c] = carrier_bw[c];
        m_preload[c] = carrier_preload[c];
        pps_seen[c] = 0;
        last_pps_valid[c] = 0;
      end
      m_running[c]   = enable_next && active[c];
      m_enabled[c]   = enable_next;
      m_prev_soft[c] = soft_reset[c];
      if (soft_reset[c] || rst) begin
        for (int s = 2 * c; s < 2 * c + 2; s++) begin
          m_gaps[s] = 0;
          m_overruns[s] = 0;
          m_overflows[s] = 0;
          m_discards[s] = 0;
          m_rec_open[s] = 0;
          run_count[s] = 0;
          exp_publish[s].delete();
        end
        exp_pps[c].delete();
        last_pps_valid[c] = 0;
        pps_seen[c] = 0;
      end
      if (!enable_next) begin
        for (int s = 2 * c; s < 2 * c + 2; s++) run_count[s] = 0;
      end
    end
    m_prev_rst = rst;

    drive(rst);
  endtask

  // source and reader for the next cycle
  task automatic drive(bit rst);
    for (int s = 0; s < STREAMS; s++) begin
      // a source in reset drops the beat it was offering
      if (tvalid[s] && (tready[s] || rst)) void'(beats[s].pop_front());
      if (!(tvalid[s] && !tready[s]) || rst) begin
        while (beats[s].size() > 0 && beats[s][0].cycle < cyc + 1) void'(beats[s].pop_front());
        if (beats[s].size() > 0 && beats[s][0].cycle == cyc + 1) begin
          tvalid[s] <= 1'b1;
          tdata[s]  <= beats[s][0].data;
          tuser[s]  <= beats[s][0].user;
        end else begin
          tvalid[s] <= 1'b0;
          tdata[s]  <= $urandom();
          tuser[s]  <= 1'($urandom());
        end
      end
    end
    for (int s = 0; s < STREAMS; s++) begin
      read_next(s, rst);
    end
  endtask

  task automatic issue_read(int s, int lane, longint position);
    longint unsigned index = (run_first[s] + longint'(position)) & INDEX_MASK;
    int unsigned slot = index % CAPTURE_DEPTH;
    sample_t sample;
    if (!mem_set[s][slot] || mem_index[s][slot] != index)
      $fatal(1, "testbench read of %0h not yet written", index);
    sample.cycle = cyc + 1 + READ_LATENCY;
    sample.index = index;
    sample.word  = mem_word[s][slot];
    exp_read[s][lane].push_back(sample);
    next_enable[s][lane]  = 1'b1;
    next_address[s][lane] = slot[CAPTURE_ADDR_W-1:0];
    if (position == run_count[s] - 1) reads_bypass[s]++;
  endtask

  // read patterns: 0 pairs (i, i+1), 1 cp r(i) then r(i+N), 2 stride-3 pairs, 3 newest, 4 idle
  task automatic read_next(int s, bit rst);
    longint newest = run_count[s] - 1;
    int points = bw_fft_points(m_bw[s/2]);
    next_enable[s] = '0;
    next_address[s][0] = 13'($urandom());
    next_address[s][1] = 13'($urandom());
    if (!reader_on[s] || rst || soft_reset[s/2] || run_count[s] < 64) begin
      reader_left[s] = 0;
    end else begin
      if (reader_left[s] == 0) begin
        longint low = (newest > 6000) ? newest - 6000 : 0;
        reader_mode[s] = $urandom_range(0, 4);
        reader_left[s] = $urandom_range(8, 48);
        reader_step[s] = 0;
        if (reader_mode[s] < 3 && newest < points + 400) reader_mode[s] = 3;
        case (reader_mode[s])
          0: reader_base[s] = low + $urandom_range(0, int'(newest - low - 2 * reader_left[s] - 1));
          1: begin
            int span = newest - low - points - reader_left[s];
            reader_base[s] = low + ((span > 0) ? $urandom_range(0, span) : 0);
          end
          2: reader_base[s] = low + $urandom_range(0, int'(newest - low - 6 * reader_left[s] - 4));
          default: reader_base[s] = 0;
        endcase
        read_patterns[s][reader_mode[s]]++;
      end
      if (reader_mode[s] == 0) begin
        issue_read(s, 0, reader_base[s] + 2 * reader_step[s]);
        issue_read(s, 1, reader_base[s] + 2 * reader_step[s] + 1);
      end else if (reader_mode[s] == 1) begin
        if (reader_step[s] % 2 == 0) issue_read(s, 0, reader_base[s] + reader_step[s] / 2);
        else issue_read(s, 1, reader_base[s] + reader_step[s] / 2 + points);
      end else if (reader_mode[s] == 2) begin
        issue_read(s, 0, reader_base[s] + 6 * reader_step[s]);
        issue_read(s, 1, reader_base[s] + 6 * reader_step[s] + 3);
      end else if (reader_mode[s] == 3) begin
        // the newest sample in the cycle it is published, then from the write buffer
        if (run_latest[s] == cyc + 1) begin
          issue_read(s, reader_step[s] % 2, newest);
          issue_read(s, 1 - reader_step[s] % 2, newest - 1);
        end else if (run_latest[s] == cyc) begin
          issue_read(s, reader_step[s] % 2, newest);
        end
      end
      reader_step[s]++;
      reader_left[s]--;
    end
    rd_en[s] <= next_enable[s];
    rd_addr[s][0] <= next_address[s][0];
    rd_addr[s][1] <= next_address[s][1];
  endtask

  always @(posedge clk) begin
    step();
    for (int c = 0; c < CARRIERS; c++) begin
      if (tb_tick[c] === 1'b1) dut_ticks[c]++;
      if (tb_frame_wrap[c] === 1'b1) begin
        dut_wraps[c]++;
        dut_wrap_cycle[c] = cyc;
      end
    end
    cyc <= cyc + 1;
  end

  // watchdog
  always @(posedge clk) begin
    if (cyc > watchdog_limit)
      $fatal(1, "watchdog: %0s still running after %0d cycles", test_case, cyc);
  end

  // stimulus helpers
  task automatic wait_cycles(longint n);
    repeat (n) @(posedge clk);
  endtask

  // beats for n samples, nominal arrivals from cycle first
  task automatic schedule(int s, longint first, int samples, hoh_bw_e bw, int jitter,
                          int jitter_mode, int drop_per_mille, int extra_per_mille,
                          int overflow_per_mille);
    longint last = (beats[s].size() > 0) ? beats[s][$].cycle : -1;
    for (int k = 0; k < samples; k++) begin
      longint nominal = first + (longint'(k) * model_block_cycles(bw)) / model_block_samples(bw);
      int offset;
      beat_t b;
      case (jitter_mode)
        0: offset = 0;
        1: offset = $urandom_range(0, 2 * jitter) - jitter;
        default: offset = ($urandom_range(0, 1) == 1) ? jitter : -jitter;
      endcase
      if (k == 0) offset = 0;
      if (k > 0 && $urandom_range(0, 999) < drop_per_mille) continue;
      b.cycle = nominal + offset;
      if (b.cycle <= last) b.cycle = last + 1;
      b.data = $urandom();
      b.user = $urandom_range(0, 999) < overflow_per_mille;
      beats[s].push_back(b);
      last = b.cycle;
      if ($urandom_range(0, 999) < extra_per_mille) begin
        b.cycle = last + 1 + $urandom_range(0, 2);
        b.data  = $urandom();
        b.user  = 1'b0;
        beats[s].push_back(b);
        last = b.cycle;
      end
    end
  endtask

  task automatic start_carrier(int c, hoh_bw_e bw, longint unsigned preload);
    carrier_bw[c] <= bw;
    carrier_preload[c] <= preload[INDEX_W-1:0];
    carrier_enable[c] <= 1'b1;
  endtask

  task automatic settle();
    foreach (beats[s]) beats[s].delete();
    for (int s = 0; s < STREAMS; s++) reader_on[s] = 0;
    wait_cycles(400);
  endtask

  task automatic check_counters(string where);
    wait_cycles(4);
    for (int s = 0; s < STREAMS; s++) begin
      if (gap_count[s] !== m_gaps[s][31:0] || overrun_count[s] !== m_overruns[s][31:0] ||
          overflow_count[s] !== m_overflows[s][31:0] || discard_count[s] !== m_discards[s][31:0])
        fail($sformatf(
             "%s: stream %0d counters %0d %0d %0d %0d, expected %0d %0d %0d %0d",
             where,
             s,
             gap_count[s],
             overrun_count[s],
             overflow_count[s],
             discard_count[s],
             m_gaps[s],
             m_overruns[s],
             m_overflows[s],
             m_discards[s]
             ));
    end
  endtask

  function automatic string bw_name(hoh_bw_e bw);
    case (bw)
      BW_1M4:  return "1.4 MHz";
      BW_3M:   return "3 MHz";
      BW_5M:   return "5 MHz";
      BW_10M:  return "10 MHz";
      BW_15M:  return "15 MHz";
      default: return "20 MHz";
    endcase
  endfunction

  `include "tb_frontend_cases.svh"

  initial begin
    foreach (tvalid[s]) begin
      tvalid[s] = 1'b0;
      tdata[s] = '0;
      tuser[s] = '0;
      rd_en[s] = '0;
      rd_addr[s][0] = '0;
      rd_addr[s][1] = '0;
    end
    foreach (carrier_bw[c]) begin
      carrier_bw[c] = BW_20M;
      carrier_preload[c] = '0;
    end
    #0.2 rst_n = 1'b0;
    if (!$value$plusargs("case=%s", test_case)) $fatal(1, "no +case given");
    wait_cycles(3);
    rst_n <= 1'b1;
    wait_cycles(2);
    run_case(test_case);
    wait_cycles(50);
    check_counters("end");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
