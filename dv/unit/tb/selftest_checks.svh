typedef struct {
  longint unsigned value[24];
} record_values_t;

// record fields in header order, with their word, shift and mask from the register header
localparam int FIELDS = 24;

function automatic void field_layout(int field, output int word, output int shift, output longint unsigned mask);
  case (field)
    0: begin word = HOH_REC_SEQ_NUMBER_WORD; shift = HOH_REC_SEQ_NUMBER_SHIFT; mask = HOH_REC_SEQ_NUMBER_MASK; end
    1: begin word = HOH_REC_CELL_ID_WORD; shift = HOH_REC_CELL_ID_SHIFT; mask = HOH_REC_CELL_ID_MASK; end
    2: begin word = HOH_REC_CARRIER_WORD; shift = HOH_REC_CARRIER_SHIFT; mask = HOH_REC_CARRIER_MASK; end
    3: begin word = HOH_REC_ENTRY_WORD; shift = HOH_REC_ENTRY_SHIFT; mask = HOH_REC_ENTRY_MASK; end
    4: begin word = HOH_REC_SLOT_WORD; shift = HOH_REC_SLOT_SHIFT; mask = HOH_REC_SLOT_MASK; end
    5: begin word = HOH_REC_LOCK_WORD; shift = HOH_REC_LOCK_SHIFT; mask = HOH_REC_LOCK_MASK; end
    6: begin word = HOH_REC_EXTENDED_CP_WORD; shift = HOH_REC_EXTENDED_CP_SHIFT; mask = HOH_REC_EXTENDED_CP_MASK; end
    7: begin word = HOH_REC_TDD_WORD; shift = HOH_REC_TDD_SHIFT; mask = HOH_REC_TDD_MASK; end
    8: begin word = HOH_REC_FLAGS_WORD; shift = HOH_REC_FLAGS_SHIFT; mask = HOH_REC_FLAGS_MASK; end
    9: begin word = HOH_REC_BW_WORD; shift = HOH_REC_BW_SHIFT; mask = HOH_REC_BW_MASK; end
    10: begin word = HOH_REC_FRAME_START_WORD; shift = HOH_REC_FRAME_START_SHIFT; mask = HOH_REC_FRAME_START_MASK; end
    11: begin word = HOH_REC_FRAME_FRAC_WORD; shift = HOH_REC_FRAME_FRAC_SHIFT; mask = HOH_REC_FRAME_FRAC_MASK; end
    12: begin word = HOH_REC_PPS_COUNT_WORD; shift = HOH_REC_PPS_COUNT_SHIFT; mask = HOH_REC_PPS_COUNT_MASK; end
    13: begin word = HOH_REC_PPS_PHASE_WORD; shift = HOH_REC_PPS_PHASE_SHIFT; mask = HOH_REC_PPS_PHASE_MASK; end
    14: begin word = HOH_REC_PPS_OFFSET_WORD; shift = HOH_REC_PPS_OFFSET_SHIFT; mask = HOH_REC_PPS_OFFSET_MASK; end
    15: begin word = HOH_REC_FREQ_OFFSET_WORD; shift = HOH_REC_FREQ_OFFSET_SHIFT; mask = HOH_REC_FREQ_OFFSET_MASK; end
    16: begin word = HOH_REC_FREQ_WORD_WORD; shift = HOH_REC_FREQ_WORD_SHIFT; mask = HOH_REC_FREQ_WORD_MASK; end
    17: begin word = HOH_REC_RS_POWER_WORD; shift = HOH_REC_RS_POWER_SHIFT; mask = HOH_REC_RS_POWER_MASK; end
    18: begin word = HOH_REC_NOISE_WORD; shift = HOH_REC_NOISE_SHIFT; mask = HOH_REC_NOISE_MASK; end
    19: begin word = HOH_REC_SINR_WORD; shift = HOH_REC_SINR_SHIFT; mask = HOH_REC_SINR_MASK; end
    20: begin word = HOH_REC_DELAY_SPREAD_WORD; shift = HOH_REC_DELAY_SPREAD_SHIFT; mask = HOH_REC_DELAY_SPREAD_MASK; end
    21: begin word = HOH_REC_TIMING_ERROR_WORD; shift = HOH_REC_TIMING_ERROR_SHIFT; mask = HOH_REC_TIMING_ERROR_MASK; end
    22: begin word = HOH_REC_FREQ_ERROR_WORD; shift = HOH_REC_FREQ_ERROR_SHIFT; mask = HOH_REC_FREQ_ERROR_MASK; end
    default: begin word = HOH_REC_LAST_INDEX_WORD; shift = HOH_REC_LAST_INDEX_SHIFT; mask = HOH_REC_LAST_INDEX_MASK; end
  endcase
endfunction

