// one seeded FDD cell per carrier at 1.4 MHz, in a single radio frame whose first slot starts in the
// second half of the first slot period, after the firmware has seeded the cell
class hoh_scn_short extends hoh_scn_seeded;
  int unsigned carrier1_cells = 0;

  constraint c_frames { frames == 1; }
  constraint c_snr { snr_db inside {[20:30]}; }
  constraint c_wrap { near_wrap == 0; }
  constraint c_short { jitter != JITTER_EDGE; }
  constraint c_seeded { bw0 == BW_1M4; bw1 == BW_1M4; tdd0 == 0; tdd1 == 0; cells0 == 1;
                        cells1 == carrier1_cells; gap_bursts == 0; overflow_bursts == 0; }

  function void post_randomize();
    int unsigned slot_q8;
    super.post_randomize();
    slot_q8 = 256 * bw_slot_samples(BW_1M4);
    for (int c = 0; c < 2; c++)
      for (int n = 0; n < cells[c].size(); n++) begin
        cells[c][n].timing_q8 = slot_q8 / 2 + cells[c][n].timing_q8 % (slot_q8 / 2);
        cells[c][n].paths = PATHS_SINGLE;
      end
  endfunction
endclass

// DMA, ring, snapshot and interrupt tests on seeded cells, with the firmware's interrupt service
// written out here so that a test can leave the ring unread or a stopped ring stopped
class hoh_test_short extends hoh_top_test;
  bit hold_ring = 1'b0;
  bit hold_error = 1'b0;
  bit keep_error_raised = 1'b0;
  bit both_carriers = 1'b0;
  bit carrier1_runs = 1'b0;
  int unsigned ring_service_every = 1;
  int unsigned record_irqs = 0;
  logic [31:0] irq_last;
  longint irq_first_cycle[int unsigned];
  bit watch_active;
  bit read_done;
  longint first_low;

  function new(hoh_env env);
    super.new(env);
  endfunction

  virtual function hoh_scenario make_scenario();
    hoh_scn_short scenario;
    scenario = new();
    scenario.carrier1_cells = both_carriers ? 1 : 0;
    return scenario;
  endfunction

  function longint slot_cycles();
    return longint'(bw_slot_samples(env.scenario.bw(0))) * bw_cycles_per_sample(env.scenario.bw(0));
  endfunction

  function longint now();
    return env.pins.cb.cycle;
  endfunction

  task bring_up_carriers();
    env.firmware.identify();
    env.firmware.wait_replicas();
    env.firmware.load_sync_tables();
    env.firmware.setup_ring(env.firmware.ring_base, env.firmware.ring_size);
    env.firmware.setup_irq();
    start_carriers();
  endtask

  task start_carriers();
    bit second;
    second = both_carriers || carrier1_runs;
    for (int c = 0; c < (second ? 2 : 1); c++) env.start_carrier(c, 1'b0, second ? 2'((1 << (c + 1)) - 1) : 2'b01);
  endtask

  // the scoreboard's lock history of a cell starts over, after its entry was freed and seeded again
  function void forget_lock(int c, int unsigned cell_id);
    string cell_key;
    cell_key = $sformatf("%0d/%0d", c, cell_id);
    env.scoreboard.lock_state.delete(cell_key);
    env.scoreboard.lock_good_run.delete(cell_key);
    env.scoreboard.lock_fail_run.delete(cell_key);
    env.scoreboard.lock_last_slot.delete(cell_key);
  endfunction

  task take_irq();
    logic [31:0] status;
    env.bus.read_ok(HOH_IRQ_STATUS, status);
    irq_last = status;
    if (status == 0) return;
    // an error the test reads itself stays raised, so its bit is left out of the clear
    env.bus.write_ok(HOH_IRQ_STATUS, keep_error_raised ? status & ~HOH_IRQ_DMA_ERROR : status);
    for (int unsigned n = 0; n < 12; n++)
      if (status[n]) begin
        env.firmware.irq_seen[n] = env.firmware.irq_seen.exists(n) ? env.firmware.irq_seen[n] + 1 : 1;
        if (!irq_first_cycle.exists(n)) irq_first_cycle[n] = now();
      end
    if (status & HOH_IRQ_RECORD) record_irqs++;
    if (!hold_ring && ((status & HOH_IRQ_RING_FULL) || ((status & HOH_IRQ_RECORD) && record_irqs % ring_service_every == 0)))
      env.firmware.service_ring();
    if ((status & HOH_IRQ_DMA_ERROR) && !hold_error) begin
      env.scoreboard.process();
      env.bus.write_ok(HOH_RING_CLEAR, HOH_RING_CLEAR_ERROR);
    end
  endtask

  // interrupt service until a cycle, or until the memory has answered a number of bursts
  task service(longint until_cycle, int unsigned until_bursts = 0);
    while (now() < until_cycle && (until_bursts == 0 || env.memory.bursts.size() < until_bursts)) begin
      @(env.pins.cb);
      if (env.pins.cb.irq) take_irq();
    end
    env.scoreboard.process();
  endtask

  task service_slots(real slots);
    service(now() + longint'(slots * real'(slot_cycles())));
  endtask

  task expect_field(int unsigned address, logic [31:0] mask, logic [31:0] value, string name, string what);
    logic [31:0] data;
    env.bus.read_ok(address, data);
    void'(hoh_tb_log::check((data & mask) == (value & mask), name,
                            $sformatf("%s: 0x%05x reads 0x%08x, expected 0x%08x under 0x%08x", what, address, data,
                                      value, mask)));
  endtask

  task read(int unsigned address, output logic [31:0] data);
    env.bus.read_ok(address, data);
  endtask

  task check_level(string what);
    logic [31:0] raw;
    logic [31:0] enable;
    read(HOH_IRQ_RAW, raw);
    read(HOH_IRQ_ENABLE, enable);
    void'(hoh_tb_log::check(env.pins.cb.irq == ((raw & enable) != 0), "irq_level",
                            $sformatf("%s: irq_o %0b with IRQ_RAW 0x%03x and IRQ_ENABLE 0x%03x", what, env.pins.cb.irq,
                                      raw, enable)));
  endtask

  task wind_down_now();
    env.scoreboard.process();
    stop_carriers();
  endtask

  // a read whose AR is offered in exactly one cycle and must be taken in it
  task read_in_cycle(longint cycle, int unsigned address, output logic [31:0] data, output hoh_axi_resp_e resp);
    virtual hoh_axil_if vif;
    vif = env.axil_vif;
    env.bus.read_lock.get();
    while (vif.cb.cycle < cycle - 1) @(vif.cb);
    vif.cb.arvalid <= 1'b1;
    vif.cb.araddr <= address[19:0];
    vif.cb.rready <= 1'b1;
    @(vif.cb);
    void'(hoh_tb_log::check(vif.cb.cycle == cycle && vif.cb.arready, "axil_first_cycle",
                            $sformatf("read in cycle %0d not taken at once", cycle)));
    while (!vif.cb.arready) @(vif.cb);
    vif.cb.arvalid <= 1'b0;
    while (!vif.cb.rvalid) @(vif.cb);
    vif.cb.rready <= 1'b0;
    data = vif.cb.rdata;
    resp = hoh_axi_resp_e'(vif.cb.rresp);
    env.bus.read_lock.put();
  endtask

  // no beat of the carrier is taken while it is held in soft reset
  task watch_ready(int c);
    while (watch_active) begin
      @(env.sample_vif[2 * c].mon);
      if (first_low < 0 && !env.sample_vif[2 * c].mon.tready && !env.sample_vif[2 * c + 1].mon.tready)
        first_low = env.sample_vif[2 * c].mon.cycle;
      if (first_low >= 0)
        void'(hoh_tb_log::check(!env.sample_vif[2 * c].mon.tready && !env.sample_vif[2 * c + 1].mon.tready,
                                "soft_reset_ready_low", $sformatf("carrier %0d: tready in cycle %0d of its soft reset", c,
                                                                  env.sample_vif[2 * c].mon.cycle)));
    end
  endtask

  // The drivers stop right after a beat, so that no beat is left presented when the carrier
  // restarts, and the soft reset follows within the sample period. tready must be low from two
  // cycles after the write's response to the end of the soft reset.
  task enter_soft_reset(int c, logic [31:0] ctrl, output longint b_cycle);
    longint write_cycle;
    hoh_axi_resp_e resp;
    @(env.sample_vif[2 * c].mon iff env.sample_vif[2 * c].mon.tvalid && env.sample_vif[2 * c].mon.tready);
    env.drivers[2 * c].stop();
    env.drivers[2 * c + 1].stop();
    repeat (2) @(env.pins.cb);
    void'(hoh_tb_log::check(env.drivers[2 * c].done() && env.drivers[2 * c + 1].done(), "soft_reset_drivers",
                            "a beat still presented"));
    hoh_tb_log::note($sformatf("soft reset of carrier %0d", c));
    first_low = -1;
    watch_active = 1'b1;
    fork
      watch_ready(c);
    join_none
    write_cycle = now() + 2;
    env.bus.write_in_cycle(write_cycle, HOH_CTRL, ctrl, resp);
    b_cycle = now();
    void'(hoh_tb_log::check(resp == AXI_OKAY, "axil_okay", "CTRL write"));
    repeat (3) @(env.pins.cb);
    void'(hoh_tb_log::check(first_low >= 0 && first_low <= b_cycle + 2, "soft_reset_ready_low",
                            $sformatf("carrier %0d: tready low from cycle %0d, CTRL write taken in %0d, answered in %0d",
                                      c, first_low, write_cycle, b_cycle)));
  endtask

  // End a carrier's soft reset: the first beat and a register read are offered in the first cycle
  // after the CTRL write.
  task restart_carrier(int c, logic [31:0] ctrl);
    longint write_cycle;
    longint b_cycle;
    int unsigned taken;
    hoh_axi_resp_e resp;
    env.scoreboard.process();
    env.drivers[2 * c].start(env.scenario.bw(c), env.scenario.preload[c]);
    env.drivers[2 * c + 1].start(env.scenario.bw(c), env.scenario.preload[c]);
    write_cycle = now() + 4;
    env.sync[c].go_cycle = write_cycle + 1;
    taken = env.drivers[2 * c].accepted.size();
    read_done = 1'b0;
    fork
      begin
        logic [31:0] value;
        hoh_axi_resp_e read_resp;
        read_in_cycle(write_cycle + 1, HOH_CTRL, value, read_resp);
        void'(hoh_tb_log::check(read_resp == AXI_OKAY && value == ctrl, "axil_first_cycle",
                                $sformatf("CTRL reads 0x%08x %s in the first cycle after the write", value, read_resp.name())));
        read_done = 1'b1;
      end
    join_none
    env.bus.write_in_cycle(write_cycle, HOH_CTRL, ctrl, resp);
    b_cycle = now();
    void'(hoh_tb_log::check(resp == AXI_OKAY, "axil_okay", "CTRL write"));
    wait (read_done);
    repeat (4) @(env.pins.cb);
    void'(hoh_tb_log::check(env.drivers[2 * c].accepted.size() > taken
                            && env.drivers[2 * c].accepted[taken].cycle <= b_cycle + 2
                            && env.drivers[2 * c].accepted[taken].sample == 0, "sample_beat_first_cycle",
                            $sformatf("carrier %0d: first beat offered in cycle %0d, taken in %0d, CTRL answered in %0d", c,
                                      write_cycle + 1, (env.drivers[2 * c].accepted.size() > taken)
                                      ? env.drivers[2 * c].accepted[taken].cycle : -1, b_cycle)));
  endtask

  task require_dma_error();
    hoh_tb_log::require("dma_error_irq");
    hoh_tb_log::require("dma_stop_status");
    hoh_tb_log::require("dma_stop_quiet");
    hoh_tb_log::require("dma_stop_drops");
    hoh_tb_log::require("dma_resume");
    hoh_tb_log::require("ring_disable_drops");
    hoh_tb_log::require("ring_enable_pointers");
  endtask

  // the ring right after an error response
  task check_stopped(hoh_axi_resp_e resp, int unsigned stop_drops);
    logic [31:0] data;
    longint b_cycle;
    b_cycle = env.memory.bursts[$].b_cycle;
    do read(HOH_IRQ_RAW, data); while (!(data & HOH_IRQ_DMA_ERROR) && now() < b_cycle + 2000);
    void'(hoh_tb_log::check((data & HOH_IRQ_DMA_ERROR) != 0, "dma_error_irq",
                            $sformatf("IRQ_RAW 0x%03x up to cycle %0d, error response in cycle %0d", data, now(), b_cycle)));
    if (data & HOH_IRQ_DMA_ERROR)
      hoh_tb_log::note($sformatf("IRQ.DMA_ERROR read set in cycle %0d, error response in cycle %0d", now(), b_cycle));
    void'(hoh_tb_log::check(env.pins.cb.irq, "dma_error_irq", "irq_o low with DMA_ERROR raised and enabled"));
    read(HOH_RING_STATUS, data);
    void'(hoh_tb_log::check((data & HOH_RING_STATUS_STOPPED) && ((data >> HOH_RING_STATUS_BRESP_SHIFT) & HOH_RING_STATUS_BRESP_MASK) == resp
                            && !(data & HOH_RING_STATUS_BUSY), "dma_stop_status",
                            $sformatf("RING_STATUS 0x%02x after a %s response", data, resp.name())));
    expect_field(HOH_RING_WR, '1, env.scoreboard.ring_wr, "dma_stop_pointer", "RING_WR after the error");
    expect_field(HOH_RING_STOP_DROPS, '1, stop_drops, "dma_stop_drops", "the errored record");

    // the interrupt clears while the ring stays stopped
    env.bus.write_ok(HOH_IRQ_STATUS, HOH_IRQ_DMA_ERROR);
    read(HOH_IRQ_RAW, data);
    void'(hoh_tb_log::check(!(data & HOH_IRQ_DMA_ERROR), "dma_error_w1c", $sformatf("IRQ_RAW 0x%03x after W1C", data)));
    expect_field(HOH_RING_STATUS, HOH_RING_STATUS_STOPPED, HOH_RING_STATUS_STOPPED, "dma_stop_status", "after W1C");
  endtask

  // SLVERR on the second record burst from here, left stopped over two releases, then DECERR on the
  // fourth, then the ring disabled and enabled again. Burst numbers count from the phase start.
  task dma_error_phase();
    logic [31:0] seq_at_stop;
    logic [31:0] seq_now;
    logic [31:0] stop_drops;
    logic [31:0] stop_drops_before;
    logic [31:0] data;
    int unsigned first;
    int unsigned ring_start;
    int unsigned bursts;
    first = env.memory.bursts.size();
    ring_start = env.scoreboard.ring_wr;
    read(HOH_RING_STOP_DROPS, stop_drops_before);
    env.memory.error_at[first + 1] = AXI_SLVERR;
    env.memory.error_at[first + 3] = AXI_DECERR;

    // SLVERR on the second record, left stopped for two releases
    hold_error = 1'b1;
    keep_error_raised = 1'b1;
    service(now() + 6 * slot_cycles(), first + 2);
    if (!hoh_tb_log::check(env.memory.bursts.size() == first + 2, "dma_stop_status", "no second record burst")) return;
    check_stopped(AXI_SLVERR, stop_drops_before + 1);
    read(HOH_SEQ_NEXT, seq_at_stop);
    bursts = env.memory.bursts.size();
    service_slots(2.3);
    void'(hoh_tb_log::check(env.memory.bursts.size() == bursts && env.memory.open_burst == null, "dma_stop_quiet",
                            "the master issued a burst while stopped"));
    if (irq_first_cycle.exists(2))
      hoh_tb_log::note($sformatf("DMA_ERROR first seen by the interrupt service in cycle %0d", irq_first_cycle[2]));
    read(HOH_SEQ_NEXT, seq_now);
    read(HOH_RING_STOP_DROPS, stop_drops);
    void'(hoh_tb_log::check(seq_now - seq_at_stop >= 2 && stop_drops - stop_drops_before == 1 + seq_now - seq_at_stop,
                            "dma_stop_drops", $sformatf("%0d records released while stopped, RING_STOP_DROPS %0d",
                                                        seq_now - seq_at_stop, stop_drops)));
    expect_field(HOH_RING_STATUS, HOH_RING_STATUS_STOPPED, HOH_RING_STATUS_STOPPED, "dma_stop_status", "before the clear");

    // clear, and the next record goes to the slot the errored one would have taken
    env.bus.write_ok(HOH_RING_CLEAR, HOH_RING_CLEAR_ERROR);
    expect_field(HOH_RING_STATUS, HOH_RING_STATUS_STOPPED, 0, "dma_resume", "after RING_CLEAR");
    service(now() + 2 * slot_cycles(), bursts + 1);
    void'(hoh_tb_log::check(env.memory.bursts.size() == bursts + 1 && env.memory.bursts[bursts].resp == AXI_OKAY
                            && env.scoreboard.ring_wr == (ring_start + 2) % env.firmware.ring_size, "dma_resume",
                            $sformatf("%0d bursts after the clear, ring at %0d", env.memory.bursts.size() - bursts,
                                      env.scoreboard.ring_wr)));

    // DECERR on the next record, cleared at once
    service(now() + 2 * slot_cycles(), first + 4);
    if (!hoh_tb_log::check(env.memory.bursts.size() == first + 4, "dma_stop_status", "no fourth record burst")) return;
    check_stopped(AXI_DECERR, stop_drops + 1);
    env.bus.write_ok(HOH_RING_CLEAR, HOH_RING_CLEAR_ERROR);
    hold_error = 1'b0;
    keep_error_raised = 1'b0;
    service(now() + 2 * slot_cycles(), first + 5);
    void'(hoh_tb_log::check(env.memory.bursts.size() == first + 5 && env.memory.bursts[first + 4].resp == AXI_OKAY,
                            "dma_resume", "no record after the second clear"));

    // the ring base and size are fixed while enabled; disabling drops records as stopped
    env.bus.expect_write_slverr(HOH_RING_SIZE, 8);
    env.bus.expect_write_slverr(HOH_RING_BASE_LO, 32'h1000_0000);
    expect_field(HOH_RING_SIZE, '1, env.firmware.ring_size, "ring_enable_pointers", "RING_SIZE after a refused write");
    service_slots(0.5);
    read(HOH_RING_STOP_DROPS, stop_drops);
    read(HOH_SEQ_NEXT, seq_at_stop);
    env.bus.write_ok(HOH_RING_CTRL, 0);
    service_slots(1.2);
    read(HOH_SEQ_NEXT, seq_now);
    read(HOH_RING_STOP_DROPS, data);
    void'(hoh_tb_log::check(seq_now != seq_at_stop && data - stop_drops == seq_now - seq_at_stop, "ring_disable_drops",
                            $sformatf("%0d records released while disabled, RING_STOP_DROPS went up by %0d",
                                      seq_now - seq_at_stop, data - stop_drops)));
    env.firmware.service_ring();
    env.firmware.setup_ring(env.firmware.ring_base, env.firmware.ring_size);
    expect_field(HOH_RING_WR, '1, 0, "ring_enable_pointers", "RING_WR after enable");
    expect_field(HOH_RING_RD, '1, 0, "ring_enable_pointers", "RING_RD after enable");
  endtask

  task require_ring_full();
    hoh_tb_log::require("ring_full_status");
    hoh_tb_log::require("ring_full_drops");
    hoh_tb_log::require("ring_full_irq");
    hoh_tb_log::require("ring_rd_range");
    hoh_tb_log::require("ring_wrap");
    hoh_tb_log::require("ring_contents");
  endtask

  // A ring of four slots, just enabled, is left unread until full and one record is dropped, then
  // one slot is read, so the next record takes slot 3 and the write pointer wraps to 0.
  task ring_full_phase();
    logic [31:0] full_drops;
    int unsigned first;
    first = env.memory.bursts.size();
    read(HOH_RING_FULL_DROPS, full_drops);

    // three records fill the four slots
    hold_ring = 1'b1;
    service(now() + 6 * slot_cycles(), first + 3);
    expect_field(HOH_RING_WR, '1, 3, "ring_full_status", "RING_WR with three records");
    expect_field(HOH_RING_STATUS, HOH_RING_STATUS_FULL, HOH_RING_STATUS_FULL, "ring_full_status", "three records unread");
    env.firmware.irq_seen.delete(1);
    service_slots(1.3);
    void'(hoh_tb_log::check(env.firmware.irq_seen.exists(1), "ring_full_irq", "no RING_FULL interrupt"));
    void'(hoh_tb_log::check(env.memory.bursts.size() == first + 3, "ring_full_drops", "a burst into the full ring"));
    expect_field(HOH_RING_FULL_DROPS, '1, full_drops + 1, "ring_full_drops", "one record released into the full ring");

    // a read pointer outside the ring is refused
    env.bus.expect_write_slverr(HOH_RING_RD, 4);
    expect_field(HOH_RING_RD, '1, 0, "ring_rd_range", "RING_RD after a refused write");

    // one slot read, so the next record takes slot 3 and the pointer wraps to 0
    env.scoreboard.consume(0);
    env.firmware.ring_rd = 1;
    env.bus.write_ok(HOH_RING_RD, 1);
    expect_field(HOH_RING_STATUS, HOH_RING_STATUS_FULL, 0, "ring_full_status", "one slot free");
    service(now() + 2 * slot_cycles(), first + 4);
    expect_field(HOH_RING_WR, '1, 0, "ring_wrap", "RING_WR after slot 3");
    void'(hoh_tb_log::check(env.memory.bursts.size() == first + 4
                            && env.memory.bursts[first + 3].address == env.firmware.ring_base + 3 * 64,
                            "ring_wrap", "the record after the read did not go to slot 3"));
    service_slots(1.2);
    expect_field(HOH_RING_FULL_DROPS, '1, full_drops + 2, "ring_full_drops", "the ring full again");

    // normal service for the rest
    hold_ring = 1'b0;
    env.firmware.service_ring();
  endtask

  task require_snapshot();
    hoh_tb_log::require("snapshot_taps");
    hoh_tb_log::require("snapshot_header");
    hoh_tb_log::require("snapshot_after_record");
    hoh_tb_log::require("snapshot_dropped_record");
    hoh_tb_log::require("snapshot_done");
    hoh_tb_log::require("snapshot_busy_slverr");
    hoh_tb_log::require("snapshot_cancel");
    hoh_tb_log::require("snapshot_irq");
  endtask

  function bit load_snapshots();
    env.scoreboard.snapshots = new();
    return env.scoreboard.snapshots.load({env.folder, "/snapshots_c0.txt"});
  endfunction

  task setup_before_start();
    env.firmware.identify();
    env.firmware.wait_replicas();
    env.firmware.load_sync_tables();
    env.firmware.setup_ring(env.firmware.ring_base, env.firmware.ring_size);
    env.firmware.setup_irq();
  endtask

  // a request runs to DONE or CANCELLED and raises the interrupt either way
  task wait_snapshot(longint limit, output logic [31:0] status);
    longint deadline;
    deadline = now() + limit;
    env.firmware.irq_seen.delete(3);
    while (now() < deadline && !env.firmware.irq_seen.exists(3)) service(now() + 256);
    read(HOH_SNAP_STATUS, status);
    void'(hoh_tb_log::check(env.firmware.irq_seen.exists(3), "snapshot_irq",
                            $sformatf("no SNAPSHOT interrupt by cycle %0d, SNAP_STATUS 0x%x", now(), status)));
  endtask

  task request_snapshot(int unsigned cell_number);
    env.firmware.request_snapshot(cell_number, 40'h00_8000_0000);
  endtask

  // A request right after a record burst captures the next slot, whose record is the next burst.
  task after_record();
    int unsigned bursts;
    bursts = env.memory.bursts.size();
    service(now() + 2 * slot_cycles(), bursts + 1);
  endtask

  task expect_cancel(string what, logic [31:0] status);
    void'(hoh_tb_log::check(status == HOH_SNAP_STATUS_CANCELLED, "snapshot_cancel",
                            $sformatf("%s: SNAP_STATUS 0x%x", what, status)));
    env.scoreboard.snap_armed = 1'b0;
  endtask

  // a request while carrier 0 is not active cancels at once
  task snapshot_inactive();
    logic [31:0] status;
    request_snapshot(0);
    wait_snapshot(1000, status);
    expect_cancel("carrier not active", status);
  endtask

  // Snapshots of cell 0 after a record, with the ring full, and each cancellation, on a ring of four.
  task snapshot_phase();
    logic [31:0] status;
    int unsigned bursts;
    int unsigned checked;
    int unsigned gen;
    int unsigned state;
    int unsigned result;
    int unsigned reason;
    int slverr_before;
    checked = env.scoreboard.snapshots_checked;

    // the next measured slot, in order after its record
    service_slots(1.2);
    after_record();
    request_snapshot(0);
    slverr_before = hoh_tb_log::count("axil_slverr");
    env.bus.expect_write_slverr(HOH_SNAP_ADDR_LO, 32'h9000_0000);
    env.bus.expect_write_slverr(HOH_SNAP_CTRL, 1);
    env.bus.expect_write_slverr(HOH_SNAP_REQ, HOH_SNAP_REQ_REQUEST);
    void'(hoh_tb_log::check(hoh_tb_log::count("axil_slverr") >= slverr_before + 3, "snapshot_busy_slverr",
                            "writes while busy accepted"));
    wait_snapshot(2 * slot_cycles(), status);
    void'(hoh_tb_log::check(status == HOH_SNAP_STATUS_DONE && !env.scoreboard.snap_armed
                            && env.scoreboard.snapshots_checked == checked + 1,
                            "snapshot_done", $sformatf("SNAP_STATUS 0x%x, %0d parts", status, env.scoreboard.snap_bursts)));

    // a full ring drops the record but not its snapshot
    hold_ring = 1'b1;
    env.firmware.service_ring();
    bursts = env.memory.bursts.size();
    service(now() + 5 * slot_cycles(), bursts + env.firmware.ring_size - 1);
    request_snapshot(0);
    env.scoreboard.snap_record_dropped = 1'b1;
    wait_snapshot(2 * slot_cycles(), status);
    void'(hoh_tb_log::check(status == HOH_SNAP_STATUS_DONE && env.scoreboard.snapshots_checked == checked + 2,
                            "snapshot_done", $sformatf("with the ring full: SNAP_STATUS 0x%x", status)));
    hold_ring = 1'b0;
    env.firmware.service_ring();

    // an error response to the record's burst cancels and stops the ring
    after_record();
    env.memory.error_at[env.memory.burst_count] = AXI_SLVERR;
    hold_error = 1'b1;
    request_snapshot(0);
    wait_snapshot(2 * slot_cycles(), status);
    expect_cancel("error on the record", status);
    expect_field(HOH_RING_STATUS, HOH_RING_STATUS_STOPPED, HOH_RING_STATUS_STOPPED, "snapshot_cancel", "ring after the error");
    env.bus.write_ok(HOH_RING_CLEAR, HOH_RING_CLEAR_ERROR);

    // an error response to the third snapshot burst
    after_record();
    env.memory.error_at[env.memory.burst_count + 3] = AXI_SLVERR;
    request_snapshot(0);
    wait_snapshot(2 * slot_cycles(), status);
    expect_cancel("error on a snapshot burst", status);
    bursts = env.memory.bursts.size();
    service_slots(0.1);
    void'(hoh_tb_log::check(env.memory.bursts.size() == bursts, "snapshot_cancel", "bursts after the snapshot error"));
    env.bus.write_ok(HOH_RING_CLEAR, HOH_RING_CLEAR_ERROR);
    hold_error = 1'b0;

    // a disabled ring when the record is taken
    after_record();
    request_snapshot(0);
    env.bus.write_ok(HOH_RING_CTRL, 0);
    wait_snapshot(2 * slot_cycles(), status);
    expect_cancel("ring disabled", status);
    env.firmware.service_ring();
    env.firmware.setup_ring(env.firmware.ring_base, env.firmware.ring_size);

    // the cell dropped before its record
    after_record();
    request_snapshot(0);
    env.firmware.cell_gen(0, gen, state);
    env.firmware.command(0, HOH_CMD_DROP, gen, result, reason);
    void'(hoh_tb_log::check(result == HOH_CMD_RESULT_ACCEPTED, "cell_drop", $sformatf("drop rejected, reason %0d", reason)));
    wait_snapshot(2 * slot_cycles(), status);
    expect_cancel("cell dropped", status);
    service_slots(0.2);
  endtask

  // AXI4 backpressure on the record bursts and a ring read at every fourth record, so that it fills
  task backpressure_phase(real slots);
    int unsigned aw_ready;
    int unsigned w_ready;
    int unsigned b_delay;
    aw_ready = env.memory.aw_ready_percent;
    w_ready = env.memory.w_ready_percent;
    b_delay = env.memory.b_delay_max;
    env.memory.aw_ready_percent = 10;
    env.memory.w_ready_percent = 20;
    env.memory.b_delay_max = 2000;
    ring_service_every = 4;
    record_irqs = 0;
    env.firmware.irq_seen.delete(1);
    service_slots(slots);
    void'(hoh_tb_log::check(env.firmware.irq_seen.exists(1), "ring_full_irq", "the ring never filled under backpressure"));
    env.memory.aw_ready_percent = aw_ready;
    env.memory.w_ready_percent = w_ready;
    env.memory.b_delay_max = b_delay;
    ring_service_every = 1;
    env.firmware.service_ring();
  endtask
