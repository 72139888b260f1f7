module tb_equalizer;
  import hoh_pkg::*;
  import hoh_sched_pkg::hoh_drop_t;
  import hoh_chan_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  // estimates: a few codes of rounding in the fixed-point path plus a relative term, set by the
  // case, for the channel's own resolution; SINR by the case too, for the dB converter, the
  // sigma^2 table and the channel's resolution
  localparam int ESTIMATE_ABSOLUTE = 24;
  // and at most this fraction of the element's own noise after equalization, from its SINR
  localparam real NOISE_FRACTION = 0.05;

  logic clk = 1'b0;
  logic rst_n;

  initial rst_n = 1'b0;

  always #5 clk = !clk;

  hoh_cell_cfg_t cfg;
  hoh_bw_e bw;
  logic mode;
  logic elem_valid;
  hoh_elem_beat_t elem_beat;
  logic ls_valid;
  hoh_chan_ls_t ls;
  logic record_sinr_valid;
  logic signed [DB_W-1:0] record_sinr;
  // the stimulus windows start at index 0 unless a case moves them, so a record index of
  // 0xF00000 counts as long past
  logic [INDEX_W-1:0] record_sinr_index = INDEX_W'(24'hF00000);
  logic [INDEX_W-1:0] window_start_index = '0;
  logic drop_valid;
  hoh_drop_t drop;
  logic soft_reset;
  logic tvalid;
  logic tready;
  logic [127:0] tdata;
  logic [1:0] tuser;
  logic tlast;
  logic eq_drop;

  hoh_equalizer u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .soft_reset_i      (soft_reset),
      .cfg_i             (cfg),
      .bw_i              (bw),
      .mode_i            (mode),
      .post_elem_valid_i (elem_valid),
      .post_elem_beat_i  (elem_beat),
      .chest_ls_valid_i  (ls_valid),
      .chest_ls_i        (ls),
      .record_sinr_valid_i(record_sinr_valid),
      .record_sinr_i      (record_sinr),
      .record_sinr_index_i(record_sinr_index),
      .sched_drop_valid_i(drop_valid),
      .sched_drop_i      (drop),
      .m_axis_eq_tvalid  (tvalid),
      .m_axis_eq_tready  (tready),
      .m_axis_eq_tdata   (tdata),
      .m_axis_eq_tuser   (tuser),
      .m_axis_eq_tlast   (tlast),
      .eq_drop_o         (eq_drop)
  );

  string vectors;
  int errors = 0;
  longint cycle = 0;
  int ready_percent = 100;
  // relative estimate tolerance, and the limit on the gain error where a case sets one
  real estimate_relative = 0.004;
  real gain_limit = 0.0;
  int sinr_tolerance = 16;
  real min_snr_db = 45.0;
  bit stimulus_done = 1'b0;
  bit reset_seen = 1'b0;
  int drops_seen = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);
    if (rst_n && eq_drop) drops_seen++;
  end

  task automatic fail(string message);
    errors++;
    $error("%s", message);
    if (errors > 20) $fatal(1, "TEST FAILED: too many errors");
  endtask

  // sink backpressure
  always @(posedge clk) tready <= $urandom_range(99, 0) < ready_percent;

  // stimulus
  initial begin : drive
    int fd;
    int code;
    int items;
    cfg = '0;
    bw = BW_1M4;
    mode = 1'b0;
    elem_valid = 1'b0;
    elem_beat = '0;
    ls_valid = 1'b0;
    ls = '0;
    record_sinr_valid = 1'b0;
    record_sinr = '0;
    drop_valid = 1'b0;
    drop = '0;
    soft_reset = 1'b0;
    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "TEST FAILED: no +vectors");
    fd = $fopen({vectors, ".in"}, "r");
    if (fd == 0) $fatal(1, "TEST FAILED: cannot open %s.in", vectors);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    forever begin
      items = $fscanf(fd, "%d", code);
      if (items != 1) $fatal(1, "TEST FAILED: unreadable stimulus");
      if (code == 0) break;
      case (code)
        7: begin
          int bw_code, mrc, extended, mask, cell_id, relative, gain, min_snr;
          items = $fscanf(fd, "%d %d %d %d %d %d %d %d %d %d", bw_code, mrc, extended, mask,
                          cell_id, ready_percent, relative, gain, sinr_tolerance, min_snr);
          if (items != 10) $fatal(1, "TEST FAILED: unreadable configuration line");
          min_snr_db = $itor(min_snr);
          estimate_relative = relative / 10000.0;
          gain_limit = gain / 1.0e6;
          bw <= hoh_bw_e'(bw_code);
          mode <= mrc[0];
          cfg.state <= CELL_TRACK;
          cfg.serving <= 1'b1;
          cfg.extended_cp <= extended[0];
          cfg.dl_subframe_mask <= 10'(mask);
          cfg.cell_id <= CELL_ID_W'(cell_id);
          @(posedge clk);
        end
        5: begin
          int gap, sinr;
          items = $fscanf(fd, "%d %d", gap, sinr);
          repeat (gap) @(posedge clk);
          record_sinr <= DB_W'(sinr);
          record_sinr_valid <= 1'b1;
          @(posedge clk);
          record_sinr_valid <= 1'b0;
        end
        6: begin
          int gap, slot, symbol, antenna;
          items = $fscanf(fd, "%d %d %d %d", gap, slot, symbol, antenna);
          repeat (gap) @(posedge clk);
          drop <= '0;
          drop.job_type <= JOB_DATA;
          drop.gen <= cfg.gen;
          drop.slot <= SLOT_W'(slot);
          drop.symbol <= SYMBOL_W'(symbol);
          drop.antenna <= antenna[0];
          drop_valid <= 1'b1;
          @(posedge clk);
          drop_valid <= 1'b0;
        end
        1: begin
          int gap, antenna, slot, symbol, invalid, exponent, beats;
          hoh_tag_t tag;
          items = $fscanf(fd, "%d %d %d %d %d %d %d", gap, antenna, slot, symbol, invalid,
                          exponent, beats);
          if (items != 7) $fatal(1, "TEST FAILED: unreadable job line");
          repeat (gap) @(posedge clk);
          tag = '0;
          tag.job_type = JOB_DATA;
          tag.antenna = antenna[0];
          tag.slot = SLOT_W'(slot);
          tag.symbol = SYMBOL_W'(symbol);
          tag.invalid = invalid[0];
          tag.extended_cp = cfg.extended_cp;
          tag.gen = cfg.gen;
          for (int beat = 0; beat < beats; beat++) begin
            int marker;
            int lane_valid[2], kind[2], port[2], k[2], re[2], im[2];
            items = $fscanf(fd, "%d %d %d %d %d %d %d %d %d %d %d %d %d", marker, lane_valid[0],
                            kind[0], port[0], k[0], re[0], im[0], lane_valid[1], kind[1], port[1],
                            k[1], re[1], im[1]);
            if (items != 13 || marker != 2) $fatal(1, "TEST FAILED: unreadable beat line");
            elem_valid <= 1'b1;
            elem_beat.first <= beat == 0;
            elem_beat.last <= beat == beats - 1;
            elem_beat.tag <= tag;
            elem_beat.exponent <= EXP_W'(exponent);
            elem_beat.lane_valid <= {lane_valid[1][0], lane_valid[0][0]};
            elem_beat.elem0 <= '{kind: hoh_elem_kind_e'(kind[0]), port: port[0][0],
                                 k: SUBC_W'(k[0]), value: '{re: 16'(re[0]), im: 16'(im[0])}};
            elem_beat.elem1 <= '{kind: hoh_elem_kind_e'(kind[1]), port: port[1][0],
                                 k: SUBC_W'(k[1]), value: '{re: 16'(re[1]), im: 16'(im[1])}};
            @(posedge clk);
          end
          elem_valid <= 1'b0;
        end
        3: begin
          int gap, antenna, slot, second, invalid, exponent, pilots;
          hoh_chan_job_t job;
          items = $fscanf(fd, "%d %d %d %d %d %d %d", gap, antenna, slot, second, invalid,
                          exponent, pilots);
          if (items != 7) $fatal(1, "TEST FAILED: unreadable pilot job line");
          repeat (gap) @(posedge clk);
          job = '0;
          job.antenna = antenna[0];
          job.start_index = $bits(job.start_index)'(window_start_index);
          job.slot = SLOT_W'(slot);
          job.second = second[0];
          job.invalid = invalid[0];
          job.extended_cp = cfg.extended_cp;
          job.gen = cfg.gen;
          job.exponent = hoh_xexp_t'(exponent);
          ls_valid <= 1'b1;
          ls <= '0;
          ls.first <= 1'b1;
          ls.job <= job;
          @(posedge clk);
          for (int pilot = 0; pilot < pilots; pilot++) begin
            int marker, port, m, offset, k, re, im;
            items = $fscanf(fd, "%d %d %d %d %d %d %d", marker, port, m, offset, k, re, im);
            if (items != 7 || marker != 4) $fatal(1, "TEST FAILED: unreadable pilot line");
            ls.first <= 1'b0;
            ls.pilot_valid <= 1'b1;
            ls.pilot <= '{port: port[0], m: PILOT_W'(m), offset: 3'(offset), k: SUBC_W'(k),
                          value: '{re: 16'(re), im: 16'(im)}};
            @(posedge clk);
          end
          ls.first <= 1'b0;
          ls.pilot_valid <= 1'b0;
          ls.last <= 1'b1;
          @(posedge clk);
          ls_valid <= 1'b0;
          ls.last <= 1'b0;
        end
        9: begin
          int window_high, window_low, record_high, record_low;
          items = $fscanf(fd, "%d %d %d %d", window_high, window_low, record_high, record_low);
          if (items != 4) $fatal(1, "TEST FAILED: unreadable index line");
          window_start_index = {24'(window_high), 24'(window_low)};
          record_sinr_index <= {24'(record_high), 24'(record_low)};
        end
        // The serving entry dropped, then seeded with another cell and back in TRACK. A gap of -1
        // drops it in the cycle in which the reader finishes a symbol with another queued.
        10: begin
          int gap, hold, cell_id, extended, mask;
          items = $fscanf(fd, "%d %d %d %d %d", gap, hold, cell_id, extended, mask);
          if (items != 5) $fatal(1, "TEST FAILED: unreadable cell change line");
          if (gap < 0) begin
            @(posedge clk iff u_dut.u_reader.issue && u_dut.u_reader.phase_q &&
                              u_dut.u_reader.last_element && u_dut.u_capture.queue_count_q != '0);
          end
          repeat (gap) @(posedge clk);
          cfg.state <= CELL_FREE;
          cfg.gen <= cfg.gen + 1'b1;
          repeat (hold) @(posedge clk);
          cfg.state <= CELL_TRACK;
          cfg.extended_cp <= extended[0];
          cfg.dl_subframe_mask <= 10'(mask);
          cfg.cell_id <= CELL_ID_W'(cell_id);
          @(posedge clk);
        end
        8: begin
          int gap, hold;
          items = $fscanf(fd, "%d %d", gap, hold);
          repeat (gap) @(posedge clk);
          soft_reset <= 1'b1;
          reset_seen = 1'b1;
          repeat (hold) @(posedge clk);
          soft_reset <= 1'b0;
        end
        default: $fatal(1, "TEST FAILED: unknown stimulus code %0d", code);
      endcase
    end
    stimulus_done = 1'b1;
  end

  // expected symbols
  typedef struct {
    int slot;
    int symbol;
    int invalid;
    int mrc;
    int optional;
    int k[$];
    int value[$][6];
  } symbol_t;

  symbol_t expected[$];

  initial begin : read_expected
    int fd;
    int code;
    int items;
    wait (vectors.len() > 0);
    fd = $fopen({vectors, ".exp"}, "r");
    if (fd == 0) $fatal(1, "TEST FAILED: cannot open %s.exp", vectors);
    forever begin
      symbol_t item;
      int count;
      items = $fscanf(fd, "%d", code);
      if (items != 1) $fatal(1, "TEST FAILED: unreadable expected file");
      if (code == 0) break;
      items = $fscanf(fd, "%d %d %d %d %d %d", item.slot, item.symbol, count, item.invalid, item.mrc,
                      item.optional);
      if (items != 6) $fatal(1, "TEST FAILED: unreadable expected symbol");
      item.k.delete();
      item.value.delete();
      for (int i = 0; i < count; i++) begin
        int k;
        int value[6];
        items = $fscanf(fd, "%d %d %d %d %d %d %d %d", code, k, value[0], value[1], value[2],
                        value[3], value[4], value[5]);
        if (items != 8 || code != 2) $fatal(1, "TEST FAILED: unreadable expected element");
        item.k.push_back(k);
        item.value.push_back(value);
      end
      expected.push_back(item);
    end
  end

  // stream check
  int symbol_index = 0;
  int element_index = 0;
  int symbols_checked = 0;
  int symbols_missing = 0;
  int symbols_cut = 0;
  int elements_checked = 0;
  real error_power = 0.0;
  real signal_power = 0.0;
  real gain_re = 0.0;
  real gain_im = 0.0;
  real gain_power = 0.0;

  function automatic int signed_field(logic [127:0] data, int low, int width);
    logic [15:0] field;
    field = 16'(data >> low);
    if (width < 16) field = 16'($signed(field << (16 - width)) >>> (16 - width));
    return int'($signed(field));
  endfunction

  always @(posedge clk) begin
    if (rst_n && tvalid && tready) begin
      int slot, symbol, k;
      int got[6];
      slot = int'(tdata[116:112]);
      symbol = int'(tdata[111:108]);
      k = signed_field(tdata, 96, 12);
      for (int field = 0; field < 6; field++) got[field] = signed_field(tdata, 16 * field, 16);
      if (tdata[127:118] != '0) fail($sformatf("reserved bits 0x%0h", tdata[127:118]));
      if (soft_reset && !tuser[0] && element_index == 0) fail("a symbol starts in soft reset");

      // the beat that ends a symbol cut by a soft reset
      if (tuser[0]) begin
        if (!reset_seen || element_index == 0 || !tlast || tdata[95:0] != '0)
          fail($sformatf("drop beat: reset seen %0b, element %0d, tlast %0b", reset_seen,
                         element_index, tlast));
        element_index = 0;
        symbol_index++;
        symbols_cut++;
      end else begin

      // a symbol discarded whole under backpressure is skipped, and counted below
      if (element_index == 0) begin
        while (symbol_index < expected.size() &&
               !(expected[symbol_index].slot == slot && expected[symbol_index].symbol == symbol)) begin
          if (expected[symbol_index].optional == 0) symbols_missing++;
          symbol_index++;
        end
      end
      if (symbol_index >= expected.size()) begin
        fail($sformatf("unexpected element slot %0d symbol %0d k %0d", slot, symbol, k));
      end else begin
        symbol_t item;
        int limit;
        item = expected[symbol_index];
        if (slot != item.slot || symbol != item.symbol || k != item.k[element_index])
          fail($sformatf("element slot %0d symbol %0d k %0d, expected %0d %0d %0d", slot, symbol,
                         k, item.slot, item.symbol, item.k[element_index]));
        if (tuser[1] != item.invalid[0]) fail($sformatf("invalid flag %0b at slot %0d symbol %0d",
                                                        tuser[1], slot, symbol));
        if (tdata[117] != item.mrc[0]) fail("mode bit");
        if (tlast != (element_index == item.k.size() - 1))
          fail($sformatf("tlast %0b at element %0d of %0d", tlast, element_index, item.k.size()));
        for (int field = 0; field < 4; field++) begin
          int want;
          want = item.value[element_index][field];
          limit = ESTIMATE_ABSOLUTE + int'(estimate_relative * $itor(want < 0 ? -want : want)) +
              int'(NOISE_FRACTION * 8192.0 * 10.0 ** (-$itor(item.value[element_index][4 + field / 2]) / 5120.0));
          if (item.mrc != 0 && field >= 2) limit = 0;
          if (got[field] - want > limit || want - got[field] > limit)
            fail($sformatf("slot %0d symbol %0d k %0d field %0d: %0d, expected %0d", slot, symbol,
                           k, field, got[field], want));
          error_power += $itor(got[field] - want) ** 2;
          signal_power += $itor(want) ** 2;
        end
        for (int layer = 0; layer < 2; layer++) begin
          real want_re, want_im;
          want_re = $itor(item.value[element_index][2 * layer]);
          want_im = $itor(item.value[element_index][2 * layer + 1]);
          gain_re += $itor(got[2 * layer]) * want_re + $itor(got[2 * layer + 1]) * want_im;
          gain_im += $itor(got[2 * layer + 1]) * want_re - $itor(got[2 * layer]) * want_im;
          gain_power += want_re ** 2 + want_im ** 2;
        end
        for (int field = 4; field < 6; field++) begin
          int want;
          want = item.value[element_index][field];
          if (got[field] - want > sinr_tolerance || want - got[field] > sinr_tolerance)
            fail($sformatf("slot %0d symbol %0d k %0d SINR %0d: %0d, expected %0d", slot, symbol,
                           k, field - 4, got[field], want));
        end
        elements_checked++;
        element_index++;
        if (element_index == item.k.size()) begin
          element_index = 0;
          symbol_index++;
          symbols_checked++;
        end
      end
      end
    end
  end

  initial begin : finish
    real snr_db;
    real gain_error;
    int quiet;
    wait (stimulus_done);
    quiet = 0;
    while (quiet < 20000) begin
      @(posedge clk);
      quiet = tvalid ? 0 : quiet + 1;
    end
    for (int rest = symbol_index; rest < expected.size(); rest++)
      if (expected[rest].optional == 0) symbols_missing++;
    if (element_index != 0) fail("stream ended inside a symbol");
    if (symbols_missing != drops_seen)
      fail($sformatf("%0d symbols missing, %0d drops counted", symbols_missing, drops_seen));
    if (symbols_checked == 0) fail("no symbol checked");
    snr_db = 10.0 * $log10(signal_power / (error_power + 1.0));
    gain_error = $sqrt((gain_re / gain_power - 1.0) ** 2 + (gain_im / gain_power) ** 2);
    $display("checked %0d symbols, %0d elements, %0d discarded, %0d cut by reset, implementation SNR %0.1f dB, gain error %0.2e",
             symbols_checked, elements_checked, symbols_missing, symbols_cut, snr_db, gain_error);
    if (gain_limit > 0.0 && gain_error > gain_limit) fail($sformatf("gain error %0.2e", gain_error));
    if (snr_db < min_snr_db) fail($sformatf("implementation SNR %0.1f dB", snr_db));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