function automatic void pack_record(record_values_t values, output logic [63:0] words[8]);
  int word;
  int shift;
  longint unsigned mask;
  for (int n = 0; n < 8; n++) words[n] = '0;
  for (int field = 0; field < FIELDS; field++) begin
    field_layout(field, word, shift, mask);
    words[word] |= (64'(values.value[field]) & mask) << shift;
  end
endfunction

// what the scoreboard's decoder made of a record, in the same field order
function automatic record_values_t decoded_values(hoh_record record);
  record_values_t values;
  hoh_record_t f;
  f = record.fields;
  values.value[0] = f.w0.seq_number;
  values.value[1] = f.w0.cell_id;
  values.value[2] = f.w0.carrier;
  values.value[3] = f.w0.entry;
  values.value[4] = f.w0.slot;
  values.value[5] = f.w0.lock;
  values.value[6] = f.w0.extended_cp;
  values.value[7] = f.w0.tdd;
  values.value[8] = f.w0.flags;
  values.value[9] = f.w0.bw;
  values.value[10] = f.w1.frame_start;
  values.value[11] = f.w1.frame_frac;
  values.value[12] = f.w2.pps_count;
  values.value[13] = f.w2.pps_phase;
  values.value[14] = 64'(f.w3.pps_offset) & HOH_REC_PPS_OFFSET_MASK;
  values.value[15] = 64'(f.w4.freq_offset) & HOH_REC_FREQ_OFFSET_MASK;
  values.value[16] = f.w4.freq_word;
  values.value[17] = 64'(f.w5.rs_power) & HOH_REC_RS_POWER_MASK;
  values.value[18] = 64'(f.w5.noise) & HOH_REC_NOISE_MASK;
  values.value[19] = 64'(f.w5.sinr) & HOH_REC_SINR_MASK;
  values.value[20] = f.w5.delay_spread;
  values.value[21] = 64'(f.w6.timing_error) & HOH_REC_TIMING_ERROR_MASK;
  values.value[22] = 64'(f.w6.freq_error) & HOH_REC_FREQ_ERROR_MASK;
  values.value[23] = f.w7.last_index;
  return values;
endfunction

// a random record that keeps the flag rules
function automatic record_values_t random_record(int seq, longint unsigned last_index);
  record_values_t values;
  bit measured;
  bit pps_valid;
  int rs_power;
  int noise;
  for (int field = 0; field < FIELDS; field++) values.value[field] = {$urandom, $urandom};
  measured = $urandom_range(3, 0) != 0;
  pps_valid = $urandom_range(1, 0);
  values.value[0] = seq;
  values.value[2] = 0;
  values.value[4] = $urandom_range(19, 0);
  values.value[8] = measured ? ((1 << REC_FLAG_TIMING_VALID) | (1 << REC_FLAG_FREQ_VALID))
                             : ((1 << REC_FLAG_NO_MEAS) | ($urandom_range(1, 0) << REC_FLAG_INVALID));
  if (pps_valid) values.value[8] |= 1 << REC_FLAG_PPS_VALID;
  else begin
    values.value[12] = 0;
    values.value[13] = 0;
    values.value[14] = 0;
  end
  values.value[9] = BW_20M;
  if (measured) begin
    rs_power = $urandom_range(6000, 0) - 3000;
    noise = $urandom_range(6000, 0) - 4000;
    values.value[17] = 64'(rs_power) & 64'hffff;
    values.value[18] = 64'(noise) & 64'hffff;
    values.value[19] = 64'(rs_power - noise) & 64'hffff;
  end else begin
    values.value[17] = 16'h8000;
    values.value[18] = 16'h8000;
    values.value[19] = 16'h8000;
    values.value[20] = 0;
    values.value[21] = 0;
    values.value[22] = 0;
  end
  values.value[23] = last_index;
  for (int field = 0; field < FIELDS; field++) begin
    int word;
    int shift;
    longint unsigned mask;
    field_layout(field, word, shift, mask);
    values.value[field] &= mask;
  end
  return values;
endfunction

// an AXI4 write master that follows the port rules, except where told not to
task automatic issue_burst(logic [39:0] address, logic [63:0] words[8], longint at_cycle, int bad_strobe_beat,
                           output hoh_axi_resp_e resp);
  while (axi.master_cb.cycle < at_cycle - 1) @(axi.master_cb);
  axi.master_cb.awvalid <= 1'b1;
  axi.master_cb.awid <= '0;
  axi.master_cb.awaddr <= address;
  axi.master_cb.awlen <= 8'd7;
  axi.master_cb.awsize <= 3'd3;
  axi.master_cb.awburst <= 2'b01;
  axi.master_cb.awlock <= 1'b0;
  axi.master_cb.awcache <= 4'b0011;
  axi.master_cb.awprot <= 3'b000;
  axi.master_cb.awqos <= 4'd0;
  do @(axi.master_cb); while (!axi.master_cb.awready);
  axi.master_cb.awvalid <= 1'b0;
  for (int beat = 0; beat < 8; beat++) begin
    axi.master_cb.wvalid <= 1'b1;
    axi.master_cb.wdata <= words[beat];
    axi.master_cb.wstrb <= (beat == bad_strobe_beat) ? 8'h7f : 8'hff;
    axi.master_cb.wlast <= (beat == 7);
    do @(axi.master_cb); while (!axi.master_cb.wready);
    axi.master_cb.wvalid <= 1'b0;
    if (beat < 7) repeat ($urandom_range(1, 0)) @(axi.master_cb);
  end
  while (!axi.master_cb.bvalid) @(axi.master_cb);
  resp = hoh_axi_resp_e'(axi.master_cb.bresp);
endtask

task automatic check_reset();
  hoh_axi_resp_e resp;
  logic [31:0] data;
  responder_ready_percent = 100;
  reset.reset(6, 40);
  void'(hoh_tb_log::check(pins.cb.cycle == reset.first_cycle - 1, "reset_driver", "reset returned late"));
  bus.write_in_cycle(reset.first_cycle, 'h010, 32'h1234_5678, resp);
  void'(hoh_tb_log::check(resp == AXI_OKAY, "axil_first_cycle", "first write not OKAY"));
  void'(hoh_tb_log::check(first_running_cycle == reset.first_cycle, "reset_driver",
                          $sformatf("responder runs from cycle %0d, driver says %0d", first_running_cycle,
                                    reset.first_cycle)));
  bus.expect_read('h010, 32'h1234_5678);

  // reset with a read in flight, then again an access in the first cycle
  responder_ready_percent = 30;
  fork
    bus.read('h010, data, resp);
  join_none
  repeat (2) @(pins.cb);
  responder_ready_percent = 100;
  reset.reset(5, 70);
  bus.write_in_cycle(reset.first_cycle, 'h014, 32'h0bad_cafe, resp);
  void'(hoh_tb_log::check(resp == AXI_OKAY, "axil_first_cycle", "write after the second reset not OKAY"));
  bus.expect_read('h014, 32'h0bad_cafe);
endtask

task automatic check_registers();
  logic [31:0] expected[REGISTERS];
  bit written[REGISTERS];
  int index;
  logic [31:0] value;
  bit matched;
  responder_ready_percent = 60;
  bus.max_delay = 4;
  for (int n = 0; n < REGISTERS; n++) written[n] = 1'b0;
  bus.write_ok(8, 32'h0000_0808);
  expected[2] = 32'h0000_0808;
  written[2] = 1'b1;
  for (int n = 0; n < 48; n++) begin
    do index = $urandom_range(REGISTERS - 1, 0);
    while (4 * index == SLVERR_OFFSET || 4 * index == COUNTER_OFFSET);
    if ($urandom_range(1, 0) || !written[index]) begin
      value = $urandom;
      bus.write_ok(4 * index, value);
      expected[index] = value;
      written[index] = 1'b1;
    end else bus.expect_read(4 * index, expected[index]);
  end

  // refused accesses
  bus.expect_write_slverr(SLVERR_OFFSET, 32'h1);
  bus.expect_read_slverr(SLVERR_OFFSET);
  bus.expect_write_slverr('h400, 32'h1);
  bus.expect_read_slverr('hff000);
  bus.expect_write_slverr(8, 32'h5, 4'b0011);
  bus.expect_read(8, expected[2]);

  // a write and a read at once
  fork
    bus.write_ok(12, 32'hc0de_0012);
    bus.expect_read(8, expected[2]);
  join
  bus.expect_read(12, 32'hc0de_0012);

  // polling, one that matches and one that times out
  bus.poll(COUNTER_OFFSET, 32'h10, 32'h10, 5000, matched);
  void'(hoh_tb_log::check(matched, "axil_poll", "counter bit 4 never seen"));
  bus.poll(COUNTER_OFFSET, 32'h8000_0000, 32'h8000_0000, 400, matched);
  void'(hoh_tb_log::check(!matched, "axil_poll", "poll matched a bit that never sets"));

  // the checks themselves can fail
  hoh_tb_log::expect_failure("axil_slverr");
  bus.expect_write_slverr(20, 32'h55);
  hoh_tb_log::expect_failure("register_value");
  bus.expect_read(20, 32'haa);
endtask

function automatic int unsigned own_half(hoh_bw_e bw);
  case (bw)
    BW_1M4: return 88;
    BW_3M: return 44;
    BW_5M: return 22;
    BW_10M: return 11;
    BW_15M: return 7;
    default: return 5;
  endcase
endfunction

function automatic int own_period(hoh_bw_e bw, longint n);
  int pattern_15m[3] = '{15, 15, 14};
  case (bw)
    BW_1M4: return 176;
    BW_3M: return 88;
    BW_5M: return 44;
    BW_10M: return 22;
    BW_15M: return pattern_15m[n % 3];
    default: return 11;
  endcase
endfunction

// beats on both antennas against what the plans asked for, with an own tick grid
task automatic analyze_streams(hoh_bw_e bw, longint start_cycle, hoh_sample_file files[2], hoh_sample_plan plans[2],
                               hoh_sample_driver drivers[2]);
  longint t0;
  int tolerance;
  int half;
  int beyond;
  half = own_half(bw);
  tolerance = (bw == BW_15M) ? 6 : own_period(bw, 0) / 2 - 1;
  beyond = half + 1;
  t0 = seen[0][0].cycle;
  void'(hoh_tb_log::check(t0 >= start_cycle + 30, "sample_waits_for_ready",
                          $sformatf("first beat in cycle %0d while tready was low until %0d", t0, start_cycle + 30)));
  for (int a = 0; a < 2; a++) begin
    int count[longint];
    int first[longint];
    int second[longint];
    int offset[longint];
    int want[longint];
    int discards;
    longint period_start;
    longint n;
    int largest;
    int nonzero;
    int genuine;
    discards = 0;
    period_start = t0 - half;
    n = 0;
    for (int i = 0; i < seen[a].size(); i++) begin
      if (seen[a][i].cycle < t0) begin
        discards++;
        continue;
      end
      while (seen[a][i].cycle >= period_start + own_period(bw, n)) begin
        period_start += own_period(bw, n);
        n++;
      end
      if (!count.exists(n)) begin
        count[n] = 0;
        first[n] = i;
        offset[n] = seen[a][i].cycle - period_start;
      end else if (count[n] == 1) second[n] = i;
      count[n]++;
    end
    void'(hoh_tb_log::check(discards == int'(plans[a].early_beats), "sample_early_beats",
                            $sformatf("antenna %0d: %0d beats before the first antenna 0 beat, %0d planned", a, discards,
                                      plans[a].early_beats)));

    // beats each period should hold
    for (int j = 0; j < files[a].size(); j++) want[j] = (files[a].present[j] && !plans[a].gap.exists(j)) ? 1 : 0;
    foreach (plans[a].overrun[j]) want[j] = 2;
    foreach (plans[a].forced_jitter[j]) begin
      want[j] = 0;
      if (plans[a].forced_jitter[j] > 0) want[j + 1]++;
      else want[j - 1]++;
    end
    largest = 0;
    nonzero = 0;
    for (int j = 0; j < files[a].size(); j++) begin
      int got;
      logic [31:0] data;
      bit user;
      got = count.exists(j) ? count[j] : 0;
      void'(hoh_tb_log::check(got == want[j], "sample_beats_per_period",
                              $sformatf("%s antenna %0d period %0d: %0d beats, %0d planned", bw.name(), a, j, got, want[j])));
      if (got == 0 || got != want[j]) continue;
      data = {files[a].im[j], files[a].re[j]};
      user = files[a].overflow[j] || plans[a].overflow.exists(j);
      genuine = first[j];
      if (plans[a].forced_jitter.exists(j - 1) && plans[a].forced_jitter[j - 1] > 0) begin
        void'(hoh_tb_log::check(seen[a][first[j]].data == {files[a].im[j - 1], files[a].re[j - 1]}, "sample_beyond",
                                $sformatf("%s antenna %0d: beat %0d did not land in period %0d", bw.name(), a, j - 1, j)));
        genuine = second[j];
        continue;
      end
      if (plans[a].forced_jitter.exists(j + 1) && plans[a].forced_jitter[j + 1] < 0)
        void'(hoh_tb_log::check(seen[a][second[j]].data == {files[a].im[j + 1], files[a].re[j + 1]}, "sample_beyond",
                                $sformatf("%s antenna %0d: beat %0d did not land in period %0d", bw.name(), a, j + 1, j)));
      void'(hoh_tb_log::check(seen[a][genuine].data == data && seen[a][genuine].user == user, "sample_data",
                              $sformatf("%s antenna %0d period %0d: 0x%08x/%0b, file 0x%08x/%0b", bw.name(), a, j,
                                        seen[a][genuine].data, seen[a][genuine].user, data, user)));
      if (plans[a].overrun.exists(j))
        void'(hoh_tb_log::check(seen[a][second[j]].data == ~data, "sample_overrun",
                                $sformatf("%s antenna %0d period %0d: second beat 0x%08x", bw.name(), a, j,
                                          seen[a][second[j]].data)));
      begin
        int jitter;
        jitter = offset[j] - half;
        if (jitter != 0) nonzero++;
        if (jitter > largest) largest = jitter;
        if (-jitter > largest) largest = -jitter;
        void'(hoh_tb_log::check(jitter <= tolerance && -jitter <= tolerance, "sample_jitter",
                                $sformatf("%s antenna %0d period %0d: %0d cycles off mid-period", bw.name(), a, j, jitter)));
        if (plans[a].jitter_mode == JITTER_EDGE)
          void'(hoh_tb_log::check(jitter == 0 || jitter == tolerance || jitter == -tolerance, "sample_jitter_edge",
                                  $sformatf("%s antenna %0d period %0d: jitter %0d", bw.name(), a, j, jitter)));
      end
    end
    case (plans[a].jitter_mode)
      JITTER_NONE: void'(hoh_tb_log::check(nonzero == 0, "sample_jitter_mode", "jitter without a jitter mode"));
      JITTER_EDGE: void'(hoh_tb_log::check(largest == tolerance, "sample_jitter_mode",
                                           $sformatf("%s: largest jitter %0d, edge is %0d", bw.name(), largest, tolerance)));
      default: void'(hoh_tb_log::check(nonzero > 0, "sample_jitter_mode", "random mode gave no jitter"));
    endcase

    // the driver's own log and grid agree with the monitor
    void'(hoh_tb_log::check(drivers[a].accepted.size() == seen[a].size() - discards, "sample_driver_log",
                            $sformatf("driver logged %0d beats, monitor saw %0d", drivers[a].accepted.size(),
                                      seen[a].size() - discards)));
    for (int i = 0; i < drivers[a].accepted.size() && i + discards < seen[a].size(); i++)
      void'(hoh_tb_log::check(drivers[a].accepted[i].cycle == seen[a][i + discards].cycle, "sample_driver_log",
                              $sformatf("beat %0d logged in cycle %0d, seen in %0d", i, drivers[a].accepted[i].cycle,
                                        seen[a][i + discards].cycle)));
    void'(hoh_tb_log::check(drivers[a].grid != null && drivers[a].grid.t0 == t0, "sample_grid", "driver grid not at t0"));
  end