endclass

// Two record bursts get an error response (SLVERR, then DECERR). Each stops the ring until the
// firmware clears it, and records released meanwhile are dropped. Then the ring is disabled for a
// slot and enabled again, with both pointers at 0.
class hoh_test_dma_error extends hoh_test_short;
  function new(hoh_env env);
    super.new(env);
  endfunction

  virtual task body();
    require_dma_error();
    hoh_tb_log::require("record_drops");
    hoh_tb_log::require("record_latency");
    hoh_tb_log::require("model_frame_start");
    bring_up_carriers();
    seed_planted_cells();
    dma_error_phase();
    service_slots(1.5);
    wind_down_now();
  endtask
endclass

// The firmware leaves a ring of four slots unread until it is full and a record is dropped, then
// reads one slot at a time, so that the write pointer wraps.
class hoh_test_ring_full extends hoh_test_short;
  function new(hoh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.firmware.ring_size = 4;
  endfunction

  virtual task body();
    require_ring_full();
    hoh_tb_log::require("record_drops");
    hoh_tb_log::require("record_latency");
    bring_up_carriers();
    seed_planted_cells();
    ring_full_phase();
    service_slots(2.2);
    void'(hoh_tb_log::check(env.memory.bursts.size() >= 6, "ring_full_status", "no records after the ring was read"));
    wind_down_now();
  endtask
endclass

// Snapshots of the tracked cell checked tap by tap against the model, and each cancellation case.
class hoh_test_snapshot extends hoh_test_short;
  function new(hoh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.firmware.ring_size = 4;
  endfunction

  virtual task body();
    require_snapshot();
    hoh_tb_log::require("record_drops");
    if (!load_snapshots()) return;
    setup_before_start();
    snapshot_inactive();
    start_carriers();
    seed_planted_cells();
    snapshot_phase();
    wind_down_now();
  endtask
endclass


// The DMA and ring cases in one run of three frames on a ring of four: error responses, ring full
// and wrap, AXI4 backpressure, then the snapshots, whose last case drops the cell.
class hoh_scn_dma_ring extends hoh_scn_short;
  constraint c_frames { frames == 3; }
endclass

class hoh_test_dma_ring extends hoh_test_short;
  function new(hoh_env env);
    super.new(env);
  endfunction

  virtual function hoh_scenario make_scenario();
    hoh_scn_dma_ring scenario;
    scenario = new();
    return scenario;
  endfunction

  virtual function void configure();
    env.firmware.ring_size = 4;
  endfunction

  virtual task body();
    require_dma_error();
    require_ring_full();
    require_snapshot();
    hoh_tb_log::require("ring_unread_slot");
    hoh_tb_log::require("record_drops");
    hoh_tb_log::require("record_latency");
    hoh_tb_log::require("model_frame_start");
    if (!load_snapshots()) return;
    setup_before_start();
    snapshot_inactive();
    start_carriers();
    seed_planted_cells();
    dma_error_phase();
    ring_full_phase();
    backpressure_phase(6.0);
    snapshot_phase();
    wind_down_now();
  endtask
endclass

// every interrupt source that a seeded scanner can raise, masked and enabled, with W1C
class hoh_scn_irq extends hoh_scn_short;
  int unsigned gap_slot = 4;

  constraint c_frames { frames == 2; }

  // a gap of 600 samples on antenna 0 in one slot of the cell, so that its slot has no measurement
  function void post_randomize();
    hoh_fault_span_t span;
    super.post_randomize();
    span.antenna = 0;
    span.offset = cells[0][0].timing_q8 / 256 + gap_slot * bw_slot_samples(BW_1M4) + 200;
    span.count = 600;
    gap_list[0].push_back(span);
  endfunction
endclass

class hoh_test_irq extends hoh_test_short;
  function new(hoh_env env);
    super.new(env);
    carrier1_runs = 1'b1;
  endfunction

  virtual function hoh_scenario make_scenario();
    hoh_scn_irq scenario;
    scenario = new();
    return scenario;
  endfunction

  // lock after one good slot and loss after one slot without a measurement
  virtual function void configure();
    env.firmware.ring_size = 4;
    env.scoreboard.lock_slots = 1;
    env.scoreboard.unlock_slots = 1;
    env.scoreboard.check_model_loops = 1'b0;
    env.scoreboard.model_flag_mask = 7'h5f;
  endfunction

  task seed_pending(int unsigned cell_number, int unsigned cell_id);
    int unsigned gen;
    int unsigned state;
    int unsigned result;
    int unsigned reason;
    env.bus.write_ok(env.firmware.cell_reg(cell_number, HOH_SEED_TIMING_LO), 0);
    env.bus.write_ok(env.firmware.cell_reg(cell_number, HOH_SEED_TIMING_HI), 0);
    env.bus.write_ok(env.firmware.cell_reg(cell_number, HOH_SEED_FREQ), 0);
    env.bus.write_ok(env.firmware.cell_reg(cell_number, HOH_SEED_CFG), cell_id | (10'h3ff << HOH_SEED_CFG_DL_MASK_SHIFT));
    env.firmware.cell_gen(cell_number, gen, state);
    env.firmware.command(cell_number, HOH_CMD_SEED, gen, result, reason);
    void'(hoh_tb_log::check(result == HOH_CMD_RESULT_ACCEPTED, "cell_seed", $sformatf("cell %0d: seed rejected, reason %0d",
                                                                                    cell_number, reason)));
  endtask

  virtual task body();
    logic [31:0] data;
    logic [31:0] pending_map;
    longint pps_cycle;
    longint deadline;
    int unsigned expected_sources[$] = '{0, 1, 2, 3, 5, 6, 8, 9};
    hoh_truth_cell planted;
    hoh_tb_log::require("irq_replica_raw");
    hoh_tb_log::require("irq_enable_bits");
    hoh_tb_log::require("irq_status_enabled");
    hoh_tb_log::require("irq_w1c");
    hoh_tb_log::require("irq_masked_event");
    hoh_tb_log::require("irq_level");
    hoh_tb_log::require("irq_every_source");
    hoh_tb_log::require("irq_absent_sources");
    hoh_tb_log::require("pending_timeout");
    hoh_tb_log::require("cell_lost");
    hoh_tb_log::require("lock_rule");
    hoh_tb_log::require("record_latency");
    planted = env.truth.cells[0];

    // REPLICA_READY sets its raw bit whatever the enable
    env.firmware.identify();
    env.firmware.wait_replicas();
    read(HOH_IRQ_RAW, data);
    void'(hoh_tb_log::check(data == HOH_IRQ_REPLICA_READY, "irq_replica_raw", $sformatf("IRQ_RAW 0x%03x", data)));
    expect_field(HOH_IRQ_STATUS, '1, 0, "irq_replica_raw", "IRQ_STATUS with every enable clear");
    void'(hoh_tb_log::check(!env.pins.cb.irq, "irq_level", "irq_o high with every enable clear"));

    // enables, status and W1C
    env.bus.write_ok(HOH_IRQ_ENABLE, 32'hffff_ffff);
    expect_field(HOH_IRQ_ENABLE, '1, 32'h0000_0fff, "irq_enable_bits", "IRQ_ENABLE after writing all ones");
    expect_field(HOH_IRQ_STATUS, '1, HOH_IRQ_REPLICA_READY, "irq_status_enabled", "IRQ_STATUS with every enable set");
    check_level("replica bit enabled");
    env.bus.write_ok(HOH_IRQ_STATUS, 32'hffff_f7ff);
    expect_field(HOH_IRQ_RAW, '1, HOH_IRQ_REPLICA_READY, "irq_w1c", "W1C of the other bits");
    env.bus.write_ok(HOH_IRQ_STATUS, HOH_IRQ_REPLICA_READY);
    expect_field(HOH_IRQ_RAW, '1, 0, "irq_w1c", "W1C of REPLICA_READY");
    check_level("all clear");
    env.bus.write_ok(HOH_IRQ_ENABLE, 0);

    // tables, a ring of four, lock after one slot and loss after one, pending timeout of one frame
    env.firmware.load_sync_tables();
    env.firmware.setup_ring(env.firmware.ring_base, env.firmware.ring_size);
    env.bus.write_ok(env.firmware.carrier_reg(0, HOH_LOCK_WINDOWS), (1 << HOH_UNLOCK_SLOTS_SHIFT) | (1 << HOH_LOCK_SLOTS_SHIFT));
    env.bus.write_ok(env.firmware.carrier_reg(0, HOH_CONFIRM_CFG), 32'h0100_0042);
    start_carriers();
    seed_planted_cells();
    seed_pending(1, (planted.cell_id + 1) % 504);
    env.firmware.request_snapshot(0, 40'h00_8000_0000);

    // PPS on both carriers while masked
    pps_cycle = now() + 100;
    env.pps.pulse(pps_cycle, 40);
    repeat (10) @(env.pins.cb);
    read(HOH_IRQ_RAW, data);
    void'(hoh_tb_log::check((data & (HOH_IRQ_PPS0 | HOH_IRQ_PPS1)) == (HOH_IRQ_PPS0 | HOH_IRQ_PPS1), "irq_masked_event",
                            $sformatf("IRQ_RAW 0x%03x after a PPS edge", data)));
    expect_field(HOH_IRQ_STATUS, '1, 0, "irq_masked_event", "IRQ_STATUS while masked");
    check_level("PPS masked");
    env.bus.write_ok(HOH_IRQ_ENABLE, 32'h0000_0fff);
    check_level("PPS enabled");

    // the snapshot and the ring filled while unread, then an error response and the lost cell
    hold_ring = 1'b1;
    deadline = now() + 8 * slot_cycles();
    while (now() < deadline && !env.firmware.irq_seen.exists(1)) service(now() + 1024);
    hold_ring = 1'b0;
    env.firmware.service_ring();
    env.memory.error_at[env.memory.burst_count + 1] = AXI_SLVERR;
    service_slots(2.2);
    expect_field(HOH_SNAP_STATUS, '1, HOH_SNAP_STATUS_DONE, "irq_snapshot_done", "SNAP_STATUS after the request");
    service_slots(2.2);
    void'(hoh_tb_log::check(env.firmware.irq_seen.exists(5), "cell_lost", "no CELL_LOST interrupt after the gap"));

    // a second PPS edge, then the pending entry times out at the first frame wrap
    env.pps.pulse(now() + 100, 60);
    read(HOH_CELL_PENDING_MAP, pending_map);
    void'(hoh_tb_log::check(pending_map[1], "pending_timeout", $sformatf("CELL_PENDING_MAP 0x%04x before the wrap", pending_map)));
    deadline = env.sync[0].grid.tick(bw_slot_samples(BW_1M4) * 20) + 2 * slot_cycles() / 10;
    while (now() < deadline && !env.firmware.irq_seen.exists(6)) service(now() + 1024);
    read(HOH_CELL_PENDING_MAP, pending_map);
    expect_field(env.firmware.carrier_reg(0, HOH_PENDING_TIMEOUTS), '1, 1, "pending_timeout", "PENDING_TIMEOUTS");
    void'(hoh_tb_log::check(env.firmware.irq_seen.exists(6) && !pending_map[1], "pending_timeout",
                            $sformatf("no PENDING_TIMEOUT interrupt by the first wrap, CELL_PENDING_MAP 0x%04x", pending_map)));
    service_slots(0.5);

    // every source this build can raise, and none that it cannot
    foreach (expected_sources[n])
      void'(hoh_tb_log::check(env.firmware.irq_seen.exists(expected_sources[n]), "irq_every_source",
                              $sformatf("interrupt %0d never raised", expected_sources[n])));
    read(HOH_IRQ_RAW, data);
    void'(hoh_tb_log::check(!env.firmware.irq_seen.exists(10) && !env.firmware.irq_seen.exists(4)
                            && !env.firmware.irq_seen.exists(7) && data[10] == 0, "irq_absent_sources",
                            $sformatf("EQ_DROP, CELL_PENDING or DEADLINE_DROP raised, IRQ_RAW 0x%03x", data)));
    wind_down_now();
  endtask
endclass

// Each carrier's soft reset alone while the other tracks its cell, then a sample beat and a register
// read offered in the first cycle after the CTRL write that ends it.
class hoh_test_soft_reset_each extends hoh_test_short;
  function new(hoh_env env);
    super.new(env);
    both_carriers = 1'b1;
  endfunction

  task soft_reset(int c);
    int other;
    longint b_cycle;
    int unsigned gen_before;
    int unsigned gen;
    int unsigned state;
    int other_records;
    hoh_truth_cell planted;
    other = 1 - c;
    planted = env.truth.cells[c];
    env.firmware.cell_gen(8 * c, gen_before, state);

    enter_soft_reset(c, (32'(1 << c) << HOH_CTRL_SOFT_RESET_SHIFT) | 32'h3, b_cycle);

    // the carrier is stopped, its entry freed with a new generation and its counters held at zero
    other_records = 0;
    foreach (env.scoreboard.records[n]) if (env.scoreboard.records[n].fields.w0.carrier == other) other_records++;
    expect_field(env.firmware.carrier_reg(c, HOH_CAR_STATUS), HOH_CAR_STATUS_ACTIVE, 0, "soft_reset_state", "CAR_STATUS");
    env.firmware.cell_gen(8 * c, gen, state);
    void'(hoh_tb_log::check(state == HOH_CELL_FREE && gen == ((gen_before + 1) & HOH_CELL_STATUS_GEN_MASK), "soft_reset_state",
                            $sformatf("cell %0d: state %0d generation %0d, was %0d", 8 * c, state, gen, gen_before)));
    service(now() + 8 * bw_cycles_per_sample(env.scenario.bw(c)));
    expect_field(env.firmware.carrier_reg(c, HOH_STREAM_GAPS(0)), '1, 0, "soft_reset_state", "STREAM_GAPS in soft reset");
    expect_field(env.firmware.carrier_reg(c, HOH_CAR_FRAMES), '1, 0, "soft_reset_state", "CAR_FRAMES in soft reset");
    expect_field(env.firmware.carrier_reg(c, HOH_PPS0_COUNT), '1, 0, "soft_reset_state", "PPS0_COUNT in soft reset");
    service_slots(1.1);
    foreach (env.scoreboard.records[n]) if (env.scoreboard.records[n].fields.w0.carrier == other) other_records--;
    void'(hoh_tb_log::check(other_records < 0, "soft_reset_other_carrier",
                            $sformatf("no record of carrier %0d during the soft reset of carrier %0d", other, c)));
    watch_active = 1'b0;

    // end: the first beat and a register read in the first cycle after the write
    restart_carrier(c, 32'h3);
    forget_lock(c, planted.cell_id);
    env.firmware.seed(8 * c, planted.cell_id, planted.first_index, int'(planted.first_frac * 256.0) & 8'hff,
                      int'(planted.freq_offset * 65536.0), planted.extended_cp, planted.tdd, 10'h3ff);
  endtask

  // the other carrier's records go on, one per slot, through the soft reset
  function void check_unbroken(int c, int first, int last);
    int last_slot;
    last_slot = -1;
    for (int n = first; n < last; n++) begin
      if (env.scoreboard.records[n].fields.w0.carrier != c) continue;
      if (last_slot >= 0)
        void'(hoh_tb_log::check(env.scoreboard.records[n].fields.w0.slot == (last_slot + 1) % 20, "soft_reset_other_carrier",
                                $sformatf("carrier %0d: slot %0d after slot %0d", c, env.scoreboard.records[n].fields.w0.slot,
                                          last_slot)));
      last_slot = env.scoreboard.records[n].fields.w0.slot;
    end
  endfunction

  virtual task body();
    int restarted;
    int second;
    hoh_tb_log::require("soft_reset_ready_low");
    hoh_tb_log::require("soft_reset_state");
    hoh_tb_log::require("soft_reset_other_carrier");
    hoh_tb_log::require("axil_first_cycle");
    hoh_tb_log::require("sample_beat_first_cycle");
    hoh_tb_log::require("record_latency");
    hoh_tb_log::require("model_frame_start");
    bring_up_carriers();
    seed_planted_cells();
    service_slots(2.0);
    soft_reset(0);
    restarted = env.scoreboard.records.size();
    service_slots(2.0);
    soft_reset(1);
    second = env.scoreboard.records.size();
    service_slots(1.5);
    check_unbroken(1, 0, second);
    check_unbroken(0, restarted, env.scoreboard.records.size());
    wind_down_now();
  endtask
endclass

// Eight seeded cells on each carrier, and awready held low until records have been released into
// the full record queue. The oldest 33 records after the stall starts (one in the master, 32 in
// the queue) are written and every later one released during the stall is dropped.
class hoh_scn_queue_drops extends hoh_scn_short;
  constraint c_seeded { bw0 == BW_1M4; bw1 == BW_1M4; tdd0 == 0; tdd1 == 0; cells0 == 8; cells1 == 8;
                        gap_bursts == 0; overflow_bursts == 0; }
endclass

class hoh_test_queue_drops extends hoh_test_short;
  localparam int unsigned KEPT = 33;

  function new(hoh_env env);
    super.new(env);
    both_carriers = 1'b1;
  endfunction

  virtual function hoh_scenario make_scenario();
    hoh_scn_queue_drops scenario;
    scenario = new();
    return scenario;
  endfunction

  virtual function void configure();
    env.firmware.ring_size = 64;
  endfunction

  // SEQ_NEXT and RING_QUEUE_DROPS read with no release between them
  task read_settled(output int unsigned released, output int unsigned drops);
    logic [31:0] seq_first;
    logic [31:0] seq_second;
    logic [31:0] queue;
    do begin
      read(HOH_SEQ_NEXT, seq_first);
      read(HOH_RING_QUEUE_DROPS, queue);
      read(HOH_SEQ_NEXT, seq_second);
    end while (seq_first != seq_second);
    released = seq_second & HOH_SEQ_NEXT_MASK;
    drops = queue;
  endtask

  virtual task body();
    int unsigned first;
    int unsigned released;
    int unsigned drops;
    int unsigned drops_before;
    int unsigned aw_ready;
    hoh_tb_log::require("record_drops");
    bring_up_carriers();
    seed_planted_cells();

    // every cell reporting, and every record released so far written
    service(now() + 6 * slot_cycles(), 1);
    service_slots(1.2);
    do begin
      read_settled(released, drops_before);
      service(now() + 200);
    end while (env.memory.bursts.size() != released);
    first = released;

    // the master stalls on its next address until the queue has overflowed
    aw_ready = env.memory.aw_ready_percent;
    env.memory.aw_ready_percent = 0;
    do begin
      service_slots(0.25);
      read_settled(released, drops);
    end while (released < first + KEPT + 4);
    void'(hoh_tb_log::check(drops == drops_before + (released - first - KEPT), "queue_drops",
                            $sformatf("%0d records released into the stalled master, %0d dropped, %0d expected",
                                      released - first, drops - drops_before, released - first - KEPT)));

    // the kept records drain in order of release
    env.memory.aw_ready_percent = aw_ready;
    service(now() + slot_cycles(), first + KEPT);
    void'(hoh_tb_log::check(env.memory.bursts.size() >= first + KEPT, "queue_drops",
                            $sformatf("%0d of %0d kept records written", env.memory.bursts.size() - first, KEPT)));
    for (int n = 0; n < int'(KEPT) && first + n < env.memory.bursts.size(); n++)
      void'(hoh_tb_log::check(env.memory.bursts[first + n].data[0][15:0] == 16'(first + n), "queue_drops",
                              $sformatf("burst %0d holds record %0d, expected %0d", first + n,
                                        env.memory.bursts[first + n].data[0][15:0], first + n)));
    wind_down_now();
  endtask
endclass

function automatic hoh_top_test hoh_make_test_dma(string name, hoh_env env);
  hoh_test_dma_error dma_error;
  hoh_test_ring_full ring_full;
  hoh_test_snapshot snapshot;
  hoh_test_irq irq;
  hoh_test_soft_reset_each soft_reset;
  hoh_test_dma_ring dma_ring;
  hoh_test_queue_drops queue_drops;
  case (name)
    "top_dma_ring": begin
      dma_ring = new(env);
      return dma_ring;
    end
    "top_irq": begin
      irq = new(env);
      return irq;
    end
    "top_soft_reset_each": begin
      soft_reset = new(env);
      return soft_reset;
    end
    "top_dma_error": begin
      dma_error = new(env);
      return dma_error;
    end
    "top_ring_full": begin
      ring_full = new(env);
      return ring_full;
    end
    "top_snapshot": begin
      snapshot = new(env);
      return snapshot;
    end
    "top_queue_drops": begin
      queue_drops = new(env);
      return queue_drops;
    end
    default: return null;
  endcase
endfunction
