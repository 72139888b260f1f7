// a PENDING entry that firmware leaves unanswered, and the cycle it was first seen in
typedef struct {
  int unsigned cell_number;
  int unsigned cell_id;
  longint cycle;
} hoh_pending_seen_t;

class hoh_firmware;
  hoh_axil_master bus;
  hoh_scoreboard scoreboard;
  virtual hoh_pins_if pins;
  string folder;
  bit receiver = 1'b0;
  int unsigned carriers = 2;
  longint unsigned ring_base = 40'h00_4000_0000;
  int unsigned ring_size = 16;
  int unsigned ring_rd = 0;
  longint pending_delay_cycles = 0;
  bit answer_carrier[2] = '{1'b1, 1'b1};
  longint answer_due[int unsigned];
  hoh_pending_seen_t unanswered[$];
  int unsigned unanswered_gen[int unsigned];
  int unsigned search_half_frames = 4;
  int unsigned ring_service_every = 1;
  int unsigned record_irqs = 0;
  int unsigned table_ready_accepted = 0;
  logic [31:0] confirm_starts_at_pending[2];
  logic [31:0] confirm_starts_at_answer[2];
  logic [31:0] pending_map_at_answer;
  int unsigned irq_mask = HOH_IRQ_RECORD | HOH_IRQ_CELL_PENDING | HOH_IRQ_CELL_LOST | HOH_IRQ_PENDING_TIMEOUT
                          | HOH_IRQ_DMA_ERROR | HOH_IRQ_RING_FULL | HOH_IRQ_SNAPSHOT | HOH_IRQ_DEADLINE_DROP;
  int unsigned irq_seen[int unsigned];
  bit table_ready_sent[int unsigned];
  int cell_of_entry[int unsigned];

  function new(hoh_axil_master bus, hoh_scoreboard scoreboard, virtual hoh_pins_if pins, string folder);
    this.bus = bus;
    this.scoreboard = scoreboard;
    this.pins = pins;
    this.folder = folder;
  endfunction

  function int unsigned carrier_reg(int c, int unsigned offset);
    return HOH_CARRIER_BASE(c) + offset;
  endfunction

  function int unsigned cell_reg(int unsigned cell_number, int unsigned offset);
    return HOH_CELL_BASE(cell_number) + offset;
  endfunction

  task identify();
    bus.expect_read(HOH_VERSION, HOH_VERSION_RESET);
    bus.expect_read(HOH_BUILD, receiver ? HOH_BUILD_RECEIVER_VALUE : HOH_BUILD_SCANNER_VALUE);
  endtask

  task wait_replicas();
    bit ready;
    bus.poll(HOH_STATUS, HOH_STATUS_REPLICA_READY_MASK, 1, 20_000 + 200, ready, 256);
    void'(hoh_tb_log::check(ready, "replica_ready", "STATUS.REPLICA_READY not set within 20,000 cycles"));
  endtask

  // hex files of 32-bit words, one a line, written to consecutive register words
  task load_words(string path, int unsigned base, int unsigned expected_words);
    int handle;
    int unsigned count;
    logic [31:0] word;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      hoh_tb_log::fail("firmware_tables", $sformatf("cannot open %s", path));
      return;
    end
    count = 0;
    while (!$feof(handle) && $fscanf(handle, "%h\n", word) == 1) begin
      bus.write_ok(base + 4 * count, word);
      count++;
    end
    $fclose(handle);
    void'(hoh_tb_log::check(count == expected_words, "firmware_tables",
                            $sformatf("%s holds %0d words, %0d expected", path, count, expected_words)));
  endtask

  // only while no carrier is active
  task load_sync_tables();
    load_words({folder, "/sss_candidates.hex"}, HOH_SSS_CAND_BASE, 2 * HOH_SSS_CANDIDATES);
    load_words({folder, "/sss_signs.hex"}, HOH_ROOT_SIGN_BASE, 6);
  endtask

  task load_pilots(int unsigned cell_number, int c, int unsigned cell_id);
    load_words($sformatf("%s/pilots_c%0d_id%0d.hex", folder, c, cell_id), HOH_PILOT_BASE(cell_number), HOH_PILOT_WORDS);
  endtask

  task setup_ring(longint unsigned base, int unsigned size);
    ring_base = base;
    ring_size = size;
    ring_rd = 0;
    bus.write_ok(HOH_RING_CTRL, 0);
    bus.write_ok(HOH_RING_BASE_LO, base[31:0]);
    bus.write_ok(HOH_RING_BASE_HI, 32'(base[39:32]));
    bus.write_ok(HOH_RING_SIZE, size);
    bus.write_ok(HOH_RING_CTRL, HOH_RING_CTRL_ENABLE);
    scoreboard.set_ring(base, size);
  endtask

  task setup_irq();
    bus.write_ok(HOH_IRQ_ENABLE, irq_mask);
  endtask

  task configure_carrier(int c, hoh_bw_e bw, longint unsigned preload, bit search);
    bus.write_ok(carrier_reg(c, HOH_CAR_BW), 32'(bw));
    bus.write_ok(carrier_reg(c, HOH_CAR_PRELOAD_LO), preload[31:0]);
    bus.write_ok(carrier_reg(c, HOH_CAR_PRELOAD_HI), 32'(preload[47:32]));
    bus.write_ok(carrier_reg(c, HOH_SEARCH_CFG), (search_half_frames << HOH_SEARCH_CFG_HALF_FRAMES_SHIFT)
                                                 | (search ? HOH_SEARCH_CFG_EN : 0));
  endtask

  task set_ctrl(logic [1:0] enable, logic [1:0] soft_reset);
    bus.write_ok(HOH_CTRL, (32'(soft_reset) << HOH_CTRL_SOFT_RESET_SHIFT) | 32'(enable));
  endtask

  task cell_gen(int unsigned cell_number, output int unsigned gen, output int unsigned state);
    logic [31:0] status;
    bus.read_ok(cell_reg(cell_number, HOH_CELL_STATUS), status);
    gen = (status >> HOH_CELL_STATUS_GEN_SHIFT) & HOH_CELL_STATUS_GEN_MASK;
    state = status & HOH_CELL_STATUS_STATE_MASK;
  endtask

  task command(int unsigned cell_number, int unsigned op, int unsigned gen, output int unsigned result,
               output int unsigned reason);
    logic [31:0] status;
    bus.write_ok(cell_reg(cell_number, HOH_CELL_CMD), HOH_CELL_CMD_VALUE(op, gen));
    bus.read_ok(cell_reg(cell_number, HOH_CELL_CMD_STATUS), status);
    result = (status >> HOH_CMD_STATUS_RESULT_SHIFT) & HOH_CMD_STATUS_RESULT_MASK;
    reason = (status >> HOH_CMD_STATUS_REASON_SHIFT) & HOH_CMD_STATUS_REASON_MASK;
    void'(hoh_tb_log::check(((status >> HOH_CMD_STATUS_OP_SHIFT) & HOH_CMD_STATUS_OP_MASK) == op, "cell_command",
                            $sformatf("cell %0d: CELL_CMD_STATUS 0x%08x for op %0d", cell_number, status, op)));
  endtask

  // seed a cell with its pilot table, then table-ready
  task seed(int unsigned cell_number, int unsigned cell_id, longint unsigned frame_start, int unsigned frac,
            int freq_q16, bit extended_cp, bit tdd, int unsigned dl_mask);
    int unsigned gen;
    int unsigned result;
    int unsigned reason;
    seed_pending(cell_number, cell_id, frame_start, frac, freq_q16, extended_cp, tdd, dl_mask, gen);
    command(cell_number, HOH_CMD_TABLE_READY, gen, result, reason);
    void'(hoh_tb_log::check(result == HOH_CMD_RESULT_ACCEPTED, "cell_table_ready",
                            $sformatf("cell %0d: table-ready rejected, reason %0d", cell_number, reason)));
  endtask

  // seed command only, which leaves the entry in PENDING
  task seed_pending(int unsigned cell_number, int unsigned cell_id, longint unsigned frame_start, int unsigned frac,
                    int freq_q16, bit extended_cp, bit tdd, int unsigned dl_mask, output int unsigned gen);
    int unsigned state;
    int unsigned result;
    int unsigned reason;
    load_pilots(cell_number, cell_number / 8, cell_id);
    bus.write_ok(cell_reg(cell_number, HOH_SEED_TIMING_LO), frame_start[31:0]);
    bus.write_ok(cell_reg(cell_number, HOH_SEED_TIMING_HI), (frac << HOH_TIMING_HI_FRAC_SHIFT) | 32'(frame_start[47:32]));
    bus.write_ok(cell_reg(cell_number, HOH_SEED_FREQ), freq_q16);
    bus.write_ok(cell_reg(cell_number, HOH_SEED_CFG), cell_id | (extended_cp ? HOH_SEED_CFG_EXTENDED_CP : 0)
                                               | (tdd ? HOH_SEED_CFG_TDD : 0) | (dl_mask << HOH_SEED_CFG_DL_MASK_SHIFT));
    cell_gen(cell_number, gen, state);
    command(cell_number, HOH_CMD_SEED, gen, result, reason);
    void'(hoh_tb_log::check(result == HOH_CMD_RESULT_ACCEPTED, "cell_seed",
                            $sformatf("cell %0d: seed rejected, reason %0d", cell_number, reason)));
    scoreboard.entry_cell_id[cell_number] = cell_id;
    scoreboard.cell_mask[$sformatf("%0d/%0d", cell_number / 8, cell_id)] = dl_mask;
  endtask

  // Table-ready offered in exactly the given cycle. Returns the cycle of its B response, which is
  // the cycle the command is said to come in.
  task table_ready_in_cycle(int unsigned cell_number, int unsigned gen, longint cycle, output longint b_cycle);
    hoh_axi_resp_e resp;
    logic [31:0] status;
    int unsigned result;
    int unsigned reason;
    bus.write_in_cycle(cycle, cell_reg(cell_number, HOH_CELL_CMD), HOH_CELL_CMD_VALUE(HOH_CMD_TABLE_READY, gen), resp);
    b_cycle = pins.cb.cycle;
    bus.read_ok(cell_reg(cell_number, HOH_CELL_CMD_STATUS), status);
    result = (status >> HOH_CMD_STATUS_RESULT_SHIFT) & HOH_CMD_STATUS_RESULT_MASK;
    reason = (status >> HOH_CMD_STATUS_REASON_SHIFT) & HOH_CMD_STATUS_REASON_MASK;
    void'(hoh_tb_log::check(resp == AXI_OKAY && result == HOH_CMD_RESULT_ACCEPTED, "cell_table_ready",
                            $sformatf("cell %0d: table-ready in cycle %0d, response %0d, result %0d reason %0d",
                                      cell_number, cycle, resp, result, reason)));
  endtask

  // Every PENDING cell of an answered carrier gets its pilot table and table-ready, the chosen delay
  // after it was first seen, while the interrupt service goes on. The other carriers' PENDING
  // entries are only noted.
  task answer_pending();
    logic [31:0] map;
    bus.read_ok(HOH_CELL_PENDING_MAP, map);
    for (int c = 0; c < int'(carriers); c++) bus.read_ok(carrier_reg(c, HOH_CONFIRM_STARTS), confirm_starts_at_pending[c]);
    for (int unsigned cell_number = 0; cell_number < 16; cell_number++) begin
      if (!map[cell_number]) continue;
      if (!answer_carrier[cell_number / 8]) note_unanswered(cell_number);
      else if (!answer_due.exists(cell_number)) answer_due[cell_number] = pins.cb.cycle + pending_delay_cycles;
    end
    answer_due_cells();
  endtask

  // one note for each generation of an entry
  task note_unanswered(int unsigned cell_number);
    logic [31:0] status;
    hoh_pending_seen_t seen;
    int unsigned gen;
    bus.read_ok(cell_reg(cell_number, HOH_CELL_STATUS), status);
    if ((status & HOH_CELL_STATUS_STATE_MASK) != HOH_CELL_PENDING) return;
    gen = (status >> HOH_CELL_STATUS_GEN_SHIFT) & HOH_CELL_STATUS_GEN_MASK;
    if (unanswered_gen.exists(cell_number) && unanswered_gen[cell_number] == gen) return;
    unanswered_gen[cell_number] = gen;
    seen.cell_number = cell_number;
    seen.cell_id = (status >> HOH_CELL_STATUS_CELL_ID_SHIFT) & HOH_CELL_STATUS_CELL_ID_MASK;
    seen.cycle = pins.cb.cycle;
    unanswered.push_back(seen);
    hoh_tb_log::note($sformatf("cell %0d (id %0d) pending, left unanswered", cell_number, seen.cell_id));
  endtask

  task answer_due_cells();
    logic [31:0] status;
    int unsigned result;
    int unsigned reason;
    int unsigned cell_id;
    int unsigned gen;
    bit due;
    due = 1'b0;
    foreach (answer_due[cell_number]) if (answer_due[cell_number] <= pins.cb.cycle) due = 1'b1;
    if (!due) return;
    for (int c = 0; c < int'(carriers); c++) bus.read_ok(carrier_reg(c, HOH_CONFIRM_STARTS), confirm_starts_at_answer[c]);
    bus.read_ok(HOH_CELL_PENDING_MAP, pending_map_at_answer);
    for (int unsigned cell_number = 0; cell_number < 16; cell_number++) begin
      if (!answer_due.exists(cell_number) || answer_due[cell_number] > pins.cb.cycle) continue;
      answer_due.delete(cell_number);
      bus.read_ok(cell_reg(cell_number, HOH_CELL_STATUS), status);
      cell_id = (status >> HOH_CELL_STATUS_CELL_ID_SHIFT) & HOH_CELL_STATUS_CELL_ID_MASK;
      gen = (status >> HOH_CELL_STATUS_GEN_SHIFT) & HOH_CELL_STATUS_GEN_MASK;
      if ((status & HOH_CELL_STATUS_STATE_MASK) != HOH_CELL_PENDING) continue;
      load_pilots(cell_number, cell_number / 8, cell_id);
      command(cell_number, HOH_CMD_TABLE_READY, gen, result, reason);
      hoh_tb_log::note($sformatf("cell %0d (id %0d) table-ready: result %0d reason %0d", cell_number, cell_id, result, reason));
      if (result == HOH_CMD_RESULT_ACCEPTED) begin
        scoreboard.entry_cell_id[cell_number] = cell_id;
        table_ready_accepted++;
      end
    end
  endtask

  // read every new record and hand the slots back; a burst may complete while RING_WR is read
  task service_ring();
    logic [31:0] wr;
    int unsigned counted;
    scoreboard.process();
    counted = scoreboard.ring_wr;
    bus.read_ok(HOH_RING_WR, wr);
    scoreboard.process();
    void'(hoh_tb_log::check(wr == counted || wr == scoreboard.ring_wr, "ring_wr",
                            $sformatf("RING_WR %0d, OKAY bursts put it at %0d or %0d", wr, counted, scoreboard.ring_wr)));
    while (ring_rd != wr[15:0] && ring_rd != scoreboard.ring_wr) begin
      scoreboard.consume(ring_rd);
      ring_rd = (ring_rd + 1) % ring_size;
    end
    bus.write_ok(HOH_RING_RD, ring_rd);
  endtask

  task handle_irq();
    logic [31:0] status;
    bus.read_ok(HOH_IRQ_STATUS, status);
    if (status == 0) return;
    bus.write_ok(HOH_IRQ_STATUS, status);
    for (int unsigned n = 0; n < 12; n++)
      if (status[n]) irq_seen[n] = irq_seen.exists(n) ? irq_seen[n] + 1 : 1;
    // a full ring is always served, or no RECORD interrupt would come again
    if (status & HOH_IRQ_RECORD) record_irqs++;
    if ((status & HOH_IRQ_RING_FULL) || ((status & HOH_IRQ_RECORD) && record_irqs % ring_service_every == 0))
      service_ring();
    if (status & HOH_IRQ_CELL_PENDING) answer_pending();
    if (status & HOH_IRQ_DMA_ERROR) begin
      scoreboard.process();
      bus.write_ok(HOH_RING_CLEAR, HOH_RING_CLEAR_ERROR);
    end
  endtask

  // interrupt service until the given cycle
  task serve(longint until_cycle);
    while (pins.cb.cycle < until_cycle) begin
      @(pins.cb);
      if (pins.cb.irq) handle_irq();
      if (answer_due.size() > 0) answer_due_cells();
    end
    scoreboard.process();
  endtask

  task request_snapshot(int unsigned cell_number, longint unsigned address);
    bus.write_ok(HOH_SNAP_ADDR_LO, address[31:0]);
    bus.write_ok(HOH_SNAP_ADDR_HI, 32'(address[39:32]));
    bus.write_ok(HOH_SNAP_CTRL, cell_number);
    scoreboard.arm_snapshot(address, cell_number);
    bus.write_ok(HOH_SNAP_REQ, HOH_SNAP_REQ_REQUEST);
  endtask

  // counters against what the drivers planted; gaps also count the periods after the file ended
  task check_stream_counters(int c, hoh_sample_driver drivers[2], longint gaps_after_end);
    logic [31:0] value;
    for (int a = 0; a < 2; a++) begin
      bus.read_ok(carrier_reg(c, HOH_STREAM_OVERRUNS(a)), value);
      void'(hoh_tb_log::check(value == drivers[a].sent_overruns, "stream_counters",
                              $sformatf("stream %0d: %0d overruns counted, %0d sent", 2 * c + a, value,
                                        drivers[a].sent_overruns)));
      bus.read_ok(carrier_reg(c, HOH_STREAM_OVERFLOWS(a)), value);
      void'(hoh_tb_log::check(value == drivers[a].sent_overflows, "stream_counters",
                              $sformatf("stream %0d: %0d overflows counted, %0d sent", 2 * c + a, value,
                                        drivers[a].sent_overflows)));
      bus.read_ok(carrier_reg(c, HOH_STREAM_GAPS(a)), value);
      void'(hoh_tb_log::check(value >= drivers[a].sent_gaps && value <= drivers[a].sent_gaps + gaps_after_end,
                              "stream_counters", $sformatf("stream %0d: %0d gaps counted, %0d planted and up to %0d after the end",
                                                           2 * c + a, value, drivers[a].sent_gaps, gaps_after_end)));
      bus.read_ok(carrier_reg(c, HOH_STREAM_DISCARDS(a)), value);
      void'(hoh_tb_log::check(value == ((a == 1) ? drivers[a].plan.early_beats : 0), "stream_counters",
                              $sformatf("stream %0d: %0d discards", 2 * c + a, value)));
    end
  endtask

  task check_drops();
    logic [31:0] full;
    logic [31:0] stopped;
    logic [31:0] queue;
    logic [31:0] seq_next;
    bus.read_ok(HOH_SEQ_NEXT, seq_next);
    bus.read_ok(HOH_RING_FULL_DROPS, full);
    bus.read_ok(HOH_RING_STOP_DROPS, stopped);
    bus.read_ok(HOH_RING_QUEUE_DROPS, queue);
    scoreboard.process();
    scoreboard.check_drops(full + stopped + queue, seq_next & HOH_SEQ_NEXT_MASK);
  endtask
endclass
