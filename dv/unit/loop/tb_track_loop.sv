module tb_track_loop;
  import hoh_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned NUM_CELLS = NUM_CARRIERS_MAX * ENTRIES_PER_CARRIER_MAX;
  localparam longint unsigned TIMING_TOLERANCE = 1;
  localparam longint unsigned FREQ_TOLERANCE = 1;
  localparam longint unsigned WORD_TOLERANCE = 1;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  logic [NUM_CARRIERS_MAX-1:0] soft_reset;
  hoh_bw_e [NUM_CARRIERS_MAX-1:0] cfg_bw;
  logic [NUM_CARRIERS_MAX-1:0][31:0] cfg_dll_acq;
  logic [NUM_CARRIERS_MAX-1:0][31:0] cfg_dll_trk;
  logic [NUM_CARRIERS_MAX-1:0][31:0] cfg_fll_acq;
  logic [NUM_CARRIERS_MAX-1:0][31:0] cfg_fll_trk;
  logic [NUM_CARRIERS_MAX-1:0][15:0] cfg_lock_windows;
  logic [NUM_CARRIERS_MAX-1:0][31:0] cfg_lock_errors;
  logic [NUM_CARRIERS_MAX-1:0][15:0] cfg_lock_sinr;
  logic [NUM_CELLS-1:0][GEN_W-1:0] entry_gen;
  logic [NUM_CARRIERS_MAX-1:0][INDEX_W-1:0] carrier_index;
  logic [NUM_CELLS-1:0][9:0] cell_mask;
  hoh_cell_cfg_t [NUM_CELLS-1:0] cell_cfg;
  logic load_valid;
  logic load_ready;
  logic [CARRIER_W-1:0] load_carrier;
  logic [ENTRY_W-1:0] load_entry;
  logic [GEN_W-1:0] load_gen;
  logic [INDEX_W-1:0] load_frame_start;
  logic [FRAC_W-1:0] load_frame_frac;
  logic signed [FREQ_W-1:0] load_freq;
  logic signed [IFO_W-1:0] load_ifo;
  logic [PHASE_W-1:0] load_freq_word;
  hoh_lock_e load_lock;
  logic meas_valid;
  logic meas_ready;
  hoh_meas_t meas;
  logic cmd_valid;
  logic cmd_ready;
  hoh_loop_cmd_t cmd;
  logic track_valid;
  logic [CARRIER_W-1:0] track_carrier;
  logic [ENTRY_W-1:0] track_entry;
  logic [GEN_W-1:0] track_gen;
  logic [SLOT_W-1:0] track_slot;
  logic [INDEX_W-1:0] track_frame_start;
  logic [FRAC_W-1:0] track_frame_frac;
  logic signed [FREQ_W-1:0] track_freq_offset;
  logic [PHASE_W-1:0] track_freq_word;
  hoh_lock_e track_lock;
  logic track_timing_valid;
  logic track_freq_valid;
  logic signed [15:0] track_timing_error;
  logic signed [15:0] track_freq_error;
  logic track_earlier_set;
  logic [15:0] stale_count;

  hoh_track_loop u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .soft_reset_i        (soft_reset),
      .cfg_bw_i            (cfg_bw),
      .cfg_dll_acq_i       (cfg_dll_acq),
      .cfg_dll_trk_i       (cfg_dll_trk),
      .cfg_fll_acq_i       (cfg_fll_acq),
      .cfg_fll_trk_i       (cfg_fll_trk),
      .cfg_lock_windows_i  (cfg_lock_windows),
      .cfg_lock_errors_i   (cfg_lock_errors),
      .cfg_lock_sinr_i     (cfg_lock_sinr),
      .entry_gen_i         (entry_gen),
      .carrier_index_i     (carrier_index),
      .cell_cfg_i          (cell_cfg),
      .load_valid_i        (load_valid),
      .load_ready_o        (load_ready),
      .load_carrier_i      (load_carrier),
      .load_entry_i        (load_entry),
      .load_gen_i          (load_gen),
      .load_frame_start_i  (load_frame_start),
      .load_frame_frac_i   (load_frame_frac),
      .load_freq_i         (load_freq),
      .load_ifo_i          (load_ifo),
      .load_freq_word_i    (load_freq_word),
      .load_lock_i         (load_lock),
      .meas_valid_i        (meas_valid),
      .meas_ready_o        (meas_ready),
      .meas_i              (meas),
      .loop_cmd_valid_o    (cmd_valid),
      .loop_cmd_ready_i    (cmd_ready),
      .loop_cmd_o          (cmd),
      .track_valid_o       (track_valid),
      .track_carrier_o     (track_carrier),
      .track_entry_o       (track_entry),
      .track_gen_o         (track_gen),
      .track_slot_o        (track_slot),
      .track_frame_start_o (track_frame_start),
      .track_frame_frac_o  (track_frame_frac),
      .track_freq_offset_o (track_freq_offset),
      .track_freq_word_o   (track_freq_word),
      .track_lock_o        (track_lock),
      .track_timing_valid_o(track_timing_valid),
      .track_freq_valid_o  (track_freq_valid),
      .track_timing_error_o(track_timing_error),
      .track_freq_error_o  (track_freq_error),
      .track_earlier_set_o (track_earlier_set),
      .track_stale_count_o (stale_count)
  );

  typedef struct {
    int unsigned carrier;
    int unsigned entry;
    int unsigned gen;
    int unsigned slot;
    longint unsigned frame_start;
    int unsigned frac;
    longint unsigned freq_offset;
    longint unsigned word;
    int unsigned lock;
    int unsigned timing_valid;
    int unsigned freq_valid;
    int unsigned timing_code;
    int unsigned freq_code;
    int unsigned earlier_set;
  } report_t;

  typedef struct {
    int unsigned carrier;
    int unsigned entry;
    int unsigned gen;
    longint unsigned frame_start;
    int unsigned frac;
    longint unsigned word;
    longint unsigned effective;
    int unsigned param_set;
    bit initial_set;
  } command_t;

  // every cell tracked, with the subframe mask of its vectors
  always_comb begin
    for (int index = 0; index < NUM_CELLS; index++) begin
      cell_cfg[index] = '0;
      cell_cfg[index].state = CELL_TRACK;
      cell_cfg[index].gen = entry_gen[index];
      cell_cfg[index].dl_subframe_mask = cell_mask[index];
    end
  end

  report_t reports[$];
  command_t commands[$];
  int errors = 0;
  int reports_checked = 0;
  int earlier_seen = 0;
  int commands_checked = 0;
  int lock_seen[4];
  int unsigned backpressure = 0;
  // results and commands of different cells may come in any order, each cell's in its own
  bit any_order = 1'b0;
  longint unsigned cycle = 0;
  bit chain_known[NUM_CELLS];
  longint unsigned chain_word[NUM_CELLS];
  longint unsigned chain_offset[NUM_CELLS];
  int fd;

  task automatic fail(string message);
    errors++;
    $error("%s", message);
    if (errors > 20) $fatal(1, "TEST FAILED: too many errors");
  endtask

  function automatic longint unsigned distance(longint unsigned a, longint unsigned b, int width);
    longint unsigned mask;
    longint unsigned up;
    longint unsigned down;
    mask = width == 64 ? '1 : (64'd1 << width) - 1;
    up   = (a - b) & mask;
    down = (b - a) & mask;
    return up < down ? up : down;
  endfunction

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 64'(WATCHDOG_CYCLES)) $fatal(1, "TEST FAILED: watchdog after %0d cycles", cycle);
  end

  // command ready, with long refusals in the hold-over case
  int unsigned refuse_left = 0;
  always @(posedge clk) begin
    if (backpressure == 0) begin
      cmd_ready <= 1'b1;
    end else if (refuse_left != 0) begin
      cmd_ready   <= 1'b0;
      refuse_left <= refuse_left - 1;
    end else if ($urandom_range(0, 99) < 20) begin
      cmd_ready   <= 1'b0;
      refuse_left <= $urandom_range(1, 400);
    end else begin
      cmd_ready <= 1'b1;
    end
  end

  // hold-over stability, seen from the scheduler side
  logic held_q = 1'b0;
  hoh_loop_cmd_t held_cmd_q;
  always @(posedge clk) begin
    if (rst_n && held_q && !(cmd_valid && cmd == held_cmd_q)) begin
      fail("command changed or withdrawn before it was accepted");
    end
    held_q <= rst_n && cmd_valid && !cmd_ready;
    held_cmd_q <= cmd;
  end

  // commands queued and not yet accepted, at most the four of the command fifo
  localparam int COMMANDS_HELD_MAX = 4;
  int commands_held = 0;
  int commands_held_peak = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      commands_held <= 0;
    end else begin
      int held;
      held = commands_held + int'(load_valid && load_ready) + int'(track_valid) -
          int'(cmd_valid && cmd_ready);
      if (held > COMMANDS_HELD_MAX) begin
        fail($sformatf(
             "%0d commands held for the scheduler, the fifo takes %0d", held, COMMANDS_HELD_MAX));
      end
      if (held > commands_held_peak) commands_held_peak = held;
      commands_held <= held;
    end
  end

  // cycles from a measurement taken by the sequencer to its result
  longint unsigned taken_cycle = 0;
  int update_min = 1 << 30;
  int update_max = 0;
  always @(posedge clk) begin
    if (rst_n && u_dut.state_rd_en) taken_cycle <= cycle;
    if (rst_n && track_valid) begin
      if (int'(cycle - taken_cycle) < update_min) update_min = int'(cycle - taken_cycle);
      if (int'(cycle - taken_cycle) > update_max) update_max = int'(cycle - taken_cycle);
    end
  end

  // records
  always @(posedge clk) begin
    if (rst_n && track_valid) begin
      report_t expected;
      longint unsigned dut_time;
      longint unsigned exp_time;
      int position;
      position = 0;
      if (any_order) begin
        position = -1;
        foreach (reports[index]) begin
          if (position < 0 && reports[index].carrier == int'(track_carrier) &&
              reports[index].entry == int'(track_entry)) begin
            position = index;
          end
        end
      end
      if (reports.size() == 0 || position < 0) begin
        fail($sformatf("unexpected loop result for %0d/%0d slot %0d", track_carrier, track_entry,
                       track_slot));
      end else begin
        expected = reports[position];
        reports.delete(position);
        dut_time = {track_frame_start, track_frame_frac};
        exp_time = {expected.frame_start[47:0], expected.frac[7:0]};
        if (track_carrier != expected.carrier || track_entry != expected.entry ||
            track_gen != expected.gen || track_slot != expected.slot) begin
          fail($sformatf(
               "result for %0d/%0d gen %0d slot %0d, expected %0d/%0d gen %0d slot %0d",
               track_carrier,
               track_entry,
               track_gen,
               track_slot,
               expected.carrier,
               expected.entry,
               expected.gen,
               expected.slot
               ));
        end
        if (distance(dut_time, exp_time, 56) > TIMING_TOLERANCE) begin
          fail($sformatf(
               "cell %0d/%0d slot %0d timing %h, model %h",
               track_carrier,
               track_entry,
               track_slot,
               dut_time,
               exp_time
               ));
        end
        if (distance(
                64'(track_freq_offset) & 64'hFFFF_FFFF, expected.freq_offset, 32
            ) > FREQ_TOLERANCE) begin
          fail($sformatf(
               "cell %0d/%0d slot %0d frequency %h, model %h",
               track_carrier,
               track_entry,
               track_slot,
               track_freq_offset,
               expected.freq_offset
               ));
        end
        if (distance(64'(track_freq_word), expected.word, 32) > WORD_TOLERANCE) begin
          fail($sformatf(
               "cell %0d/%0d slot %0d word %h, model %h",
               track_carrier,
               track_entry,
               track_slot,
               track_freq_word,
               expected.word
               ));
        end
        if (track_lock != expected.lock) begin
          fail($sformatf(
               "cell %0d/%0d slot %0d lock %0d, model %0d",
               track_carrier,
               track_entry,
               track_slot,
               track_lock,
               expected.lock
               ));
        end
        if (track_timing_valid != expected.timing_valid[0] ||
            track_freq_valid != expected.freq_valid[0] ||
            16'(track_timing_error) != expected.timing_code[15:0] ||
            16'(track_freq_error) != expected.freq_code[15:0]) begin
          fail($sformatf(
               "cell %0d/%0d slot %0d errors %0d %0d %h %h, model %0d %0d %h %h",
               track_carrier,
               track_entry,
               track_slot,
               track_timing_valid,
               track_freq_valid,
               track_timing_error,
               track_freq_error,
               expected.timing_valid,
               expected.freq_valid,
               expected.timing_code,
               expected.freq_code
               ));
        end
        if (track_earlier_set != expected.earlier_set[0]) begin
          fail($sformatf(
               "cell %0d/%0d slot %0d earlier set %0d, model %0d",
               track_carrier,
               track_entry,
               track_slot,
               track_earlier_set,
               expected.earlier_set
               ));
        end
        if (track_earlier_set) earlier_seen++;
        lock_seen[track_lock]++;
        reports_checked++;
      end
    end
  end

  // commands
  always @(posedge clk) begin
    if (rst_n && cmd_valid && cmd_ready) begin
      command_t expected;
      int cell_index;
      int position;
      cell_index = int'(cmd.carrier) * ENTRIES_PER_CARRIER_MAX + int'(cmd.entry);
      position = 0;
      if (any_order) begin
        position = -1;
        foreach (commands[index]) begin
          if (position < 0 && commands[index].carrier == int'(cmd.carrier) &&
              commands[index].entry == int'(cmd.entry)) begin
            position = index;
          end
        end
      end
      if (commands.size() == 0 || position < 0) begin
        fail("unexpected loop command");
      end else begin
        expected = commands[position];
        commands.delete(position);
        if (cmd.carrier != expected.carrier || cmd.entry != expected.entry ||
            cmd.gen != expected.gen || !cmd.set_timing || !cmd.set_freq) begin
          fail($sformatf(
               "command for %0d/%0d gen %0d, expected %0d/%0d gen %0d",
               cmd.carrier,
               cmd.entry,
               cmd.gen,
               expected.carrier,
               expected.entry,
               expected.gen
               ));
        end
        if (distance(
                {cmd.frame_start, cmd.frame_frac},
                {expected.frame_start[47:0], expected.frac[7:0]},
                56
            ) > TIMING_TOLERANCE) begin
          fail($sformatf(
               "command %0d/%0d timing %h.%h, model %h.%h",
               cmd.carrier,
               cmd.entry,
               cmd.frame_start,
               cmd.frame_frac,
               expected.frame_start,
               expected.frac
               ));
        end
        if (distance(64'(cmd.freq_word), expected.word, 32) > WORD_TOLERANCE) begin
          fail($sformatf(
               "command %0d/%0d word %h, model %h",
               cmd.carrier,
               cmd.entry,
               cmd.freq_word,
               expected.word
               ));
        end
        if (int'(cmd.param_set) != expected.param_set) begin
          fail($sformatf(
               "command %0d/%0d set %0d, model %0d",
               cmd.carrier,
               cmd.entry,
               cmd.param_set,
               expected.param_set
               ));
        end
        if (64'(cmd.effective_index) != expected.effective) begin
          fail($sformatf(
               "command %0d/%0d effective index %h, model %h",
               cmd.carrier,
               cmd.entry,
               cmd.effective_index,
               expected.effective
               ));
        end

        // offset chain of the rotator sets, old set's offset in every later command
        if (expected.initial_set) begin
          if (cmd.phase_offset != '0) fail("initial command with a nonzero phase offset");
          chain_known[cell_index] = 1'b1;
        end else if (!chain_known[cell_index]) begin
          fail("command before the cell's initial command");
        end else if (64'(cmd.phase_offset) != chain_offset[cell_index]) begin
          fail($sformatf(
               "command %0d/%0d phase offset %h, chain gives %h",
               cmd.carrier,
               cmd.entry,
               cmd.phase_offset,
               chain_offset[cell_index]
               ));
        end
        if (expected.initial_set) begin
          chain_offset[cell_index] = '0;
        end else begin
          chain_offset[cell_index] = (chain_offset[cell_index] +
                                (chain_word[cell_index] - 64'(cmd.freq_word)) * 64'(cmd.effective_index[31:0]))
                               & 64'hFFFF_FFFF;
        end
        chain_word[cell_index] = 64'(cmd.freq_word);
        commands_checked++;
      end
    end
  end

  // stimulus
  string vectors;
  string op;
  int count;

  task automatic read_command(bit initial_set);
    command_t expected;
    string tag;
    count = $fscanf(
        fd,
        " %s %d %d %d %h %h %h %h %d",
        tag,
        expected.carrier,
        expected.entry,
        expected.gen,
        expected.frame_start,
        expected.frac,
        expected.word,
        expected.effective,
        expected.param_set
    );
    if (count != 9 || tag != "X") $fatal(1, "TEST FAILED: bad command line after %s", op);
    expected.initial_set = initial_set;
    commands.push_back(expected);
  endtask

  task automatic read_expect();
    report_t expected;
    count = $fscanf(
        fd,
        " %d %d %d %d %h %h %h %h %d %d %d %h %h %d",
        expected.carrier,
        expected.entry,
        expected.gen,
        expected.slot,
        expected.frame_start,
        expected.frac,
        expected.freq_offset,
        expected.word,
        expected.lock,
        expected.timing_valid,
        expected.freq_valid,
        expected.timing_code,
        expected.freq_code,
        expected.earlier_set
    );
    if (count != 14) $fatal(1, "TEST FAILED: bad expectation line");
    reports.push_back(expected);
    read_command(1'b0);
  endtask

  // inputs change at the falling edge, and ready is taken there for the next rising edge
  task automatic handshake(bit load);
    bit taken;
    do begin
      taken = load ? load_ready : meas_ready;
      @(negedge clk);
    end while (!taken);
  endtask

  task automatic do_load();
    int unsigned carrier, entry, gen, lock;
    longint unsigned start, frac, freq, ifo, word;
    count = $fscanf(fd, " %d %d %d %h %h %h %h %h %d", carrier, entry, gen, start, frac, freq, ifo,
                    word, lock);
    if (count != 9) $fatal(1, "TEST FAILED: bad load line");
    entry_gen[carrier*ENTRIES_PER_CARRIER_MAX+entry] = GEN_W'(gen);
    @(negedge clk);
    load_carrier <= CARRIER_W'(carrier);
    load_entry <= ENTRY_W'(entry);
    load_gen <= GEN_W'(gen);
    load_frame_start <= INDEX_W'(start);
    load_frame_frac <= FRAC_W'(frac);
    load_freq <= FREQ_W'(freq);
    load_ifo <= IFO_W'(ifo);
    load_freq_word <= PHASE_W'(word);
    load_lock <= hoh_lock_e'(lock);
    load_valid <= 1'b1;
    handshake(1'b1);
    load_valid <= 1'b0;
    read_command(1'b1);
  endtask

  task automatic do_meas();
    int unsigned carrier, entry, gen, slot, invalid, dropped, timing_valid, freq_valid, param_set;
    longint unsigned timing_code, angle, span, sinr;
    string   tag;
    count = $fscanf(
        fd,
        " %d %d %d %d %d %d %d %h %d %h %h %h %d",
        carrier,
        entry,
        gen,
        slot,
        invalid,
        dropped,
        timing_valid,
        timing_code,
        freq_valid,
        angle,
        span,
        sinr,
        param_set
    );
    if (count != 13) $fatal(1, "TEST FAILED: bad measurement line");
    repeat ($urandom_range(0, 3)) @(posedge clk);
    @(negedge clk);
    meas <= '0;
    meas.carrier <= CARRIER_W'(carrier);
    meas.entry <= ENTRY_W'(entry);
    meas.gen <= GEN_W'(gen);
    meas.slot <= SLOT_W'(slot);
    meas.invalid <= invalid[0];
    meas.dropped <= dropped[0];
    meas.timing_valid <= timing_valid[0];
    meas.timing_error <= 16'(timing_code);
    meas.freq_valid <= freq_valid[0];
    meas.freq_angle <= 16'(angle);
    meas.freq_span <= 12'(span);
    meas.sinr <= DB_W'(sinr);
    meas.param_set <= PARAM_SET_W'(param_set);
    meas_valid <= 1'b1;
    handshake(1'b0);
    meas_valid <= 1'b0;
    count = $fscanf(fd, " %s", tag);
    if (tag == "E") begin
      read_expect();
    end else begin
      op = tag;
      dispatch();
    end
  endtask

  task automatic drain();
    int unsigned quiet;
    quiet = 0;
    while (quiet < 300) begin
      @(posedge clk);
      quiet = (reports.size() == 0 && commands.size() == 0 && !cmd_valid) ? quiet + 1 : 0;
    end
  endtask

  task automatic dispatch();
    int unsigned carrier, entry, gen, bw, expected_stale;
    longint unsigned dll_acq, dll_trk, fll_acq, fll_trk, windows, lock_errors, sinr;
    case (op)
      "C": begin
        count = $fscanf(
            fd,
            " %d %d %h %h %h %h %h %h %h",
            carrier,
            bw,
            dll_acq,
            dll_trk,
            fll_acq,
            fll_trk,
            windows,
            lock_errors,
            sinr
        );
        if (count != 9) $fatal(1, "TEST FAILED: bad configuration line");
        cfg_bw[carrier] = hoh_bw_e'(bw);
        cfg_dll_acq[carrier] = 32'(dll_acq);
        cfg_dll_trk[carrier] = 32'(dll_trk);
        cfg_fll_acq[carrier] = 32'(fll_acq);
        cfg_fll_trk[carrier] = 32'(fll_trk);
        cfg_lock_windows[carrier] = 16'(windows);
        cfg_lock_errors[carrier] = 32'(lock_errors);
        cfg_lock_sinr[carrier] = 16'(sinr);
      end
      "B": count = $fscanf(fd, " %d", backpressure);
      "O": any_order = 1'b1;
      "E": read_expect();
      "T": begin
        longint unsigned mask;
        count = $fscanf(fd, " %d %d %h", carrier, entry, mask);
        if (count != 3) $fatal(1, "TEST FAILED: bad mask line");
        cell_mask[carrier*ENTRIES_PER_CARRIER_MAX+entry] = 10'(mask);
      end
      "I": begin
        longint unsigned index;
        count = $fscanf(fd, " %d %h", carrier, index);
        if (count != 2) $fatal(1, "TEST FAILED: bad index line");
        @(negedge clk);
        carrier_index[carrier] <= INDEX_W'(index);
      end
      "L": do_load();
      "M": do_meas();
      "W": drain();
      "K": begin
        count = $fscanf(fd, " %d", expected_stale);
        if (stale_count != 16'(expected_stale)) begin
          fail($sformatf("stale count %0d, expected %0d", stale_count, expected_stale));
        end
      end
      "G": begin
        count = $fscanf(fd, " %d %d %d", carrier, entry, gen);
        entry_gen[carrier*ENTRIES_PER_CARRIER_MAX+entry] = GEN_W'(gen);
      end
      "S": begin
        count = $fscanf(fd, " %d", carrier);
        @(negedge clk);
        soft_reset[carrier] <= 1'b1;
        repeat (4) @(negedge clk);
        soft_reset[carrier] <= 1'b0;
        @(negedge clk);
      end
      "R": begin
        @(negedge clk);
        rst_n <= 1'b0;
        meas_valid <= 1'b0;
        load_valid <= 1'b0;
        repeat (3) @(negedge clk);
        reports.delete();
        commands.delete();
        chain_known = '{default: 1'b0};
        rst_n <= 1'b1;
      end
      default: $fatal(1, "TEST FAILED: unknown line %s", op);
    endcase
  endtask

  initial begin
    rst_n = 1'b0;
    soft_reset = '0;
    entry_gen = '0;
    carrier_index = '0;
    cell_mask = '{default: 10'h3FF};
    load_valid = 1'b0;
    meas_valid = 1'b0;
    meas = '0;
    cmd_ready = 1'b1;
    load_carrier = '0;
    load_entry = '0;
    load_gen = '0;
    load_frame_start = '0;
    load_frame_frac = '0;
    load_freq = '0;
    load_ifo = '0;
    load_freq_word = '0;
    load_lock = LOCK_ACQUIRING;
    chain_known = '{default: 1'b0};
    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "TEST FAILED: no +vectors");
    fd = $fopen(vectors, "r");
    if (fd == 0) $fatal(1, "TEST FAILED: cannot open %s", vectors);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    forever begin
      count = $fscanf(fd, " %s", op);
      if (count != 1) $fatal(1, "TEST FAILED: vectors end without Q");
      if (op == "Q") break;
      dispatch();
    end
    drain();
    if (reports.size() != 0 || commands.size() != 0) fail("expected outputs never came");
    if (reports_checked == 0 || commands_checked == 0) fail("nothing was checked");
    if (any_order && lock_seen[LOCK_HOLDOVER] == 0) fail("no masked slot of a locked cell");
    // refusals must fill the fifo, or the bound above was never tested
    if (backpressure != 0 && commands_held_peak != COMMANDS_HELD_MAX) begin
      fail($sformatf("at most %0d commands held under refusals", commands_held_peak));
    end
    $display(
        "loop: %0d results and %0d commands checked, lock states %0d %0d %0d %0d in %0d cycles",
        reports_checked, commands_checked, lock_seen[0], lock_seen[1], lock_seen[2], lock_seen[3],
        cycle);
    $display("loop: update %0d to %0d cycles, at most %0d commands held, %0d results on an earlier set",
             update_min, update_max, commands_held_peak, earlier_seen);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