endtask

task automatic check_sample_driver();
  hoh_bw_e bandwidths[6] = '{BW_1M4, BW_3M, BW_5M, BW_10M, BW_15M, BW_20M};
  int lengths[6] = '{90, 150, 240, 360, 480, 600};
  hoh_carrier_sync carrier;
  hoh_sample_file files[2];
  hoh_sample_plan plans[2];
  hoh_sample_driver drivers[2];
  carrier = new();
  drivers[0] = new(rx0, 0, null, carrier);
  drivers[1] = new(rx1, 1, null, carrier);
  fork
    drivers[0].run();
    drivers[1].run();
  join_none
  for (int round = 0; round < 6; round++) begin
    hoh_bw_e bw;
    longint unsigned preload;
    longint start_cycle;
    bw = bandwidths[round];
    preload = (round == 4) ? INDEX_MASK - 40 : {$urandom, $urandom} & INDEX_MASK;
    for (int a = 0; a < 2; a++) begin
      hoh_sample_file written;
      string path;
      path = $sformatf("%s/stream_bw%0d_a%0d.txt", work, bw, a);
      written = new(path);
      for (int j = 0; j < lengths[round]; j++)
        written.add($urandom_range(65535, 0) - 32768, $urandom_range(65535, 0) - 32768, $urandom_range(24, 0) == 0,
                    j < 3 || j >= 80 || $urandom_range(39, 0) != 0);
      written.save(path);
      files[a] = new(path);
      void'(files[a].load());
      plans[a] = new();
      plans[a].jitter_mode = (round % 3 == 0) ? JITTER_RANDOM : ((round % 3 == 1) ? JITTER_EDGE : JITTER_NONE);
      plans[a].jitter_percent = 60;
      plans[a].gap[15 + a] = 1'b1;
      plans[a].overrun[25 + a] = 1'b1;
      plans[a].overrun[45 + a] = 1'b1;
      plans[a].overflow[35 + a] = 1'b1;
      if (round % 2 == 1) begin
        plans[a].forced_jitter[55 + a] = own_half(bw) + 1;
        plans[a].forced_jitter[65 + a] = -int'(own_half(bw)) - 1;
      end
      for (int j = 12; j < 70; j++) files[a].present[j] = 1'b1;
      plans[a].early_beats = (a == 1 && round % 2 == 0) ? 2 : 0;
      drivers[a].file = files[a];
      drivers[a].plan = plans[a];
    end
    seen[0].delete();
    seen[1].delete();
    drivers[0].accepted.delete();
    drivers[1].accepted.delete();
    @(posedge clk);
    start_cycle = pins.cycle;
    drivers[0].start(bw, preload);
    drivers[1].start(bw, preload);
    repeat (30) @(posedge clk);
    sample_ready <= 1'b1;
    while (!(drivers[0].done() && drivers[1].done())) @(posedge clk);
    repeat (4 * own_period(bw, 0)) @(posedge clk);
    sample_ready <= 1'b0;
    analyze_streams(bw, start_cycle, files, plans, drivers);
    hoh_tb_log::note($sformatf("sample driver at %s: %0d and %0d beats", bw.name(), seen[0].size(), seen[1].size()));
  end
