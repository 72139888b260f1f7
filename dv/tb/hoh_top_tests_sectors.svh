// the three sectors of one TDD site: one N1, roots 25, 29 and 34, one timing, offset and power
class hoh_scn_sectors extends hoh_scenario;
  hoh_bw_e site_bw = BW_1M4;
  int unsigned site_frames = 3;

  constraint c_site { bw0 == site_bw; bw1 == site_bw; tdd0 == 1; tdd_config0 == 1; extended_cp0 == 0;
                      cells0 == 3; cells1 == 0; snr_db == 10; gap_bursts == 0; overflow_bursts == 0; }
  constraint c_frames { frames == site_frames; }
  constraint c_wrap { near_wrap == 0; }

  function new();
    sss_mode = "standard";
  endfunction

  function void post_randomize();
    int unsigned group;
    super.post_randomize();
    group = cells[0][0].cell_id / 3;
    for (int n = 0; n < cells[0].size(); n++) begin
      cells[0][n].cell_id = 3 * group + n;
      cells[0][n].timing_q8 = cells[0][0].timing_q8;
      cells[0][n].freq_q8 = cells[0][0].freq_q8;
      cells[0][n].power_db = 0;
      cells[0][n].paths = PATHS_SINGLE;
    end
  endfunction
endclass

// Every sector must reach PENDING with its planted identity, and nothing else may. PENDING entries
// are left unanswered, so that a confirmed cell keeps its entry and the run ends at confirmation.
class hoh_test_sectors extends hoh_top_test;
  hoh_bw_e site_bw;
  int unsigned site_frames;
  int unsigned confirmed[int unsigned];
  bit seen_entry[int unsigned];

  function new(hoh_env env, hoh_bw_e site_bw, int unsigned site_frames);
    super.new(env);
    search = 1'b1;
    this.site_bw = site_bw;
    this.site_frames = site_frames;
  endfunction

  virtual function void configure();
    env.firmware.search_half_frames = (HOH_SEARCH_CFG_RESET >> HOH_SEARCH_CFG_HALF_FRAMES_SHIFT) & HOH_SEARCH_CFG_HALF_FRAMES_MASK;
    env.scoreboard.check_model_loops = 1'b0;
  endfunction

  virtual function hoh_scenario make_scenario();
    hoh_scn_sectors scenario;
    scenario = new();
    scenario.site_bw = site_bw;
    scenario.site_frames = site_frames;
    return scenario;
  endfunction

  function bit planted(int unsigned cell_id);
    foreach (env.truth.cells[n]) if (env.truth.cells[n].carrier == 0 && env.truth.cells[n].cell_id == cell_id) return 1'b1;
    return 1'b0;
  endfunction

  task check_pending();
    logic [31:0] map;
    logic [31:0] status;
    int unsigned cell_id;
    env.bus.read_ok(HOH_CELL_PENDING_MAP, map);
    for (int unsigned cell_number = 0; cell_number < 16; cell_number++) begin
      if (!map[cell_number] || seen_entry.exists(cell_number)) continue;
      seen_entry[cell_number] = 1'b1;
      env.bus.read_ok(env.firmware.cell_reg(cell_number, HOH_CELL_STATUS), status);
      cell_id = (status >> HOH_CELL_STATUS_CELL_ID_SHIFT) & HOH_CELL_STATUS_CELL_ID_MASK;
      hoh_tb_log::note($sformatf("cycle %0d: entry %0d pending with identity %0d", env.pins.cb.cycle, cell_number,
                                 cell_id));
      void'(hoh_tb_log::check(planted(cell_id), "sector_identity",
                              $sformatf("entry %0d confirmed identity %0d, which was not planted", cell_number, cell_id)));
      void'(hoh_tb_log::check(!confirmed.exists(cell_id), "sector_single_entry",
                              $sformatf("identity %0d confirmed in a second entry %0d", cell_id, cell_number)));
      confirmed[cell_id] = confirmed.exists(cell_id) ? confirmed[cell_id] + 1 : 1;
    end
  endtask

  // interrupt service without answering PENDING, until every sector is confirmed or the waveform
  // ends, with the confirmation counters in the log whenever they change
  task watch(longint until_cycle);
    logic [31:0] status;
    logic [31:0] counters[2];
    logic [31:0] last[2];
    last = '{default: '1};
    while (env.pins.cb.cycle < until_cycle && confirmed.size() < 3) begin
      @(env.pins.cb);
      if (env.pins.cb.cycle % 65536 == 0) begin
        env.bus.read_ok(env.firmware.carrier_reg(0, HOH_CONFIRM_STARTS), counters[0]);
        env.bus.read_ok(env.firmware.carrier_reg(0, HOH_CONFIRM_REJECTS), counters[1]);
        if (counters != last)
          hoh_tb_log::note($sformatf("cycle %0d: %0d confirmations started, %0d rejected", env.pins.cb.cycle,
                                     counters[0], counters[1]));
        last = counters;
      end
      if (!env.pins.cb.irq) continue;
      env.bus.read_ok(HOH_IRQ_STATUS, status);
      env.bus.write_ok(HOH_IRQ_STATUS, status);
      if (status & HOH_IRQ_CELL_PENDING) check_pending();
    end
  endtask

  virtual task body();
    logic [31:0] starts;
    logic [31:0] rejects;
    hoh_tb_log::require("sector_identity");
    bring_up();
    watch(env.pins.cb.cycle + env.run_cycles());
    env.bus.read_ok(env.firmware.carrier_reg(0, HOH_CONFIRM_STARTS), starts);
    env.bus.read_ok(env.firmware.carrier_reg(0, HOH_CONFIRM_REJECTS), rejects);
    hoh_tb_log::note($sformatf("cycle %0d: %0d sectors confirmed, %0d confirmations started, %0d rejected",
                               env.pins.cb.cycle, confirmed.size(), starts, rejects));
    foreach (env.truth.cells[n]) begin
      if (env.truth.cells[n].carrier != 0) continue;
      void'(hoh_tb_log::check(confirmed.exists(env.truth.cells[n].cell_id), "sector_confirmed",
                              $sformatf("planted identity %0d was never confirmed", env.truth.cells[n].cell_id)));
    end
    env.firmware.set_ctrl(2'b00, 2'b00);
  endtask
endclass

function automatic hoh_top_test hoh_make_sectors_test(string name, hoh_env env);
  hoh_test_sectors sectors;
  case (name)
    "top_sectors_1m4": sectors = new(env, BW_1M4, 4);
    "top_sectors_20m": sectors = new(env, BW_20M, 3);
    default: sectors = null;
  endcase
  return sectors;
endfunction
