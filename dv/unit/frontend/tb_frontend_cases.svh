localparam hoh_bw_e ALL_BW[6] = '{BW_1M4, BW_3M, BW_5M, BW_10M, BW_15M, BW_20M};
localparam longint CYCLES_PER_MS = 337_920;
localparam longint CYCLES_PER_FRAME = 3_379_200;

// whole-stream traffic on both antennas of a carrier
task automatic traffic(int c, longint first, int samples, hoh_bw_e bw, int jitter_mode, int jitter,
                       int drop, int extra, int overflow);
  schedule(2 * c, first, samples, bw, jitter, jitter_mode, drop, extra, overflow);
  schedule(2 * c + 1, first, samples, bw, jitter, jitter_mode, drop, extra, overflow);
endtask

task automatic stop_carriers();
  foreach (beats[s]) beats[s].delete();
  for (int s = 0; s < STREAMS; s++) reader_on[s] = 0;
  wait_cycles(200);
  carrier_enable <= '0;
  wait_cycles(10);
endtask

function automatic longint samples_cycles(hoh_bw_e bw, int samples);
  return (longint'(samples) * model_block_cycles(bw)) / model_block_samples(bw);
endfunction

// tick count over one millisecond at every bandwidth
task automatic case_tick();
  watchdog_limit = 2_200_000;
  foreach (ALL_BW[i]) begin
    longint ticks_start;
    start_carrier(0, ALL_BW[i], 64'h1000 * i);
    start_carrier(1, ALL_BW[5-i], 64'h2000 * i);
    wait_cycles(4);
    schedule(0, cyc + 5, 1, ALL_BW[i], 0, 0, 0, 0, 0);
    schedule(2, cyc + 9, 1, ALL_BW[5-i], 0, 0, 0, 0, 0);
    wait_cycles(40);
    ticks_start = dut_ticks[0];
    wait_cycles(CYCLES_PER_MS);
    if (dut_ticks[0] - ticks_start != model_samples_per_ms(ALL_BW[i]))
      fail($sformatf(
           "%s: %0d ticks in 1 ms, expected %0d",
           bw_name(
               ALL_BW[i]
           ),
           dut_ticks[0] - ticks_start,
           model_samples_per_ms(
               ALL_BW[i]
           )
           ));
    else
      $display(
          "%s: %0d ticks in %0d cycles",
          bw_name(
              ALL_BW[i]
          ),
          dut_ticks[0] - ticks_start,
          CYCLES_PER_MS
      );
    stop_carriers();
  end
endtask

// one 10 ms frame counted from the phase-setting beat
task automatic case_frame();
  longint first[CARRIERS];
  watchdog_limit = 3_500_000;
  start_carrier(0, BW_20M, 64'h5);
  start_carrier(1, BW_1M4, 64'hffff_0000_0000);
  wait_cycles(4);
  first[0] = cyc + 5;
  first[1] = cyc + 17;
  schedule(0, first[0], 1, BW_20M, 0, 0, 0, 0, 0);
  schedule(2, first[1], 1, BW_1M4, 0, 0, 0, 0, 0);
  wait_cycles(CYCLES_PER_FRAME + 300);
  for (int c = 0; c < CARRIERS; c++) begin
    longint expected = first[c] - model_half(m_bw[c]) + CYCLES_PER_FRAME;
    if (dut_wraps[c] != 1 || dut_wrap_cycle[c] != expected)
      fail($sformatf(
           "carrier %0d: %0d frame wraps, last at %0d, expected one at %0d",
           c,
           dut_wraps[c],
           dut_wrap_cycle[c],
           expected
           ));
  end
  stop_carriers();
endtask

function automatic longint unsigned errors_seen(int s);
  return m_gaps[s] + m_overruns[s];
endfunction

// jitter at the tolerance edge, then one cycle beyond it
task automatic case_jitter();
  watchdog_limit = 600_000;
  foreach (ALL_BW[i]) begin
    longint unsigned errors_start[STREAMS];
    longint unsigned errors_beyond;
    int limit = model_jitter_limit(ALL_BW[i]);
    longint first;
    for (int s = 0; s < STREAMS; s++) errors_start[s] = errors_seen(s);
    start_carrier(0, ALL_BW[i], 64'h10_0000 * i);
    start_carrier(1, ALL_BW[i], 64'h20_0000 * i);
    wait_cycles(4);
    first = cyc + 8;
    traffic(0, first, 300, ALL_BW[i], 2, limit, 0, 0, 0);
    traffic(1, first, 300, ALL_BW[i], 1, limit, 0, 0, 0);
    traffic(0, first + samples_cycles(ALL_BW[i], 300), 300, ALL_BW[i], 2, limit + 1, 0, 0, 0);
    traffic(1, first + samples_cycles(ALL_BW[i], 300), 300, ALL_BW[i], 2, limit + 1, 0, 0, 0);

    // the last edge period closes before the first beat beyond it arrives
    wait_cycles(first + samples_cycles(ALL_BW[i], 300) - model_half(ALL_BW[i]) - cyc);
    for (int s = 0; s < STREAMS; s++) begin
      if (errors_seen(s) != errors_start[s])
        fail($sformatf(
             "%s stream %0d: jitter of %0d cycles was not tolerated", bw_name(ALL_BW[i]), s, limit
             ));
    end
    check_counters("jitter at the edge");

    // the pps count starts again with every start of the carrier
    pps_pulse_at(cyc + 5);
    wait_cycles(first + samples_cycles(ALL_BW[i], 600) - model_half(ALL_BW[i]) - cyc);
    check_counters("jitter beyond the edge");
    errors_beyond = 0;
    for (int s = 0; s < STREAMS; s++) errors_beyond += errors_seen(s) - errors_start[s];
    $display("%s: jitter %0d tolerated, %0d beyond gave %0d gaps and overruns", bw_name(ALL_BW[i]),
             limit, limit + 1, errors_beyond);
    // 20 MHz has half a cycle of margin on each side, so one cycle more still fits
    if (ALL_BW[i] != BW_20M && errors_beyond == 0)
      fail($sformatf("%s: jitter beyond the edge gave no error", bw_name(ALL_BW[i])));
    stop_carriers();
  end
endtask

// gaps, overruns, overflow flags and early antenna 1 beats
task automatic case_faults();
  watchdog_limit = 900_000;
  start_carrier(0, BW_5M, 64'h1234_5678);
  start_carrier(1, BW_20M, 64'h8765_4321);
  wait_cycles(4);
  schedule(1, cyc + 6, 20, BW_5M, 0, 0, 0, 0, 0);
  schedule(3, cyc + 6, 20, BW_20M, 0, 0, 0, 0, 0);
  schedule(0, cyc + 6 + samples_cycles(BW_5M, 20), 4000, BW_5M, 21, 1, 30, 30, 20);
  schedule(1, cyc + 6 + samples_cycles(BW_5M, 20), 4000, BW_5M, 21, 1, 30, 30, 20);
  schedule(2, cyc + 6 + samples_cycles(BW_20M, 20), 8000, BW_20M, 4, 1, 30, 30, 20);
  schedule(3, cyc + 6 + samples_cycles(BW_20M, 20), 8000, BW_20M, 4, 1, 30, 30, 20);
  for (int s = 0; s < STREAMS; s++) reader_on[s] = 1;
  wait_cycles(samples_cycles(BW_20M, 4000));
  check_counters("mid traffic");
  wait_cycles(samples_cycles(BW_5M, 4100) - samples_cycles(BW_20M, 4000));
  for (int s = 0; s < STREAMS; s++) begin
    if (m_gaps[s] == 0 || m_overruns[s] == 0 || m_overflows[s] == 0)
      fail($sformatf("stream %0d saw no gap, overrun or overflow", s));
    if (s % 2 == 1 && m_discards[s] == 0) fail($sformatf("stream %0d discarded nothing", s));
  end
  check_counters("after traffic");
endtask

// pps at every cycle phase of the period, 15 MHz and 1.4 MHz
task automatic case_pps();
  longint first;
  watchdog_limit = 300_000;
  start_carrier(0, BW_15M, 64'h7_0000);
  start_carrier(1, BW_1M4, 64'h9_0000);
  wait_cycles(4);
  first = cyc + 10;
  traffic(0, first, 3000, BW_15M, 1, 6, 0, 0, 0);
  traffic(1, first + 1, 250, BW_1M4, 1, 87, 0, 0, 0);

  // edges that rose before the first beat are ignored
  pps_pulse_at(first - 3);
  pps_pulse_at(first - 1);
  pps_pulse_at(first + 1);
  wait_cycles(10);
  if (pps_log[0].size() != 1 || pps_log[1].size() != 1)
    fail($sformatf(
         "%0d and %0d captures at the first beat, expected one each",
         pps_log[0].size(),
         pps_log[1].size()
         ));
  wait_cycles(200);
  for (int p = 0; p < 180; p++) begin
    pps_raw <= 1'b1;
    wait_cycles(1 + p % 7);
    pps_raw <= 1'b0;
    wait_cycles(176 - p % 7);
  end
  wait_cycles(20);
  for (int phase = 0; phase < 176; phase++) begin
    if (!(pps_hit[1][0][phase] || pps_hit[1][1][phase] || pps_hit[1][2][phase]))
      fail($sformatf("1.4 MHz phase %0d not captured", phase));
  end
  for (int k = 0; k < 3; k++) begin
    for (int phase = 0; phase < ((k == 2) ? 14 : 15); phase++) begin
      if (!pps_hit[0][k][phase])
        fail($sformatf("15 MHz period %0d of 3 phase %0d not captured", k, phase));
    end
  end
  if (pps_seen[0] != 181 || pps_seen[1] != 181)
    fail($sformatf("pps captures %0d and %0d, expected 181", pps_seen[0], pps_seen[1]));
  stop_carriers();
endtask

// raw pps high for the one cycle given
task automatic pps_pulse_at(longint rise);
  wait_cycles(rise - 1 - cyc);
  pps_raw <= 1'b1;
  wait_cycles(1);
  pps_raw <= 1'b0;
endtask

function automatic bit pps_logged(int c, longint unsigned index, int unsigned phase);
  for (int k = 0; k < pps_log[c].size(); k++) begin
    if (pps_log[c][k].index == index && pps_log[c][k].phase == phase) return 1'b1;
  end
  return 1'b0;
endfunction

// preload just below 2^48, pps around the wrap
task automatic case_wrap();
  longint wrap_cycle;
  longint unsigned last_index = INDEX_MASK;
  watchdog_limit = 200_000;
  start_carrier(0, BW_20M, last_index - 399);
  start_carrier(1, BW_10M, last_index - 99);
  wait_cycles(4);
  traffic(0, cyc + 6, 9000, BW_20M, 1, 4, 5, 5, 5);
  traffic(1, cyc + 6, 4500, BW_10M, 1, 10, 5, 5, 5);
  for (int s = 0; s < STREAMS; s++) reader_on[s] = 1;
  wait_cycles(40);

  // index 0 opens on carrier 0 at wrap_cycle
  wrap_cycle = m_c0[0] - model_half(BW_20M) + 400 * 11;
  pps_pulse_at(wrap_cycle - 13);
  pps_pulse_at(wrap_cycle - 1);
  pps_pulse_at(wrap_cycle + 1);
  pps_pulse_at(wrap_cycle + 11);
  wait_cycles(samples_cycles(BW_20M, 9000) - 400 * 11);
  if (!pps_logged(
          0, last_index - 1, 9
      ) || !pps_logged(
          0, last_index, 10
      ) || !pps_logged(
          0, 0, 1
      ) || !pps_logged(
          0, 1, 0
      ))
    fail("pps captures around the wrap missing");
  if (run_count[0] < 8500 || run_count[2] < 4000) fail("traffic did not run through the wrap");
  check_counters("after the wrap");
endtask

// reset in mid-traffic, then a beat in the first cycle after it
task automatic case_reset();
  longint release_cycle;
  watchdog_limit = 300_000;
  start_carrier(0, BW_20M, 64'h100);
  start_carrier(1, BW_3M, 64'h200);
  wait_cycles(4);
  traffic(0, cyc + 6, 6000, BW_20M, 1, 4, 10, 10, 10);
  traffic(1, cyc + 6, 700, BW_3M, 1, 43, 10, 10, 10);
  for (int s = 0; s < STREAMS; s++) reader_on[s] = 1;
  wait_cycles(30_000 + $urandom_range(0, 100));
  @(negedge clk) rst_n = 1'b0;
  foreach (beats[s]) beats[s].delete();
  wait_cycles(2);
  release_cycle = cyc + 2;
  traffic(0, release_cycle, 2000, BW_20M, 0, 0, 0, 0, 0);
  traffic(1, release_cycle + 50, 200, BW_3M, 0, 0, 0, 0, 0);
  wait_cycles(1);
  rst_n <= 1'b1;
  wait_cycles(4);
  if (m_c0[0] != release_cycle + 1)
    fail($sformatf(
         "first beat after reset accepted at %0d, expected %0d", m_c0[0], release_cycle + 1));
  check_counters("after reset");
  wait_cycles(samples_cycles(BW_20M, 2000));
  check_counters("after traffic");
endtask

// soft reset of one carrier while the other runs on
task automatic case_soft_reset();
  watchdog_limit = 400_000;
  start_carrier(0, BW_10M, 64'h300);
  start_carrier(1, BW_20M, 64'h400);
  wait_cycles(4);
  traffic(0, cyc + 6, 6000, BW_10M, 1, 10, 10, 10, 10);
  traffic(1, cyc + 6, 12000, BW_20M, 1, 4, 10, 10, 10);
  for (int s = 0; s < STREAMS; s++) reader_on[s] = 1;
  for (int c = 0; c < CARRIERS; c++) begin
    longint published_other;
    wait_cycles(40_000 + $urandom_range(0, 100));
    published_other = m_published[2*(1-c)];
    soft_reset[c] <= 1'b1;
    wait_cycles(1 + c * 3);
    soft_reset[c] <= 1'b0;
    wait_cycles(2);
    check_counters("after soft reset");
    wait_cycles(5000);
    if (m_published[2*(1-c)] - published_other < 5000 / 22)
      fail($sformatf("carrier %0d stalled by the other's soft reset", 1 - c));
  end
  wait_cycles(10_000);
  check_counters("after traffic");
endtask

// reads of pairs, cp and stride-3 patterns racing the ingress writes
task automatic case_capture();
  watchdog_limit = 400_000;
  start_carrier(0, BW_20M, 64'h1_0000_0000);
  start_carrier(1, BW_15M, 64'h7_0000_1000);
  wait_cycles(4);
  traffic(0, cyc + 6, 20_000, BW_20M, 1, 4, 5, 5, 5);
  traffic(1, cyc + 6, 20_000, BW_15M, 1, 6, 5, 5, 5);
  for (int s = 0; s < STREAMS; s++) reader_on[s] = 1;
  wait_cycles(samples_cycles(BW_20M, 20_000));
  for (int s = 0; s < STREAMS; s++) begin
    $display("stream %0d: %0d reads, %0d of the newest sample, patterns %0d %0d %0d %0d", s,
             reads_done[s], reads_bypass[s], read_patterns[s][0], read_patterns[s][1],
             read_patterns[s][2], read_patterns[s][3]);
    if (run_count[s] < 8192 + 2048) fail($sformatf("stream %0d did not wrap the store", s));
    for (int p = 0; p < 4; p++) begin
      if (read_patterns[s][p] == 0) fail($sformatf("stream %0d read pattern %0d unused", s, p));
    end
  end
endtask

task automatic run_case(string name);
  case (name)
    "tick": case_tick();
    "frame": case_frame();
    "jitter": case_jitter();
    "faults": case_faults();
    "pps": case_pps();
    "wrap": case_wrap();
    "reset": case_reset();
    "soft_reset": case_soft_reset();
    "capture": case_capture();
    default: $fatal(1, "unknown case %s", name);
  endcase
endtask