endtask

task automatic check_bursts();
  record_values_t values[$];
  hoh_axi_resp_e resp;
  logic [63:0] words[8];
  longint unsigned preload;
  longint release_cycle;
  longint last_b;
  longint offset;
  int unsigned wr;
  int unsigned rd;
  int seq;
  int okay;
  preload = 48'hffff_ffff_ff00;
  sync.grid = new(BW_20M, pins.cycle + 300 - bw_record_latency(BW_20M), preload);
  scoreboard.set_ring(RING_BASE, RING_SLOTS);
  memory.aw_ready_percent = 50;
  memory.w_ready_percent = 60;
  memory.b_delay_max = 5;
  axi.master_cb.bready <= 1'b1;
  axi.master_cb.wvalid <= 1'b0;
  axi.master_cb.awvalid <= 1'b0;
  wr = 0;
  rd = 0;
  seq = 0;
  okay = 0;
  last_b = -1;
  offset = 10;
  for (int k = 0; k < 16; k++) begin
    record_values_t record;
    int bad_beat;
    if (k == 6) seq++;
    offset += (k >= 8 && k < 12) ? 2 : 40;
    record = random_record(seq, (preload + offset) & INDEX_MASK);
    pack_record(record, words);
    release_cycle = sync.grid.index_tick((preload + offset) & INDEX_MASK) + bw_record_latency(BW_20M);
    if (k == 14) begin
      hoh_tb_log::expect_failure("record_latency");
      release_cycle++;
    end
    bad_beat = (k == 15) ? 3 : -1;
    if (k == 15) hoh_tb_log::expect_failure("axi_w_strobe");
    if (k == 3) memory.error_at[memory.burst_count] = AXI_SLVERR;
    if (k == 9) memory.error_at[memory.burst_count] = AXI_DECERR;
    issue_burst(RING_BASE + 64 * wr, words, release_cycle, bad_beat, resp);
    seq++;
    if (resp == AXI_OKAY) begin
      values.push_back(record);
      wr = (wr + 1) % RING_SLOTS;
      okay++;
    end

    // snapshot right after record 4
    if (k == 4) begin
      scoreboard.arm_snapshot(SNAP_BASE, record.value[3]);
      for (int part = 0; part < 17; part++) begin
        logic [63:0] snapshot[8];
        for (int n = 0; n < 8; n++) snapshot[n] = {$urandom, $urandom};
        if (part == 0) begin
          snapshot[0] = words[0] & 64'h0000_001f_1fff_ffff;
          snapshot[1] = words[1];
          snapshot[2] = {32'h0102_0304, 16'd512, 16'hfff8};
          for (int n = 3; n < 8; n++) snapshot[n] = '0;
        end
        issue_burst(SNAP_BASE + 64 * part, snapshot, 0, -1, resp);
      end
    end

    // firmware side: every third record the ring is read
    if (k % 3 == 2) begin
      repeat (3) @(pins.cb);
      scoreboard.process();
      while (rd != wr) begin
        scoreboard.consume(rd);
        rd = (rd + 1) % RING_SLOTS;
      end
    end
  end
  repeat (10) @(pins.cb);
  scoreboard.process();

  // decoded against the independently packed values
  void'(hoh_tb_log::check(scoreboard.records.size() == okay, "record_capture",
                          $sformatf("%0d records captured, %0d answered OKAY", scoreboard.records.size(), okay)));
  foreach (scoreboard.records[i]) begin
    record_values_t got;
    got = decoded_values(scoreboard.records[i]);
    if (i >= values.size()) break;
    for (int field = 0; field < FIELDS; field++)
      void'(hoh_tb_log::check(got.value[field] == values[i].value[field], "record_decode",
                              $sformatf("record %0d field %0d: decoded 0x%0x, packed 0x%0x", i, field, got.value[field],
                                        values[i].value[field])));
  end
  scoreboard.check_drops(3, seq);
  void'(hoh_tb_log::check(scoreboard.exact_latency_checks >= 8, "record_latency_exact",
                          $sformatf("only %0d records met an idle master", scoreboard.exact_latency_checks)));
