`timescale 1ns / 1ps

module tb_chan_est;
  import hoh_pkg::*;
  import hoh_sched_pkg::*;

  localparam int unsigned NUM_CARRIERS = 2;
  localparam int unsigned NUM_ENTRIES = 8;
  localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES;
  localparam int unsigned CELL = 3;
  localparam int unsigned ENTRY = CELL % NUM_ENTRIES;
  // entries of carrier 0 that carry the same cell in the late-clear case, ahead of CELL in the
  // estimator's hand-over order
  localparam int unsigned NEXT_ENTRY = 1;
  localparam int unsigned BUSY_ENTRY = 2;
  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned RESULT_DELAY = 40;

  // tolerances against the model, record units
  localparam int TOL_TIMING = 16;
  localparam int TOL_BIAS = 64;
  localparam int TOL_POWER = 256;
  localparam int TOL_NOISE = 384;
  localparam int TOL_SINR = 384;
  localparam int TOL_SPREAD = 64;
  localparam int TOL_ANGLE = 100;
  localparam int SINR_FLOOR = 50 * 256;

  logic clk = 1'b0;
  logic rst_n;
  logic [NUM_CARRIERS-1:0] soft_reset = '0;
  hoh_cell_cfg_t [NUM_CELLS-1:0] cell_cfg;
  logic [NUM_CARRIERS-1:0][INDEX_W-1:0] carrier_index;
  logic [NUM_CARRIERS-1:0] carrier_tick = '0;
  logic [NUM_CARRIERS-1:0][15:0] firstpath_cfg;
  logic [NUM_CARRIERS-1:0][7:0] noise_cfg;
  logic post_valid = 1'b0;
  hoh_elem_beat_t post_beat;
  logic pilot_wr = 1'b0;
  logic pilot_rd = 1'b0;
  logic [3:0] pilot_cell = '0;
  logic [9:0] pilot_addr = '0;
  logic [31:0] pilot_data = '0;
  logic pilot_rd_valid;
  logic [31:0] pilot_rd_data;
  logic snap_request = 1'b0;
  logic [3:0] snap_cell = '0;
  logic drop_valid = 1'b0;
  hoh_drop_t drop;
  logic job_valid;
  logic job_ready = 1'b0;
  hoh_job_t job;
  logic start = 1'b0;
  hoh_job_t start_job;
  logic reader_ready;
  logic grid_release_valid;
  logic [GRID_W-1:0] grid_release_grid;
  hoh_owner_t grid_release_owner;
  logic pdp_release_valid;
  logic [PDP_W-1:0] pdp_release_pdp;
  hoh_owner_t pdp_release_owner;
  logic fft_valid;
  hoh_fft_in_t fft_in;
  logic meas_valid;
  hoh_meas_t meas;
  logic snap_valid;
  logic snap_ready = 1'b0;
  logic [63:0] snap_data;
  logic snap_last;
  logic snap_cancel;
  logic regs_cancel = 1'b0;
  logic capture_valid;
  logic [CARRIER_W-1:0] capture_carrier;
  logic [ENTRY_W-1:0] capture_entry;
  logic [GEN_W-1:0] capture_gen;
  logic [SLOT_W-1:0] capture_slot;

  always #1 clk = !clk;

  hoh_chan_est #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ENTRIES (NUM_ENTRIES)
  ) dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .soft_reset_i                (soft_reset),
      .cell_cfg_i                  (cell_cfg),
      .carrier_index_i             (carrier_index),
      .carrier_tick_i              (carrier_tick),
      .carrier_firstpath_cfg_i     (firstpath_cfg),
      .carrier_noise_cfg_i         (noise_cfg),
      .post_elem_valid_i           (post_valid),
      .post_elem_beat_i            (post_beat),
      .regs_pilot_wr_valid_i       (pilot_wr),
      .regs_pilot_rd_valid_i       (pilot_rd),
      .regs_pilot_cell_i           (pilot_cell),
      .regs_pilot_addr_i           (pilot_addr),
      .regs_pilot_wr_data_i        (pilot_data),
      .regs_pilot_rd_valid_o       (pilot_rd_valid),
      .regs_pilot_rd_data_o        (pilot_rd_data),
      .regs_snap_request_i         (snap_request),
      .regs_snap_cell_i            (snap_cell),
      .regs_snap_cancel_i          (regs_cancel),
      .sched_drop_valid_i          (drop_valid),
      .sched_drop_i                (drop),
      .chest_job_valid_o           (job_valid),
      .chest_job_ready_i           (job_ready),
      .chest_job_o                 (job),
      .sched_chest_start_i         (start),
      .sched_chest_job_i           (start_job),
      .chest_ready_o               (reader_ready),
      .chest_grid_release_valid_o  (grid_release_valid),
      .chest_grid_release_grid_o   (grid_release_grid),
      .chest_grid_release_owner_o  (grid_release_owner),
      .chest_pdp_release_valid_o   (pdp_release_valid),
      .chest_pdp_release_pdp_o     (pdp_release_pdp),
      .chest_pdp_release_owner_o   (pdp_release_owner),
      .chest_fft_valid_o           (fft_valid),
      .chest_fft_o                 (fft_in),
      .chest_meas_valid_o          (meas_valid),
      .chest_meas_o                (meas),
      .chest_snap_capture_valid_o  (capture_valid),
      .chest_snap_capture_carrier_o(capture_carrier),
      .chest_snap_capture_entry_o  (capture_entry),
      .chest_snap_capture_gen_o    (capture_gen),
      .chest_snap_capture_slot_o   (capture_slot),
      .chest_snap_valid_o          (snap_valid),
      .chest_snap_ready_i          (snap_ready),
      .chest_snap_data_o           (snap_data),
      .chest_snap_last_o           (snap_last),
      .chest_snap_cancel_o         (snap_cancel)
  );

  // vectors
  typedef struct {
    int slot;
    int symbol;
    int antenna;
    longint start_index;
    int exponent;
    bit invalid;
    bit dropped;
    bit stale;
    int k[$];
    int port[$];
    int re[$];
    int im[$];
  } fwd_job_t;

  typedef struct {
    bit stale;
    bit disturbed;
    bit optional;
    bit measured;
    bit bad;
    bit dropped;
    int timing;
    int rs_power;
    int noise;
    int sinr;
    int spread;
    bit freq_valid;
    int angle;
    int span;
    int truth;
  } expect_t;

  typedef enum {
    STEP_JOB,
    STEP_HARD_RESET,
    STEP_SOFT_RESET,
    STEP_RESEED
  } step_kind_e;

  typedef struct {
    step_kind_e kind;
    int job;
  } step_t;

  int bw_code;
  int cell_id;
  int noise_free;
  int planted_noise;
  bit planted_known = 0;
  int thresholds[3];
  logic [31:0] pilot_words[1000];
  fwd_job_t jobs[$];
  step_t steps[$];
  expect_t expected[int];
  real snap_model[4][512][2];
  real grid_model[int][4][512][2];
  bit grid_known[int];
  int snap_first_model;
  int snap_slot_model = -1;
  bit snapshot_case;
  int errors = 0;
  int checks = 0;
  longint cycle = 0;
  string vectors;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    errors++;
    $display("FAIL %0t %s", $time, message);
  endfunction

  task automatic load(string path);
    int file;
    string line;
    string tag;
    int a;
    int b;
    int c;
    int d;
    int e;
    int f;
    int g;
    int h;
    int i;
    int j;
    int k;
    int l;
    int m;
    int n;
    real x;
    real y;
    longint big;
    fwd_job_t current;
    bit have_job = 0;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(
        file
    )) begin
      line = "";
      void'($fgets(line, file));
      if (line.len() < 2) continue;
      void'($sscanf(line, "%s", tag));
      case (tag)
        "cfg":
        void'($sscanf(
            line,
            "cfg %d %d %d %d %d %d",
            bw_code,
            cell_id,
            thresholds[0],
            thresholds[1],
            thresholds[2],
            noise_free
        ));
        "p": begin
          void'($sscanf(line, "p %d %h", a, b));
          pilot_words[a] = b;
        end
        "j": begin
          fwd_job_t fresh;
          if (have_job) begin
            jobs.push_back(current);
            steps.push_back('{STEP_JOB, jobs.size() - 1});
          end
          current = fresh;
          void'($sscanf(line, "j %d %d %d %d %d %d %d %d", a, b, c, big, d, e, f, g));
          current.slot = a;
          current.symbol = b;
          current.antenna = c;
          current.start_index = big;
          current.exponent = d;
          current.invalid = e[0];
          current.dropped = f[0];
          current.stale = g[0];
          have_job = 1;
        end
        "e": begin
          void'($sscanf(line, "e %d %d %d %d", a, b, c, d));
          current.k.push_back(a);
          current.port.push_back(b);
          current.re.push_back(c);
          current.im.push_back(d);
        end
        "x": begin
          expect_t entry;
          string   word;
          void'($sscanf(line, "x %d %s", a, word));
          entry.stale = 0;
          entry.disturbed = 0;
          if (word == "stale") begin
            entry.stale = 1;
          end else if (word == "disturbed") begin
            entry.disturbed = 1;
          end else begin
            void'($sscanf(
                line,
                "x %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
                a,
                b,
                c,
                d,
                e,
                f,
                g,
                h,
                i,
                j,
                k,
                l,
                m,
                n
            ));
            entry.optional = n[0];
            entry.stale = 0;
            entry.measured = b[0];
            entry.bad = c[0];
            entry.dropped = d[0];
            entry.timing = e;
            entry.rs_power = f;
            entry.noise = g;
            entry.sinr = h;
            entry.spread = i;
            entry.freq_valid = j[0];
            entry.angle = k;
            entry.span = l;
            entry.truth = m;
          end
          expected[a] = entry;
        end
        "s": begin
          void'($sscanf(line, "s %d %d %f %f", a, b, x, y));
          snap_model[a][b][0] = x;
          snap_model[a][b][1] = y;
          snapshot_case = 1;
        end
        "f": void'($sscanf(line, "f %d %d", snap_first_model, snap_slot_model));
        "n": begin
          void'($sscanf(line, "n %d", planted_noise));
          planted_known = 1;
        end
        "g": begin
          void'($sscanf(line, "g %d %d %d %d %f %f", a, b, c, d, x, y));
          grid_model[a][2*b+c][d][0] = x;
          grid_model[a][2*b+c][d][1] = y;
          grid_known[a] = 1;
        end
        "r": begin
          string word;
          if (have_job) begin
            jobs.push_back(current);
            steps.push_back('{STEP_JOB, jobs.size() - 1});
            have_job = 0;
          end
          void'($sscanf(line, "r %s", word));
          steps.push_back('{word == "hard" ? STEP_HARD_RESET :
                              word == "reseed" ? STEP_RESEED : STEP_SOFT_RESET, 0});
        end
        "end": begin
          if (have_job) begin
            jobs.push_back(current);
            steps.push_back('{STEP_JOB, jobs.size() - 1});
            have_job = 0;
          end
        end
        default: fail({"unparsed vector line: ", line});
      endcase
    end
    $fclose(file);
  endtask

  // reservations as the scheduler keeps them
  bit grid_busy[NUM_GRIDS];
  hoh_owner_t grid_owner[NUM_GRIDS];
  bit pdp_busy[NUM_PDP];
  hoh_owner_t pdp_owner[NUM_PDP];
  int slot_pdp[int];
  bit reset_seen = 0;
  int grid_releases = 0;
  int pdp_releases = 0;
  logic [GEN_W-1:0] gen = 4'd5;

  // buffers freed with a stale cir job, whose later release from the estimator is ignored
  hoh_owner_t stale_freed[$];
  int ignored_releases = 0;
  longint ignored_release_cycle = -1;

  function automatic bit same_owner(hoh_owner_t a, hoh_owner_t b, bit with_antenna);
    return a.carrier == b.carrier && a.entry == b.entry && a.gen == b.gen && a.slot == b.slot &&
        (!with_antenna || a.antenna == b.antenna);
  endfunction

  always @(posedge clk) begin
    if (rst_n && grid_release_valid) begin
      if (grid_busy[grid_release_grid] && same_owner(
              grid_owner[grid_release_grid], grid_release_owner, 1
          )) begin
        grid_busy[grid_release_grid] = 0;
        grid_releases++;
      end else if (!reset_seen) begin
        fail($sformatf("grid %0d released without its reservation", grid_release_grid));
      end
    end
    if (rst_n && pdp_release_valid) begin
      if (pdp_busy[pdp_release_pdp] && same_owner(
              pdp_owner[pdp_release_pdp], pdp_release_owner, 0
          )) begin
        pdp_busy[pdp_release_pdp] = 0;
        pdp_releases++;
      end else begin
        int found[$];
        found = stale_freed.find_first_index(owner) with (same_owner(owner, pdp_release_owner, 0));
        if (found.size() != 0) begin
          stale_freed.delete(found[0]);
          ignored_releases++;
          ignored_release_cycle = cycle;
        end else if (!reset_seen) begin
          fail($sformatf("pdp %0d released without its reservation", pdp_release_pdp));
        end
      end
    end
  end

  // the post-fft bus, one job at a time
  semaphore bus = new(1);
  int epoch = 0;
  int pending_reset = 0;

  task automatic drive_forward(fwd_job_t item, int entry, logic [GEN_W-1:0] job_gen, int grid,
                               int pdp);
    int points;
    hoh_elem_beat_t beats[];
    points = bw_fft_points(hoh_bw_e'(bw_code));
    beats  = new[points / 2];
    foreach (beats[index]) begin
      beats[index] = '0;
      beats[index].tag.job_type = JOB_TRACK;
      beats[index].tag.carrier = '0;
      beats[index].tag.antenna = item.antenna[0];
      beats[index].tag.entry = ENTRY_W'(entry);
      beats[index].tag.gen = job_gen;
      beats[index].tag.slot = SLOT_W'(item.slot);
      beats[index].tag.symbol = SYMBOL_W'(item.symbol);
      beats[index].tag.start_index = INDEX_W'(item.start_index);
      beats[index].tag.size = bw_fft_size(hoh_bw_e'(bw_code));
      beats[index].tag.grid_valid = grid >= 0;
      beats[index].tag.grid = GRID_W'(grid < 0 ? 0 : grid);
      beats[index].tag.pdp_valid = pdp >= 0;
      beats[index].tag.pdp = PDP_W'(pdp < 0 ? 0 : pdp);
      beats[index].tag.invalid = item.invalid;
      beats[index].exponent = EXP_W'(item.exponent);
      beats[index].first = index == 0;
      beats[index].last = index == points / 2 - 1;
    end
    foreach (item.k[index]) begin
      int bin;
      hoh_elem_t elem;
      bin = item.k[index] < 0 ? item.k[index] + points : item.k[index];
      elem.kind = ELEM_PILOT;
      elem.port = item.port[index][0];
      elem.k = SUBC_W'(item.k[index]);
      elem.value.re = SAMPLE_W'(item.re[index]);
      elem.value.im = SAMPLE_W'(item.im[index]);
      if (bin % 2 == 0) beats[bin/2].elem0 = elem;
      else beats[bin/2].elem1 = elem;
      beats[bin/2].lane_valid[bin%2] = 1'b1;
    end
    bus.get(1);
    // a pending reset lands at a random beat of this job
    if (pending_reset != 0) begin
      automatic int kind = pending_reset;
      automatic int delay = 4 + $urandom_range(0, points / 2 - 8);
      pending_reset = 0;
      fork
        begin
          repeat (delay) @(negedge clk);
          if (kind == 1) hard_reset();
          else soft_reset_carrier();
        end
      join_none
    end
    // the post-fft unit is reset with the estimator, so a job stops at a reset
    begin
      automatic int job_epoch = epoch;
      foreach (beats[index]) begin
        @(negedge clk);
        post_valid = job_epoch == epoch;
        post_beat  = beats[index];
      end
    end
    @(negedge clk);
    post_valid = 1'b0;
    post_beat  = '0;
    bus.put(1);
  endtask

  // fft model for the cir jobs
  hoh_job_t cir_queue[$];
  int cir_started = 0;
  int cir_results = 0;
  bit cir_hold[NUM_ENTRIES];
  bit result_hold = 0;
  bit last_cir_hold = 0;

  // power delay profile of each owner, the sum of the |h|^2 of the cir results it was given
  real pdp_model[int][];

  function automatic int owner_key(hoh_owner_t owner);
    return ((int'(owner.carrier) * NUM_ENTRIES + int'(owner.entry)) * 16 + int'(owner.gen)) * 64 +
        int'(owner.slot);
  endfunction

  function automatic hoh_owner_t job_owner(hoh_job_t item);
    hoh_owner_t owner;
    owner.carrier = item.carrier;
    owner.entry = item.entry;
    owner.gen = item.gen;
    owner.slot = item.slot;
    owner.antenna = item.antenna;
    return owner;
  endfunction

  always @(posedge clk) begin
    if (rst_n && job_valid && job_ready) begin
      cir_queue.push_back(job);
      if (job.job_type != JOB_CIR || !job.inverse || !job.grid_valid) fail("malformed cir job");
      if ($signed(
              job.deadline - job.ready_time
          ) > $signed(
              32'(bw_record_latency(hoh_bw_e'(bw_code)))
          ))
        fail("cir deadline beyond the record latency");
    end
  end

  function automatic real absolute(real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic void inverse_fft(ref real re[], ref real im[]);
    int size;
    int bits;
    size = re.size();
    bits = $clog2(size);
    for (int index = 0; index < size; index++) begin
      int reversed;
      reversed = 0;
      for (int bit_index = 0; bit_index < bits; bit_index++) begin
        if (index & (1 << bit_index)) reversed |= 1 << (bits - 1 - bit_index);
      end
      if (reversed > index) begin
        real swap;
        swap = re[index];
        re[index] = re[reversed];
        re[reversed] = swap;
        swap = im[index];
        im[index] = im[reversed];
        im[reversed] = swap;
      end
    end
    for (int span = 2; span <= size; span *= 2) begin
      for (int base = 0; base < size; base += span) begin
        for (int offset = 0; offset < span / 2; offset++) begin
          real angle;
          real wr;
          real wi;
          real tr;
          real ti;
          int  top;
          int  bottom;
          angle = 2.0 * 3.141592653589793 * offset / span;
          wr = $cos(angle);
          wi = $sin(angle);
          top = base + offset;
          bottom = top + span / 2;
          tr = re[bottom] * wr - im[bottom] * wi;
          ti = re[bottom] * wi + im[bottom] * wr;
          re[bottom] = re[top] - tr;
          im[bottom] = im[top] - ti;
          re[top] = re[top] + tr;
          im[top] = im[top] + ti;
        end
      end
    end
  endfunction

  task automatic run_cir(hoh_job_t item);
    int points;
    real re[];
    real im[];
    real peak;
    int exponent;
    int beat;
    hoh_elem_beat_t beats[];
    int job_epoch;
    int scale_exponent;
    points = fft_size_points(item.size);
    re = new[points];
    im = new[points];
    job_epoch = epoch;
    @(negedge clk);
    start = 1'b1;
    start_job = item;
    @(negedge clk);
    start = 1'b0;
    for (int wait_cycle = 1; wait_cycle < 16; wait_cycle++) begin
      if (epoch != job_epoch) return;
      if (fft_valid) fail("fft input before its start latency");
      @(negedge clk);
    end
    for (beat = 0; beat < points / 2; beat++) begin
      if (epoch != job_epoch) return;
      if (!fft_valid) fail($sformatf("fft input gap at beat %0d", beat));
      if (fft_in.first != (beat == 0) || fft_in.last != (beat == points / 2 - 1))
        fail("fft input first or last misplaced");
      if (fft_in.tag.grid != item.grid || fft_in.tag.job_type != JOB_CIR) fail("fft input tag");
      re[2*beat]   = $itor($signed(fft_in.sample0.re));
      im[2*beat]   = $itor($signed(fft_in.sample0.im));
      re[2*beat+1] = $itor($signed(fft_in.sample1.re));
      im[2*beat+1] = $itor($signed(fft_in.sample1.im));
      @(negedge clk);
    end
    if (epoch != job_epoch) return;
    if (fft_valid) fail("fft input beyond the last beat");
    cir_started++;
    scale_exponent = int'($signed(dut.u_grid.grid_exponent_q[item.grid]));
    if (grid_known.exists(int'(item.slot))) begin
      real worst;
      real largest;
      int  cir;
      cir = 2 * item.antenna + item.grid[0];
      worst = 0.0;
      largest = 0.0;
      for (int index = 0; index < points; index++) begin
        real model_re;
        real model_im;
        real error;
        model_re = grid_model[int'(item.slot)][cir][index][0];
        model_im = grid_model[int'(item.slot)][cir][index][1];
        error = (re[index] * 2.0 ** scale_exponent - model_re) ** 2 +
            (im[index] * 2.0 ** scale_exponent - model_im) ** 2;
        if (error > worst) worst = error;
        if (model_re ** 2 + model_im ** 2 > largest) largest = model_re ** 2 + model_im ** 2;
      end
      checks++;
      if (worst > largest * 1e-5) begin
        fail($sformatf(
             "slot %0d cir %0d grid differs from the model interpolation, worst %f of %f",
             item.slot,
             cir,
             $sqrt(
                 worst
             ),
             $sqrt(
                 largest
             )
             ));
      end
    end
    inverse_fft(re, im);
    peak = 1.0;
    foreach (re[index]) begin
      if (absolute(re[index]) > peak) peak = absolute(re[index]);
      if (absolute(im[index]) > peak) peak = absolute(im[index]);
    end
    exponent = 0;
    while (peak / (2.0 ** exponent) >= 32767.0) exponent++;
    while (peak / (2.0 ** exponent) < 16384.0 && exponent > -20) exponent--;
    beats = new[points / 2];
    foreach (beats[index]) begin
      beats[index] = '0;
      beats[index].tag = job_to_tag(item, 1'b0);
      beats[index].exponent = EXP_W'(exponent);
      beats[index].first = index == 0;
      beats[index].last = index == points / 2 - 1;
      beats[index].lane_valid = 2'b11;
      beats[index].elem0.kind = ELEM_TAP;
      beats[index].elem1.kind = ELEM_TAP;
      beats[index].elem0.k = SUBC_W'(2 * index);
      beats[index].elem1.k = SUBC_W'(2 * index + 1);
      beats[index].elem0.value.re = SAMPLE_W'($rtoi($floor(re[2*index] / (2.0 ** exponent) + 0.5)));
      beats[index].elem0.value.im = SAMPLE_W'($rtoi($floor(im[2*index] / (2.0 ** exponent) + 0.5)));
      beats[index].elem1.value.re =
          SAMPLE_W'($rtoi($floor(re[2*index+1] / (2.0 ** exponent) + 0.5)));
      beats[index].elem1.value.im =
          SAMPLE_W'($rtoi($floor(im[2*index+1] / (2.0 ** exponent) + 0.5)));
    end
    fork
      automatic int  started_epoch = epoch;
      automatic int  key = owner_key(job_owner(item));
      automatic real scale = 2.0 ** (2 * (exponent + scale_exponent));
      begin
        repeat (RESULT_DELAY) @(negedge clk);
        forever begin
          while (result_hold || (last_cir_hold && item.antenna && item.grid[0])) @(negedge clk);
          bus.get(1);
          if (!result_hold && !(last_cir_hold && item.antenna && item.grid[0])) break;
          bus.put(1);
        end
        if (started_epoch == epoch) begin
          foreach (beats[index]) begin
            @(negedge clk);
            post_valid = started_epoch == epoch;
            post_beat  = beats[index];
            // the estimator takes no result of a stale generation into a buffer
            if (post_valid && !soft_reset[item.carrier] && item.gen ==
                cell_cfg[int'(item.carrier) * NUM_ENTRIES + int'(item.entry)].gen &&
                pdp_model.exists(
                    key
                )) begin
              pdp_model[key][2*index] += scale * ($itor(
                  $signed(beats[index].elem0.value.re)
              ) ** 2 + $itor(
                  $signed(beats[index].elem0.value.im)
              ) ** 2);
              pdp_model[key][2*index+1] += scale * ($itor(
                  $signed(beats[index].elem1.value.re)
              ) ** 2 + $itor(
                  $signed(beats[index].elem1.value.im)
              ) ** 2);
            end
          end
          @(negedge clk);
          post_valid = 1'b0;
          post_beat  = '0;
          cir_results++;
        end
        bus.put(1);
      end
    join_none
  endtask

  // The scheduler removes a queued cir job whose cell has changed generation and frees its grid
  // and its slot's pdp buffer at once, without a drop report.
  task automatic remove_stale_jobs();
    for (int index = cir_queue.size() - 1; index >= 0; index--) begin
      hoh_job_t   item;
      hoh_owner_t owner;
      item  = cir_queue[index];
      owner = job_owner(item);
      if (item.gen == cell_cfg[int'(item.carrier)*NUM_ENTRIES+int'(item.entry)].gen) continue;
      if (grid_busy[item.grid] && same_owner(grid_owner[item.grid], owner, 1)) begin
        grid_busy[item.grid] = 0;
      end
      if (item.pdp_valid && pdp_busy[item.pdp] && same_owner(pdp_owner[item.pdp], owner, 0)) begin
        pdp_busy[item.pdp] = 0;
        stale_freed.push_back(owner);
      end
      cir_queue.delete(index);
    end
  endtask

  initial begin
    forever begin
      @(negedge clk);
      if (rst_n) remove_stale_jobs();
      if (rst_n && reader_ready) begin
        for (int index = 0; index < cir_queue.size(); index++) begin
          hoh_job_t item;
          item = cir_queue[index];
          if (cir_hold[item.entry]) continue;
          cir_queue.delete(index);
          run_cir(item);
          break;
        end
      end
    end
  end

  // every pdp word that the measurement stage reads against the owner's sum of cir powers
  logic             pdp_read_pending = 1'b0;
  logic [PDP_W-1:0] pdp_read_buffer;
  int               pdp_read_tap;
  int               pdp_checks = 0;
  real              pdp_error_worst = 0.0;

  always @(posedge clk) begin
    if (rst_n && pdp_read_pending) begin
      if (!pdp_busy[pdp_read_buffer]) begin
        if (!reset_seen) fail($sformatf("pdp %0d read while it has no owner", pdp_read_buffer));
      end else begin
        int  key;
        int  exponent;
        real unit;
        key  = owner_key(pdp_owner[pdp_read_buffer]);
        exponent = int'($signed(dut.pdp_exponent[pdp_read_buffer]));
        unit = 2.0 ** exponent;
        for (int bank = 0; bank < 2; bank++) begin
          real stored;
          real wanted;
          real error;
          stored = $itor(dut.pdp_read_data[bank]) * unit;
          wanted = pdp_model.exists(key) ? pdp_model[key][pdp_read_tap+bank] : 0.0;
          error  = absolute(stored - wanted) / unit;
          if (error > pdp_error_worst) pdp_error_worst = error;
          checks++;
          pdp_checks++;
          // each of the four sums truncates the shifted terms by less than one word unit
          if (error > 8.0) begin
            fail($sformatf(
                 "slot %0d pdp %0d tap %0d holds %e, its cirs sum to %e",
                 pdp_owner[pdp_read_buffer].slot,
                 pdp_read_buffer,
                 pdp_read_tap + bank,
                 stored,
                 wanted
                 ));
          end
        end
      end
    end
    pdp_read_pending <= rst_n && dut.path_read_valid;
    pdp_read_buffer  <= dut.path_read_pdp;
    pdp_read_tap     <= 2 * int'(dut.path_read_address);
  end

  // latencies: last symbol-4 beat to its second cir job, last cir beat to the measurement
  longint grid_last_beat = -1;
  longint cir_last_beat = -1;
  int grid_jobs_seen = 0;
  int grid_latency_worst = 0;
  int meas_latency_worst = 0;

  always @(posedge clk) begin
    if (rst_n && post_valid && post_beat.last && !post_beat.tag.inverse &&
        post_beat.tag.grid_valid && !post_beat.tag.invalid && post_beat.tag.gen == gen) begin
      grid_last_beat = cycle;
      grid_jobs_seen = 0;
    end
    if (rst_n && job_valid && job_ready && grid_last_beat >= 0) begin
      grid_jobs_seen++;
      if (grid_jobs_seen == 2) begin
        if (int'(cycle - grid_last_beat) > grid_latency_worst)
          grid_latency_worst = int'(cycle - grid_last_beat);
        grid_last_beat = -1;
      end
    end
    if (rst_n && post_valid && post_beat.last && post_beat.tag.inverse) cir_last_beat = cycle;
    if (rst_n && meas_valid && meas.timing_valid && cir_last_beat >= 0) begin
      if (int'(cycle - cir_last_beat) > meas_latency_worst)
        meas_latency_worst = int'(cycle - cir_last_beat);
    end
  end

  // measurements
  int meas_count = 0;
  bit meas_seen[int];
  bit late_clear_case;

  function automatic void check_near(string name, int slot, int actual, int wanted, int tolerance);
    checks++;
    if (actual > wanted + tolerance || actual < wanted - tolerance) begin
      fail($sformatf(
           "slot %0d %s %0d, model %0d (tolerance %0d)", slot, name, actual, wanted, tolerance));
    end
  endfunction

  int timing_worst = 0;
  int bias_worst = 0;
  int power_worst = 0;
  int noise_worst = 0;
  int spread_worst = 0;
  int angle_worst = 0;
  longint planted_sum = 0;
  int planted_count = 0;

  function automatic int magnitude(int value);
    return value < 0 ? -value : value;
  endfunction

  always @(posedge clk) begin
    if (rst_n && meas_valid) begin
      int slot;
      expect_t entry;
      slot = int'(meas.slot);
      meas_count++;
      if (late_clear_case) slot += 64 * int'(meas.entry);
      $display(
          "meas slot %0d invalid %0d dropped %0d timing %0d/%0d freq %0d/%0d span %0d power %0d noise %0d sinr %0d spread %0d",
          slot, meas.invalid, meas.dropped, meas.timing_valid, int'($signed(meas.timing_error)),
          meas.freq_valid, int'($signed(meas.freq_angle)), int'(meas.freq_span), int'($signed
          (meas.rs_power)), int'($signed(meas.noise)), int'($signed(meas.sinr)),
          int'(meas.delay_spread));
      if (meas.carrier != '0 || !(meas.entry == ENTRY_W'(ENTRY) ||
                                  (late_clear_case && meas.entry inside {NEXT_ENTRY, BUSY_ENTRY})))
        fail("measurement of another cell");
      if (meas_seen.exists(slot)) fail($sformatf("second measurement of slot %0d", slot));
      if (drop_applied && meas.entry == ENTRY_W'(ENTRY))
        fail($sformatf("measurement of slot %0d after the drop", slot));
      meas_seen[slot] = 1;
      if (!expected.exists(slot)) begin
        fail($sformatf("measurement of unexpected slot %0d", slot));
      end else begin
        entry = expected[slot];
        if (entry.stale) begin
          fail($sformatf("measurement of stale slot %0d", slot));
        end else if (entry.disturbed) begin
          checks++;
          if (meas.timing_valid || meas.freq_valid)
            fail($sformatf("measured slot %0d across a reset", slot));
        end else begin
          checks++;
          if (meas.timing_valid != entry.measured) fail($sformatf("slot %0d timing_valid", slot));
          if (meas.dropped != entry.dropped) fail($sformatf("slot %0d dropped flag", slot));
          if (meas.invalid != (entry.bad && !entry.dropped))
            fail($sformatf("slot %0d invalid flag", slot));
          if (meas.freq_valid != entry.freq_valid) begin
            fail($sformatf(
                 "slot %0d freq_valid %0d, model %0d", slot, meas.freq_valid, entry.freq_valid));
          end
          if (entry.measured && meas.timing_valid) begin
            check_near("timing_error", slot, meas.timing_error, entry.timing, TOL_TIMING);
            check_near("rs_power", slot, meas.rs_power, entry.rs_power, TOL_POWER);
            // past the floor set by the 16-bit pilot estimates the noise is rounding, not model
            if (entry.noise != -32768 && entry.sinr < SINR_FLOOR) begin
              check_near("noise", slot, meas.noise, entry.noise, TOL_NOISE);
              check_near("sinr", slot, meas.sinr, entry.sinr, TOL_SINR);
              noise_worst = magnitude(meas.noise - entry.noise) > noise_worst ?
                  magnitude(meas.noise - entry.noise) : noise_worst;
            end
            check_near("delay_spread", slot, meas.delay_spread, entry.spread, TOL_SPREAD);
            planted_sum += longint'($signed(meas.noise));
            planted_count++;
            timing_worst = magnitude(meas.timing_error - entry.timing) > timing_worst ?
                magnitude(meas.timing_error - entry.timing) : timing_worst;
            power_worst = magnitude(meas.rs_power - entry.rs_power) > power_worst ?
                magnitude(meas.rs_power - entry.rs_power) : power_worst;
            spread_worst = magnitude(meas.delay_spread - entry.spread) > spread_worst ?
                magnitude(meas.delay_spread - entry.spread) : spread_worst;
            if (noise_free != 0) begin
              int bias;
              bias = magnitude(meas.timing_error * 16 - entry.truth);
              bias_worst = bias > bias_worst ? bias : bias_worst;
              check_near("first path against the planted delay (1/4096)", slot,
                         meas.timing_error * 16, entry.truth, TOL_BIAS);
            end
          end
          if (entry.freq_valid && meas.freq_valid) begin
            int difference;
            difference = int'($signed(meas.freq_angle)) - entry.angle;
            if (difference > 32768) difference -= 65536;
            if (difference < -32768) difference += 65536;
            check_near("freq_angle", slot, difference, 0, TOL_ANGLE);
            check_near("freq_span", slot, int'(meas.freq_span), entry.span, 1);
            angle_worst = magnitude(difference) > angle_worst ? magnitude(difference) : angle_worst;
          end
        end
      end
    end
  end

  // snapshot words
  logic [63:0] snap_words[$];

  int captures = 0;
  int capture_slot_seen = -1;
  bit cancel_case;
  int words_after_cancel = 0;
  int estimator_cancels = 0;

  // With +reseed_after_capture the cell is dropped and seeded with other settings in the two
  // cycles after the capture, while the snapshot header has still to leave.
  bit reseed_case;

  task automatic reseed_cell();
    @(negedge clk);
    cell_cfg[CELL].gen   = gen + 1'b1;
    cell_cfg[CELL].state = CELL_FREE;
    @(negedge clk);
    cell_cfg[CELL].state = CELL_PENDING;
    cell_cfg[CELL].cell_id = CELL_ID_W'((cell_id + 1) % 504);
    cell_cfg[CELL].extended_cp = !cell_cfg[CELL].extended_cp;
    cell_cfg[CELL].tdd = !cell_cfg[CELL].tdd;
    cell_cfg[CELL].dl_subframe_mask = 10'b0000110011;
    cell_cfg[CELL].ifo = cell_cfg[CELL].ifo + 1'b1;
  endtask

  always @(posedge clk) begin
    if (rst_n && capture_valid && reseed_case) begin
      fork
        reseed_cell();
      join_none
    end
  end

  // with +cancel_after_capture the register block cancels the snapshot once it is captured
  always @(posedge clk) begin
    regs_cancel <= cancel_case && rst_n && capture_valid;
    if (rst_n && regs_cancel === 1'b0 && captures != 0 && cancel_case && snap_valid)
      words_after_cancel++;
    if (rst_n && snap_cancel) estimator_cancels++;
  end

  always @(posedge clk) begin
    if (rst_n) snap_ready <= ($urandom % 4) != 0;
    if (rst_n && snap_valid && snap_ready) snap_words.push_back(snap_data);
    if (rst_n && capture_valid) begin
      captures++;
      capture_slot_seen = int'(capture_slot);
      if (snap_words.size() != 0) fail("snapshot capture reported after its first word");
      if (capture_carrier != '0 || capture_entry != ENTRY_W'(ENTRY) || capture_gen != gen)
        fail("snapshot capture names another cell or generation");
    end
  end

  task automatic check_snapshot();
    int  first;
    int  points;
    real peak;
    real worst;
    points = bw_cir_points(hoh_bw_e'(bw_code));
    if (snap_words.size() != 136) begin
      fail($sformatf("snapshot of %0d words", snap_words.size()));
      return;
    end
    if (captures != 1 || capture_slot_seen != snap_slot_model)
      fail($sformatf(
           "%0d snapshot captures, slot %0d, model slot %0d",
           captures,
           capture_slot_seen,
           snap_slot_model
           ));
    if (int'(snap_words[0][36:32]) != snap_slot_model) fail("snapshot header slot");
    if (int'(snap_words[0][24:16]) != cell_id) fail("snapshot header identity");
    first = int'($signed(snap_words[2][15:0]));
    if (int'(snap_words[2][31:16]) != points) fail("snapshot cir size");
    if (first > snap_first_model + 1 || first < snap_first_model - 1) begin
      fail($sformatf("snapshot first tap %0d, model %0d", first, snap_first_model));
      return;
    end
    peak  = 0.0;
    worst = 0.0;
    for (int cir = 0; cir < 4; cir++) begin
      int exponent;
      exponent = int'($signed(snap_words[2][32+8*cir+:8]));
      for (int tap = 0; tap < 64; tap++) begin
        logic [31:0] word;
        real hw_re;
        real hw_im;
        real model_re;
        real model_im;
        int index;
        word = snap_words[8+32*cir+tap/2][32*(tap%2)+:32];
        hw_re = $itor($signed(word[15:0])) * (2.0 ** exponent);
        hw_im = $itor($signed(word[31:16])) * (2.0 ** exponent);
        index = ((first + tap) % points + points) % points;
        model_re = snap_model[cir][index][0];
        model_im = snap_model[cir][index][1];
        if ($sqrt(model_re * model_re + model_im * model_im) > peak)
          peak = $sqrt(model_re * model_re + model_im * model_im);
        if ($sqrt((hw_re - model_re) ** 2 + (hw_im - model_im) ** 2) > worst)
          worst = $sqrt((hw_re - model_re) ** 2 + (hw_im - model_im) ** 2);
      end
    end
    checks++;
    $display("snapshot: worst tap error %f of peak %f", worst, peak);
    if (worst > 0.02 * peak) fail("snapshot taps differ from the model");
  endtask

  // reset helpers

  task automatic hard_reset();
    @(negedge clk);
    rst_n = 1'b0;
    epoch++;
    reset_seen = 1;
    foreach (grid_busy[index]) grid_busy[index] = 0;
    foreach (pdp_busy[index]) pdp_busy[index] = 0;
    cir_queue.delete();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    // an access in the first cycle after reset
    pilot_wr = 1'b1;
    pilot_cell = 4'(CELL);
    pilot_addr = '0;
    pilot_data = pilot_words[0];
    @(negedge clk);
    pilot_wr = 1'b0;
  endtask

  task automatic soft_reset_carrier();
    @(negedge clk);
    soft_reset[0] = 1'b1;
    reset_seen = 1;
    gen = gen + 1'b1;
    cell_cfg[CELL].gen = gen;
    foreach (grid_busy[index]) grid_busy[index] = 0;
    foreach (pdp_busy[index]) pdp_busy[index] = 0;
    repeat (4) @(negedge clk);
    soft_reset[0] = 1'b0;
  endtask

  // The cell is dropped once its slots are measured and seeded again with the same settings, so
  // that the new generation's slots follow the model.
  task automatic drop_and_seed();
    wait_released();
    @(negedge clk);
    gen = gen + 1'b1;
    cell_cfg[CELL].gen = gen;
    cell_cfg[CELL].state = CELL_FREE;
    @(negedge clk);
    cell_cfg[CELL].state = CELL_PENDING;
    @(negedge clk);
    cell_cfg[CELL].state = CELL_TRACK;
  endtask

  task automatic wait_idle();
    int quiet;
    quiet = 0;
    while (quiet < 3000) begin
      @(negedge clk);
      if (post_valid || cir_queue.size() != 0 || job_valid || fft_valid) quiet = 0;
      else quiet++;
    end
  endtask

  // a grid pair and, for the first symbol-4 job of a slot, a pdp buffer
  task automatic reserve(fwd_job_t item, int entry, logic [GEN_W-1:0] job_gen, output int grid,
                         output int pdp);
    hoh_owner_t owner;
    int slot_key;
    owner.carrier = '0;
    owner.entry = ENTRY_W'(entry);
    owner.gen = job_gen;
    owner.slot = SLOT_W'(item.slot);
    owner.antenna = item.antenna[0];
    grid = -1;
    while (grid < 0) begin
      for (int pair = 0; pair < NUM_GRIDS / 2 && grid < 0; pair++) begin
        if (!grid_busy[2*pair] && !grid_busy[2*pair+1]) grid = 2 * pair;
      end
      if (grid < 0) @(negedge clk);
    end
    grid_busy[grid] = 1;
    grid_busy[grid+1] = 1;
    grid_owner[grid] = owner;
    grid_owner[grid+1] = owner;
    slot_key = entry * 64 + item.slot;
    if (slot_pdp.exists(
            slot_key
        ) && pdp_busy[slot_pdp[slot_key]] && same_owner(
            pdp_owner[slot_pdp[slot_key]], owner, 0
        )) begin
      pdp = slot_pdp[slot_key];
    end else begin
      pdp = -1;
      while (pdp < 0) begin
        for (int index = 0; index < NUM_PDP && pdp < 0; index++) begin
          if (!pdp_busy[index]) pdp = index;
        end
        if (pdp < 0) @(negedge clk);
      end
      pdp_busy[pdp] = 1;
      pdp_owner[pdp] = owner;
      slot_pdp[slot_key] = pdp;
      pdp_model[owner_key(owner)] = new[hoh_chan_pkg::CIR_MAX];
    end
  endtask

  // A cell dropped during one of its windows, with firmware table traffic from the first cycle in
  // which the cell reads FREE. The register block can access the table one cycle later at the
  // earliest, so this is one cycle ahead of any real firmware.
  localparam int unsigned DROP_DELAY = 24;
  localparam int unsigned DROP_WORDS = 48;
  localparam int unsigned LATE_DROP_DELAY = 200;

  int drop_slot = -1;
  bit drop_mid_cir = 0;
  bit drop_applied = 0;
  bit drop_done = 0;
  int drop_reads = 0;
  logic [31:0] drop_expected[$];

  task automatic wait_released();
    bit busy;
    do begin
      @(negedge clk);
      busy = cir_queue.size() != 0;
      foreach (grid_busy[index]) busy |= grid_busy[index];
      foreach (pdp_busy[index]) busy |= pdp_busy[index];
    end while (busy);
  endtask

  task automatic drop_with_table_traffic();
    repeat (DROP_DELAY) @(negedge clk);
    cell_cfg[CELL].gen = gen + 1'b1;
    cell_cfg[CELL].state = CELL_FREE;
    drop_applied = 1;
    for (int index = 0; index < DROP_WORDS; index++) begin
      pilot_cell = 4'(CELL);
      pilot_addr = 10'(index);
      pilot_data = ~pilot_words[index];
      pilot_wr   = 1'b1;
      @(negedge clk);
      pilot_wr = 1'b0;
      pilot_rd = 1'b1;
      drop_expected.push_back(~pilot_words[index]);
      @(negedge clk);
      pilot_rd = 1'b0;
    end
    drop_done = 1;
  endtask

  always @(posedge clk) begin
    if (rst_n && pilot_rd_valid && drop_expected.size() != 0) begin
      checks++;
      drop_reads++;
      if (pilot_rd_data != drop_expected.pop_front()) fail("pilot table read after the drop");
    end
  end

  // With +pdp_late_clear the cell is dropped while its slot 0 cir jobs wait in the scheduler's
  // queue, which frees the slot's pdp buffer at once. The estimator discards the slot only after
  // the three measurements ahead of it, and the buffer goes straight to slot 1 of NEXT_ENTRY,
  // whose later cirs wait until the estimator has released the discarded slot.
  localparam logic [GEN_W-1:0] NEXT_GEN = 4'd9;
  localparam logic [GEN_W-1:0] BUSY_GEN = 4'd12;
  localparam int unsigned LATE_RELEASE_CYCLES = 5000;

  int late_pdp = -1;
  hoh_owner_t late_owner;
  longint late_first_cir = -1;

  function automatic int find_job(int slot, int symbol, int antenna);
    foreach (jobs[index]) begin
      if (jobs[index].slot == slot && jobs[index].symbol == symbol &&
          jobs[index].antenna == antenna)
        return index;
    end
    $fatal(1, "no job of slot %0d symbol %0d antenna %0d", slot, symbol, antenna);
  endfunction

  task automatic drive_reference(int entry, logic [GEN_W-1:0] job_gen, int slot, int reference,
                                 output int pdp);
    pdp = -1;
    for (int antenna = 0; antenna < 2; antenna++) begin
      fwd_job_t item;
      int grid;
      item = jobs[find_job(slot, reference==0?0 : jobs[find_job(slot, 0, 0)+2].symbol, antenna)];
      grid = -1;
      carrier_index[0] = INDEX_W'(item.start_index + bw_fft_points(hoh_bw_e'(bw_code)) + 40);
      if (reference != 0) reserve(item, entry, job_gen, grid, pdp);
      drive_forward(item, entry, job_gen, grid, pdp);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && late_clear_case && post_valid && post_beat.first && post_beat.tag.inverse &&
        post_beat.tag.entry == ENTRY_W'(NEXT_ENTRY) && post_beat.tag.slot == SLOT_W'(1) &&
        late_first_cir < 0) begin
      late_first_cir = cycle;
      if (ignored_release_cycle < 0) result_hold = 1;
    end
    if (result_hold && late_first_cir >= 0 &&
        (ignored_release_cycle >= 0 || cycle > late_first_cir + LATE_RELEASE_CYCLES))
      result_hold = 0;
  end

  task automatic late_clear_run();
    int pdp;
    cir_hold[ENTRY] = 1;
    result_hold = 1;
    drive_reference(ENTRY, gen, 0, 0, pdp);
    drive_reference(ENTRY, gen, 0, 1, pdp);
    drive_reference(NEXT_ENTRY, NEXT_GEN, 0, 0, pdp);
    drive_reference(NEXT_ENTRY, NEXT_GEN, 0, 1, pdp);
    drive_reference(BUSY_ENTRY, BUSY_GEN, 0, 0, pdp);
    drive_reference(BUSY_ENTRY, BUSY_GEN, 0, 1, pdp);
    drive_reference(BUSY_ENTRY, BUSY_GEN, 1, 0, pdp);
    drive_reference(BUSY_ENTRY, BUSY_GEN, 1, 1, pdp);
    drive_reference(NEXT_ENTRY, NEXT_GEN, 1, 0, pdp);
    // the last cir of each slot is held back, so that the three slots complete together
    last_cir_hold = 1;
    while (cir_started < 12) @(negedge clk);
    result_hold = 0;
    while (cir_results < 9) @(negedge clk);
    last_cir_hold = 0;
    while (cir_results < 12) @(negedge clk);

    late_pdp = slot_pdp[ENTRY*64];
    late_owner = pdp_owner[late_pdp];
    cell_cfg[CELL].gen = gen + 1'b1;
    cell_cfg[CELL].state = CELL_FREE;
    drop_applied = 1;
    $display("chanest: cell dropped at cycle %0d with pdp %0d", cycle, late_pdp);
    @(negedge clk);
    drive_reference(NEXT_ENTRY, NEXT_GEN, 1, 1, pdp);
    checks++;
    if (pdp != late_pdp)
      fail($sformatf("slot 1 took pdp %0d, not the freed pdp %0d", pdp, late_pdp));
  endtask

  initial begin
    int expected_meas;
    int table_cells[$];
    rst_n = 1'b0;
    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "no +vectors");
    cancel_case = $test$plusargs("cancel_after_capture");
    reseed_case = $test$plusargs("reseed_after_capture");
    late_clear_case = $test$plusargs("pdp_late_clear");
    load(vectors);
    if (late_clear_case) begin
      expected[NEXT_ENTRY*64]   = expected[0];
      expected[BUSY_ENTRY*64]   = expected[0];
      expected[BUSY_ENTRY*64+1] = expected[1];
      expected[NEXT_ENTRY*64+1] = expected[1];
      expected.delete(0);
      expected.delete(1);
    end
    if (reseed_case) foreach (expected[slot]) if (slot > snap_slot_model) expected[slot].stale = 1;
    // no slot from the drop on is measured, and the slot before it only if it finishes first
    drop_mid_cir = $test$plusargs("drop_mid_cir");
    if ($value$plusargs("drop_slot=%d", drop_slot)) begin
      foreach (expected[slot]) if (slot >= drop_slot) expected[slot].stale = 1;
      if (drop_mid_cir && expected.exists(drop_slot - 1)) expected[drop_slot-1].optional = 1;
    end
    post_beat = '0;
    drop = '0;
    start_job = '0;
    cell_cfg = '0;
    carrier_index = '0;
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      firstpath_cfg[carrier] = {8'(thresholds[1]), 8'(thresholds[0])};
      noise_cfg[carrier] = 8'(thresholds[2]);
    end
    cell_cfg[CELL].state = CELL_PENDING;
    cell_cfg[CELL].gen = gen;
    cell_cfg[CELL].cell_id = CELL_ID_W'(cell_id);
    cell_cfg[CELL].dl_subframe_mask = '1;
    if (late_clear_case) begin
      cell_cfg[NEXT_ENTRY] = cell_cfg[CELL];
      cell_cfg[NEXT_ENTRY].gen = NEXT_GEN;
      cell_cfg[BUSY_ENTRY] = cell_cfg[CELL];
      cell_cfg[BUSY_ENTRY].gen = BUSY_GEN;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    job_ready = 1'b1;

    // pilot tables, written and read back
    table_cells.push_back(CELL);
    if (late_clear_case) table_cells = {table_cells, NEXT_ENTRY, BUSY_ENTRY};
    foreach (table_cells[number]) begin
      foreach (pilot_words[index]) begin
        @(negedge clk);
        pilot_wr   = 1'b1;
        pilot_cell = 4'(table_cells[number]);
        pilot_addr = 10'(index);
        pilot_data = pilot_words[index];
      end
    end
    @(negedge clk);
    pilot_wr = 1'b0;
    for (int index = 0; index < 1000; index += 97) begin
      pilot_rd   = 1'b1;
      pilot_addr = 10'(index);
      @(negedge clk);
      pilot_rd = 1'b0;
      @(negedge clk);
      checks++;
      if (!pilot_rd_valid || pilot_rd_data != pilot_words[index]) fail("pilot table read back");
    end
    cell_cfg[CELL].state = CELL_TRACK;
    if (late_clear_case) begin
      cell_cfg[NEXT_ENTRY].state = CELL_TRACK;
      cell_cfg[BUSY_ENTRY].state = CELL_TRACK;
    end
    if (snapshot_case) begin
      @(negedge clk);
      snap_request = 1'b1;
      snap_cell = 4'(CELL);
      @(negedge clk);
      snap_request = 1'b0;
    end

    if (late_clear_case) late_clear_run();
    else
      foreach (steps[index]) begin
        case (steps[index].kind)
          STEP_HARD_RESET: pending_reset = 1;
          STEP_SOFT_RESET: pending_reset = 2;
          STEP_RESEED: drop_and_seed();
          default: begin
            fwd_job_t item;
            int grid;
            int pdp;
            item = jobs[steps[index].job];
            grid = -1;
            pdp = -1;
            carrier_index[0] = INDEX_W'(item.start_index + bw_fft_points(hoh_bw_e'(bw_code)) + 40);
            if (item.dropped) begin
              // a late report of the old generation comes once the new symbol is stored
              if (item.stale) repeat (LATE_DROP_DELAY) @(negedge clk);
              @(negedge clk);
              drop_valid = 1'b1;
              drop.job_type = JOB_TRACK;
              drop.carrier = '0;
              drop.antenna = item.antenna[0];
              drop.entry = ENTRY_W'(ENTRY);
              drop.gen = item.stale ? gen - 1'b1 : gen;
              drop.slot = SLOT_W'(item.slot);
              drop.symbol = SYMBOL_W'(item.symbol);
              @(negedge clk);
              drop_valid = 1'b0;
            end else begin
              if (item.symbol != 0) reserve(item, ENTRY, item.stale ? gen - 1'b1 : gen, grid, pdp);
              if (item.slot == drop_slot) begin
                // the earlier slot is finished first, so that only the pilot path holds the cell,
                // unless the drop is to meet the earlier slot's cir work
                if (!drop_mid_cir) wait_released();
                fork
                  drop_with_table_traffic();
                join_none
              end
              drive_forward(item, ENTRY, item.stale ? gen - 1'b1 : gen, grid, pdp);
            end
          end
        endcase
        if (drop_slot >= 0 && steps[index].kind == STEP_JOB && jobs[steps[index].job].slot == drop_slot)
          break;
      end
    wait_idle();

    expected_meas = 0;
    foreach (expected[slot]) begin
      if (!expected[slot].stale && !expected[slot].disturbed && !expected[slot].optional)
        expected_meas++;
      if (expected[slot].optional && meas_seen.exists(slot)) expected_meas++;
      if (expected[slot].disturbed && meas_seen.exists(slot)) expected_meas++;
    end
    checks++;
    if (meas_count != expected_meas) begin
      fail($sformatf("%0d measurements, expected %0d", meas_count, expected_meas));
    end
    if (drop_slot >= 0) begin
      checks++;
      if (!drop_done || drop_reads != DROP_WORDS)
        fail($sformatf("%0d of %0d table reads after the drop", drop_reads, DROP_WORDS));
    end
    if (late_clear_case) begin
      checks++;
      $display("chanest: first cir of the next owner at cycle %0d, late release at cycle %0d",
               late_first_cir, ignored_release_cycle);
      if (late_first_cir < 0 || ignored_release_cycle < 0 || ignored_release_cycle < late_first_cir)
        fail("the discarded slot was released before the next owner's first cir");
    end
    foreach (grid_busy[index])
    if (grid_busy[index]) fail($sformatf("grid %0d never released", index));
    foreach (pdp_busy[index]) if (pdp_busy[index]) fail($sformatf("pdp %0d never released", index));
    // mean noise against the planted noise, 1 dB
    if (planted_known) begin
      int mean;
      checks++;
      mean = planted_count == 0 ? -32768 : int'(planted_sum / planted_count);
      $display("chanest: mean noise of %0d slots %0d/256 dB from the planted noise", planted_count,
               mean - planted_noise);
      if (planted_count == 0 || mean > planted_noise + 256 || mean < planted_noise - 256)
        fail($sformatf("mean noise %0d/256 dB, planted %0d/256 dB", mean, planted_noise));
    end
    if (snapshot_case && cancel_case) begin
      checks++;
      if (captures != 1) fail($sformatf("%0d snapshot captures before the cancel", captures));
      if (words_after_cancel != 0)
        fail($sformatf("%0d snapshot words offered after the cancel", words_after_cancel));
      if (estimator_cancels != 0) fail("estimator reported its own cancel");
    end else if (snapshot_case) begin
      check_snapshot();
    end
    // grid turnaround and measurement budgets of the architecture manual
    checks++;
    if (grid_latency_worst > 64)
      fail($sformatf("cir jobs %0d cycles after the last beat", grid_latency_worst));
    if (meas_latency_worst > 1024)
      fail($sformatf("measurement %0d cycles after the last cir beat", meas_latency_worst));
    $display("chanest: %0d measurements, %0d cir jobs, %0d grid and %0d pdp releases, %0d ignored",
             meas_count, cir_started, grid_releases, pdp_releases, ignored_releases);
    $display("chanest: %0d pdp words read, worst %0.2f word units from the sum of their cirs",
             pdp_checks, pdp_error_worst);
    $display(
        "chanest: worst against the model: timing %0d/256, power %0d/256 dB, noise %0d/256 dB, spread %0d/256, angle %0d/65536",
        timing_worst, power_worst, noise_worst, spread_worst, angle_worst);
    if (noise_free != 0)
      $display("chanest: worst first path against the planted delay %0d/4096 sample", bias_worst);
    $display(
        "chanest: worst latency, last symbol-4 beat to its cir jobs %0d cycles, last cir beat to the measurement %0d cycles",
        grid_latency_worst, meas_latency_worst);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "%0d errors in %0d checks", errors, checks);
    end
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
