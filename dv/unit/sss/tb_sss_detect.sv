module tb_sss_detect;
  import hoh_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 4_000_000;
  localparam int unsigned NUM_CELLS = NUM_CARRIERS_MAX * ENTRIES_PER_CARRIER_MAX;
  localparam int CONF_TOLERANCE = 32;
  localparam int BEATS = 64;
  localparam int POINTS = 128;
  localparam int RESULT_TIMEOUT = 20_000;
  // result latency after the last pss beat, for one and for four usable positions, and what the
  // joint estimate's slope, angle and two more channel passes add
  localparam int LATENCY_ONE = 460;
  localparam int LATENCY_FOUR_MIN = 1468;
  localparam int LATENCY_FOUR_MAX = 1471;
  localparam int LATENCY_JOINT = 215;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  logic [NUM_CARRIERS_MAX-1:0] soft_reset;
  logic [NUM_CELLS-1:0][GEN_W-1:0] entry_gen;
  logic cfg_joint;
  logic req_valid;
  logic req_ready;
  logic [CARRIER_W-1:0] req_carrier;
  logic [ENTRY_W-1:0] req_entry;
  logic [GEN_W-1:0] req_gen;
  logic [1:0] req_root;
  logic signed [IFO_W-1:0] req_ifo;
  logic [3:0] req_positions;
  logic busy;
  logic elem_valid;
  hoh_elem_beat_t elem;
  logic result_valid;
  hoh_sss_result_t result;
  logic tbl_valid;
  logic tbl_ready;
  logic tbl_write;
  logic tbl_signs;
  logic [8:0] tbl_index;
  logic tbl_word;
  logic [31:0] tbl_wdata;
  logic tbl_done;
  logic [31:0] tbl_rdata;

  hoh_sss_detect u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .soft_reset_i      (soft_reset),
      .entry_gen_i       (entry_gen),
      .cfg_smooth_i      (cfg_joint),
      .req_valid_i       (req_valid),
      .req_ready_o       (req_ready),
      .req_carrier_i     (req_carrier),
      .req_entry_i       (req_entry),
      .req_gen_i         (req_gen),
      .req_root_i        (req_root),
      .req_ifo_i         (req_ifo),
      .req_positions_i   (req_positions),
      .busy_o            (busy),
      .elem_valid_i      (elem_valid),
      .elem_i            (elem),
      .sss_result_valid_o(result_valid),
      .sss_result_o      (result),
      .tbl_valid_i       (tbl_valid),
      .tbl_ready_o       (tbl_ready),
      .tbl_write_i       (tbl_write),
      .tbl_signs_i       (tbl_signs),
      .tbl_index_i       (tbl_index),
      .tbl_word_i        (tbl_word),
      .tbl_wdata_i       (tbl_wdata),
      .tbl_done_o        (tbl_done),
      .tbl_rdata_o       (tbl_rdata)
  );

  int fd;
  int count;
  int errors = 0;
  int results_checked = 0;
  int identities_checked = 0;
  int truths_checked = 0;
  int truth_failures = 0;
  int conf_worst = 0;
  int latency_min = 1 << 30;
  int latency_max = 0;
  int latency_last = 0;
  int latencies_checked = 0;
  longint unsigned cycle = 0;
  longint unsigned last_beat_cycle = 0;
  int results_seen = 0;
  int results_expected = 0;
  hoh_sss_result_t last_result;
  string op;
  string vectors;

  task automatic fail(string message);
    errors++;
    $error("%s", message);
    if (errors > 20) $fatal(1, "TEST FAILED: too many errors");
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 64'(WATCHDOG_CYCLES)) $fatal(1, "TEST FAILED: watchdog after %0d cycles", cycle);
  end

  // results
  always @(posedge clk) begin
    if (rst_n && result_valid) begin
      int latency;
      results_seen++;
      last_result <= result;
      latency = int'(cycle - last_beat_cycle);
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
      latency_last = latency;
      if (results_seen > results_expected) fail("result without a request that should give one");
    end
  end

  // tables through the register port
  task automatic table_access(bit write, bit signs, int index, bit word, logic [31:0] data,
                              output logic [31:0] read_data);
    bit taken;
    @(negedge clk);
    tbl_valid <= 1'b1;
    tbl_write <= write;
    tbl_signs <= signs;
    tbl_index <= 9'(index);
    tbl_word  <= word;
    tbl_wdata <= data;
    do begin
      taken = tbl_ready;
      @(negedge clk);
    end while (!taken);
    tbl_valid <= 1'b0;
    while (!tbl_done) @(negedge clk);
    read_data = tbl_rdata;
  endtask

  task automatic do_table();
    int signs, index;
    logic [31:0] low, high, readback;
    count = $fscanf(fd, " %d %d %h %h", signs, index, low, high);
    if (count != 4) $fatal(1, "TEST FAILED: bad table line");
    table_access(1'b1, signs[0], index, 1'b0, low, readback);
    table_access(1'b1, signs[0], index, 1'b1, high, readback);
    table_access(1'b0, signs[0], index, 1'b0, '0, readback);
    if (readback != low)
      fail($sformatf("table %0d entry %0d word 0 reads %h", signs, index, readback));
    table_access(1'b0, signs[0], index, 1'b1, '0, readback);
    if (readback != {2'b00, high[29:0]}) begin
      fail($sformatf("table %0d entry %0d word 1 reads %h", signs, index, readback));
    end
  endtask

  // request
  int unsigned cur_carrier, cur_entry, cur_gen;
  int cur_ifo;
  logic [3:0] cur_usable;
  bit last_job_pss;

  task automatic do_request();
    int unsigned root, positions, joint;
    bit taken;
    count = $fscanf(
        fd,
        " %d %d %d %d %d %d %d",
        cur_carrier,
        cur_entry,
        cur_gen,
        root,
        cur_ifo,
        positions,
        joint
    );
    if (count != 7) $fatal(1, "TEST FAILED: bad request line");
    cur_usable = 4'(positions);
    entry_gen[cur_carrier*ENTRIES_PER_CARRIER_MAX+cur_entry] = GEN_W'(cur_gen);
    @(negedge clk);
    while (busy) @(negedge clk);
    req_valid <= 1'b1;
    req_carrier <= CARRIER_W'(cur_carrier);
    req_entry <= ENTRY_W'(cur_entry);
    req_gen <= GEN_W'(cur_gen);
    req_root <= 2'(root);
    req_ifo <= IFO_W'(cur_ifo);
    req_positions <= 4'(positions);
    cfg_joint <= joint[0];
    do begin
      taken = req_ready;
      @(negedge clk);
    end while (!taken);
    req_valid <= 1'b0;
  endtask

  // one job as the post-fft unit sends it, natural bin order
  task automatic send_beat(hoh_elem_beat_t beat);
    @(negedge clk);
    elem_valid <= 1'b1;
    elem <= beat;
    @(negedge clk);
    elem_valid <= 1'b0;
  endtask

  task automatic foreign_beat();
    hoh_elem_beat_t beat;
    beat = '0;
    beat.tag.job_type = $urandom_range(0, 1) ? JOB_TRACK : JOB_SSS;
    beat.tag.carrier = CARRIER_W'(cur_carrier);
    beat.tag.entry = ENTRY_W'(cur_entry + 1);
    beat.tag.gen = GEN_W'(cur_gen);
    beat.lane_valid = 2'b11;
    beat.elem0.kind = ELEM_SSS;
    beat.elem0.k = SUBC_W'(5);
    beat.elem0.value = '{re: 16'sd20000, im: -16'sd20000};
    beat.elem1 = beat.elem0;
    beat.last = 1'b1;
    send_beat(beat);
  endtask

  task automatic do_job();
    int kind, position, antenna, exponent, invalid, limit;
    int values_re[65];
    int values_im[65];
    hoh_elem_beat_t beat;
    count = $fscanf(fd, " %d %d %d %d %d", kind, position, antenna, exponent, invalid);
    if (count != 5) $fatal(1, "TEST FAILED: bad job line");
    if (kind == 0 && invalid != 0) cur_usable[position] = 1'b0;
    last_job_pss = kind != 0;
    count = $fscanf(fd, " %s", op);
    if (op != "V") $fatal(1, "TEST FAILED: job without values");
    limit = kind == 0 ? 32 : 31;
    for (int k = -limit; k <= limit; k++) begin
      if (k == 0) continue;
      count = $fscanf(fd, " %d %d", values_re[k+32], values_im[k+32]);
      if (count != 2) $fatal(1, "TEST FAILED: short value line");
    end
    if ($urandom_range(0, 3) == 0) foreign_beat();
    repeat ($urandom_range(0, 4)) @(negedge clk);
    @(negedge clk);
    for (int j = 0; j < BEATS; j++) begin
      beat = '0;
      beat.first = j == 0;
      beat.last = j == BEATS - 1;
      beat.tag.job_type = kind == 0 ? JOB_SSS : JOB_PSS;
      beat.tag.carrier = CARRIER_W'(cur_carrier);
      beat.tag.antenna = antenna[0];
      beat.tag.entry = ENTRY_W'(cur_entry);
      beat.tag.gen = GEN_W'(cur_gen);
      beat.tag.position = 2'(position);
      beat.tag.size = FFT_128;
      beat.tag.ifo = IFO_W'(cur_ifo);
      beat.tag.invalid = invalid[0];
      beat.exponent = EXP_W'(exponent);
      for (int lane = 0; lane < 2; lane++) begin
        int k;
        hoh_elem_t element;
        k = ((2 * j + lane - cur_ifo + POINTS / 2 + POINTS) % POINTS) - POINTS / 2;
        element = '0;
        element.kind = kind == 0 ? ELEM_SSS : ELEM_PSS;
        element.k = SUBC_W'(k);
        if (k != 0 && k <= limit && k >= -limit) begin
          beat.lane_valid[lane] = 1'b1;
          element.value.re = 16'(values_re[k+32]);
          element.value.im = 16'(values_im[k+32]);
        end
        if (lane == 0) beat.elem0 = element;
        else beat.elem1 = element;
      end
      elem_valid <= 1'b1;
      elem <= beat;
      @(negedge clk);
    end
    elem_valid <= 1'b0;
    last_beat_cycle = cycle;
  endtask

  task automatic do_expect();
    int valid, group, half, tdd, extended, ifo, confidence, check, truth, floor, waited, difference;
    int usable_count;
    count = $fscanf(
        fd,
        " %d %d %d %d %d %d %d %d %d %d",
        valid,
        group,
        half,
        tdd,
        extended,
        ifo,
        confidence,
        check,
        truth,
        floor
    );
    if (count != 10) $fatal(1, "TEST FAILED: bad expectation line");
    results_expected++;
    waited = 0;
    while (results_seen < results_expected && waited < RESULT_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    if (results_seen < results_expected) begin
      fail("no result");
      results_seen = results_expected;
      return;
    end
    if (last_result.carrier != CARRIER_W'(cur_carrier) || last_result.entry != ENTRY_W'(cur_entry) ||
        last_result.gen != GEN_W'(cur_gen) || last_result.valid != valid[0]) begin
      fail($sformatf(
           "result for %0d/%0d gen %0d valid %0d",
           last_result.carrier,
           last_result.entry,
           last_result.gen,
           last_result.valid
           ));
    end
    difference = int'(last_result.confidence) - confidence;
    if (difference < 0) difference = -difference;
    if (difference > conf_worst) conf_worst = difference;
    if (difference > CONF_TOLERANCE) begin
      fail($sformatf("confidence %0d, reference %0d", last_result.confidence, confidence));
    end
    // the latency is given from the last pss beat, so only a detection whose last job was a pss
    // job is timed
    usable_count = $countones(cur_usable);
    if (valid != 0 && last_job_pss && usable_count inside {1, 4}) begin
      int extra;
      extra = cfg_joint ? LATENCY_JOINT : 0;
      latencies_checked++;
      if (usable_count == 1 && latency_last != LATENCY_ONE + extra) begin
        fail($sformatf("one position took %0d cycles, not %0d", latency_last, LATENCY_ONE + extra));
      end
      if (usable_count == 4 &&
          !(latency_last inside {[LATENCY_FOUR_MIN + extra : LATENCY_FOUR_MAX + extra]})) begin
        fail($sformatf(
             "four positions took %0d cycles, not %0d to %0d",
             latency_last,
             LATENCY_FOUR_MIN + extra,
             LATENCY_FOUR_MAX + extra
             ));
      end
    end
    if (check != 0) begin
      identities_checked++;
      if (int'(last_result.group) != group || int'(last_result.half_frame) != half ||
          int'(last_result.tdd) != tdd || int'(last_result.extended_cp) != extended ||
          int'(last_result.ifo) != ifo) begin
        fail($sformatf(
             "identity %0d/%0d tdd %0d ext %0d ifo %0d, reference %0d/%0d %0d %0d %0d",
             last_result.group,
             last_result.half_frame,
             last_result.tdd,
             last_result.extended_cp,
             $signed(
                 last_result.ifo
             ),
             group,
             half,
             tdd,
             extended,
             ifo
             ));
      end
    end
    if (truth >= 0) begin
      truths_checked++;
      if (int'(last_result.group) != truth) begin
        truth_failures++;
        fail($sformatf("N1 %0d, planted %0d", last_result.group, truth));
      end
      // a floor asks for the confidence that confirms the cell
      if (floor >= 0 && int'(last_result.confidence) < floor) begin
        truth_failures++;
        fail($sformatf(
             "N1 %0d at confidence %0d, below %0d", last_result.group, last_result.confidence, floor
             ));
      end
    end
    $display(
        "sss: result N1 %0d half %0d tdd %0d extended %0d ifo %0d confidence %0d, reference %0d %0d",
        last_result.group, last_result.half_frame, last_result.tdd, last_result.extended_cp,
        $signed(last_result.ifo), last_result.confidence, group, confidence);
    results_checked++;
  endtask

  task automatic dispatch();
    int carrier, entry, gen;
    case (op)
      "T": do_table();
      "Q": do_request();
      "J": do_job();
      "E": do_expect();
      "#": void'($fgets(op, fd));
      "R": begin
        @(negedge clk);
        rst_n <= 1'b0;
        elem_valid <= 1'b0;
        repeat (3) @(negedge clk);
        rst_n <= 1'b1;
        @(negedge clk);
        if (busy) fail("busy after reset");
      end
      "G": begin
        count = $fscanf(fd, " %d %d %d", carrier, entry, gen);
        entry_gen[carrier*ENTRIES_PER_CARRIER_MAX+entry] = GEN_W'(gen);
        repeat (3) @(negedge clk);
        if (busy) fail("busy after a generation change");
      end
      "S": begin
        count = $fscanf(fd, " %d", carrier);
        @(negedge clk);
        soft_reset[carrier] <= 1'b1;
        repeat (2) @(negedge clk);
        soft_reset[carrier] <= 1'b0;
        @(negedge clk);
        if (busy) fail("busy after a soft reset");
      end
      default: $fatal(1, "TEST FAILED: unknown line %s", op);
    endcase
  endtask

  initial begin
    rst_n = 1'b0;
    soft_reset = '0;
    entry_gen = '0;
    cfg_joint = 1'b0;
    req_valid = 1'b0;
    req_carrier = '0;
    req_entry = '0;
    req_gen = '0;
    req_root = '0;
    req_ifo = '0;
    req_positions = '0;
    elem_valid = 1'b0;
    elem = '0;
    tbl_valid = 1'b0;
    tbl_write = 1'b0;
    tbl_signs = 1'b0;
    tbl_index = '0;
    tbl_word = 1'b0;
    tbl_wdata = '0;
    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "TEST FAILED: no +vectors");
    fd = $fopen(vectors, "r");
    if (fd == 0) $fatal(1, "TEST FAILED: cannot open %s", vectors);
    repeat (5) @(negedge clk);
    rst_n <= 1'b1;
    forever begin
      count = $fscanf(fd, " %s", op);
      if (count != 1) $fatal(1, "TEST FAILED: vectors end without Z");
      if (op == "Z") break;
      dispatch();
    end
    repeat (100) @(negedge clk);
    if (results_seen != results_expected) fail("more results than requests");
    if (results_checked == 0) fail("nothing was checked");
    $display("sss: %0d results, %0d identities, %0d planted identities (%0d wrong)",
             results_checked, identities_checked, truths_checked, truth_failures);
    $display("sss: confidence worst difference %0d (1/256 dB), latency %0d to %0d cycles",
             conf_worst, latency_min, latency_max);
    $display("sss: latency checked on %0d results", latencies_checked);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