endtask

task automatic check_pps();
  longint target;
  int unsigned phases[2] = '{30, 80};
  foreach (phases[p]) begin
    target = pins.cb.cycle + 20;
    pps_high_cycle = -1;
    pps.pulse(target, phases[p], 3);
    void'(hoh_tb_log::check(pps_rise_cycle == target && pps_high_cycle == target, "pps_edge_cycle",
                            $sformatf("edge asked in cycle %0d, rose in %0d, first sampled high in %0d", target,
                                      pps_rise_cycle, pps_high_cycle)));
    void'(hoh_tb_log::check(pps_rise_time >= CLOCK_PERIOD * phases[p] / 100 - 1
                            && pps_rise_time <= CLOCK_PERIOD * phases[p] / 100 + 1, "pps_edge_phase",
                            $sformatf("edge %0t after the clock edge, %0d%% asked", pps_rise_time, phases[p])));
  end
endtask

task automatic check_sink();
  sink.ready_percent = 50;
  send_elements(4, 12, 2);
  repeat (10) @(posedge clk);
  void'(hoh_tb_log::check(sink.elements.size() == 48 && sink.symbols == 4 && sink.drop_beats == 1, "eq_sink_capture",
                          $sformatf("%0d elements, %0d symbols, %0d drop beats", sink.elements.size(), sink.symbols,
                                    sink.drop_beats)));
endtask

task automatic check_scenario();
  hoh_scn_seeded seeded;
  hoh_scn_receiver receiver;
  hoh_scn_load load;
  string path;
  path = {work, "/scenario.json"};
  seeded = new();
  seeded.seed = 7;
  void'(hoh_tb_log::check(seeded.randomize() == 1, "scenario_constraints", "seeded scenario"));
  void'(hoh_tb_log::check(seeded.cells[0].size() inside {[1:2]} && seeded.cells[1].size() == 0 && seeded.snr_db >= 10,
                          "scenario_constraints", seeded.describe()));
  seeded.write(path);
  void'(seeded.matches_file(path));
  seeded.snr_db++;
  hoh_tb_log::expect_failure("scenario_file");
  void'(seeded.matches_file(path));

  receiver = new();
  void'(hoh_tb_log::check(receiver.randomize() == 1, "scenario_constraints", "receiver scenario"));
  void'(hoh_tb_log::check(receiver.cells[0].size() inside {[1:4]} && receiver.cells[0][0].serving
                          && receiver.cells[1].size() == 0, "scenario_constraints", receiver.describe()));
  load = new();
  void'(hoh_tb_log::check(load.randomize() == 1, "scenario_constraints", "load scenario"));
  void'(hoh_tb_log::check(load.bw0 == BW_20M && load.cells[0].size() == 8 && load.cells[1].size() == 8,
                          "scenario_constraints", load.describe()));
  hoh_tb_log::note(receiver.json());
endtask

// the generator's and the model's files of the committed case, read through the framework
task automatic check_model_files();
  hoh_truth truth;
  hoh_expected_records expected;
  hoh_sample_file streams[2];
  hoh_truth_cell planted;
  hoh_scoreboard judge;
  hoh_record copy;
  logic [63:0] words[8];
  int gap_samples;
  int records;
  truth = new();
  expected = new();
  void'(truth.load({model_folder, "/truth.txt"}));
  void'(expected.load({model_folder, "/records_c0.hex"}));
  for (int a = 0; a < 2; a++) begin
    streams[a] = new($sformatf("%s/stream%0d.txt", model_folder, a));
    void'(streams[a].load());
  end

  // figures of the case file
  void'(hoh_tb_log::check(truth.carriers == 1 && truth.bw[0] == BW_1M4 && truth.start_index[0] == 1000
                          && truth.length[0] == 38400, "model_files", "carrier line of truth.txt"));
  planted = truth.find(0, 101);
  void'(hoh_tb_log::check(planted != null && planted.first_index == 2234 && planted.first_frac == 0.5
                          && planted.freq_offset == 0.3 && !planted.extended_cp && !planted.tdd, "model_files",
                          "cell line of truth.txt"));
  void'(hoh_tb_log::check(streams[0].size() == 38400 && streams[1].size() == 38400, "model_files", "stream lengths"));
  gap_samples = 0;
  for (int j = 0; j < streams[1].size(); j++) if (!streams[1].present[j]) gap_samples++;
  void'(hoh_tb_log::check(gap_samples == 10 && !streams[1].present[5000] && !streams[1].present[5009]
                          && streams[1].present[5010] && streams[0].present[5000], "model_files",
                          $sformatf("%0d gap samples on antenna 1", gap_samples)));
  records = 0;
  foreach (expected.by_key[key]) begin
    real error;
    records++;
    void'(hoh_tb_log::check(expected.by_key[key].fields.w0.cell_id == 101 && expected.by_key[key].fields.w0.bw == BW_1M4,
                            "model_files", expected.by_key[key].describe()));
    if (planted == null) continue;
    error = scoreboard.timing_error(expected.by_key[key], planted);
    void'(hoh_tb_log::check(error < 1.0 && error > -1.0, "model_files",
                            $sformatf("%s: %.4f samples from the planted path", expected.by_key[key].describe(), error)));
    copy = expected.by_key[key];
  end
  void'(hoh_tb_log::check(records == 10 && expected.loaded == 10, "model_files", $sformatf("%0d model records", records)));

  // an exact copy meets the model, shifted copies do not
  if (copy == null) return;
  judge = new(memory, sync);
  judge.expected = expected;
  for (int n = 0; n < 8; n++) words[n] = copy.word(n);
  judge.compare_model(hoh_record::decode(words));
  copy = hoh_record::decode(words);
  copy.fields.w1.frame_start += 1;
  hoh_tb_log::expect_failure("model_frame_start");
  judge.compare_model(copy);
  copy = hoh_record::decode(words);
  copy.fields.w4.freq_offset += TOL_FREQ_Q16 + 1;
  hoh_tb_log::expect_failure("model_freq_offset");
  judge.compare_model(copy);
  void'(hoh_tb_log::check(judge.matched == 3 && judge.unmatched == 0, "model_files", "model records not found by key"));
endtask

// wall clock in seconds, read through the shell because the language has none
function automatic real wall_clock();
  int handle;
  real seconds;
  string path;
  path = {work, "/wall_clock.txt"};
  void'($system({"date +%s.%N > ", path}));
  handle = $fopen(path, "r");
  seconds = -1.0;
  if (handle != 0) begin
    void'($fscanf(handle, "%f", seconds));
    $fclose(handle);
  end
  return seconds;
endfunction

// plain traffic on every port for a number of cycles, for the simulator speed figure
task automatic run_traffic(longint cycles);
  real started;
  real elapsed;
  hoh_carrier_sync carrier;
  hoh_sample_file file;
  hoh_sample_driver drivers[2];
  longint stop;
  logic [31:0] data;
  if (cycles <= 0) return;
  carrier = new();
  file = new("traffic");
  for (longint j = 0; j < cycles / 11 + 1; j++) file.add(int'(j % 30000), -int'(j % 20000), 1'b0, 1'b1);
  drivers[0] = new(rx0, 0, file, carrier);
  drivers[1] = new(rx1, 1, file, carrier);
  for (int a = 0; a < 2; a++) drivers[a].plan.jitter_mode = JITTER_RANDOM;
  fork
    drivers[0].run();
    drivers[1].run();
  join_none
  seen[0].delete();
  seen[1].delete();
  sample_ready <= 1'b1;
  drivers[0].start(BW_20M, 0);
  drivers[1].start(BW_20M, 0);
  stop = pins.cb.cycle + cycles;
  started = wall_clock();
  while (pins.cb.cycle < stop) bus.read_ok(8, data);
  elapsed = wall_clock() - started;
  void'(hoh_tb_log::check(started > 0.0 && elapsed > 0.0, "traffic", "no wall clock"));
  hoh_tb_log::note($sformatf("traffic: %0d cycles, %0d beats per stream, %.1f s, %0d cycles per second", cycles,
                             seen[0].size(), elapsed, longint'(real'(cycles) / elapsed)));
  void'(hoh_tb_log::check(seen[0].size() >= cycles / 11 - 2, "traffic", "sample traffic stalled"));
endtask

function automatic void require_checks();
  string names[] = '{"reset_driver", "axil_first_cycle", "axil_okay", "axil_b_latency", "axil_r_latency",
                     "axil_slverr", "axil_slverr_data", "register_value", "axil_poll", "sample_waits_for_ready",
                     "sample_early_beats", "sample_beats_per_period", "sample_data", "sample_overrun", "sample_beyond",
                     "sample_jitter", "sample_jitter_edge", "sample_jitter_mode", "sample_driver_log", "sample_grid",
                     "sample_file", "axi_aw_format", "axi_aw_aligned", "axi_w_strobe", "axi_w_last", "axi_bready_high",
                     "ring_address", "ring_unread_slot", "ring_contents", "record_sequence", "record_latency",
                     "record_latency_exact", "record_bw", "record_reserved", "record_flags", "record_sinr",
                     "record_capture", "record_decode", "record_drops", "record_known", "snapshot_order", "snapshot_after_record",
                     "snapshot_header", "snapshot_cell", "snapshot_cir_size", "pps_edge_cycle", "pps_edge_phase",
                     "eq_sink_capture", "eq_drop_beat", "eq_reserved_zero", "scenario_constraints", "scenario_file", "model_files", "model_exact",
                     "model_lock", "model_flags", "model_frame_start", "model_freq_offset"};
  foreach (names[n]) hoh_tb_log::require(names[n]);
endfunction
