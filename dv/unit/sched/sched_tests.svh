// window starts and capture limits, computed from the frame start alone
longint window_frame[NUM_CELLS];
// a timing command moves the frame by window_shift from slot window_shift_slot on
int window_shift_slot[NUM_CELLS] = '{default: 99};
longint window_shift[NUM_CELLS];
logic [FRAC_W-1:0] window_frac[NUM_CELLS];
logic [FRAC_W-1:0] window_frac_new[NUM_CELLS];
bit window_check[NUM_CELLS];
int window_errors;
int data_starts;
int track_starts;

function automatic longint expected_start(int cell_index, hoh_job_t job);
  longint symbol_start;
  if (job.extended_cp) symbol_start = 512 + longint'(job.symbol) * 2560;
  else symbol_start = 160 + longint'(job.symbol) * 2192;
  if (int'(job.slot) >= window_shift_slot[cell_index]) symbol_start += window_shift[cell_index];
  return window_frame[cell_index] + longint'(job.slot) * 15360 + symbol_start - 16;
endfunction

always @(posedge clk) begin
  if (rst_n && reader_start && reader_job.job_type inside {JOB_TRACK, JOB_DATA}) begin
    int cell_index;
    longint limit;
    int signed slack;
    int frac;
    longint ramp;
    cell_index = reader_job.carrier * NUM_ENTRIES + reader_job.entry;
    if (reader_job.job_type == JOB_DATA) data_starts++;
    else track_starts++;
    if (window_check[cell_index]) begin
      if (unwrap(reader_job.carrier, reader_job.start_index) != expected_start(cell_index, reader_job)) begin
        $error("window: slot %0d symbol %0d starts at %0d, expected %0d", reader_job.slot,
               reader_job.symbol, reader_job.start_index, expected_start(cell_index, reader_job));
        window_errors++;
      end
      // ramp per subcarrier (backoff + fraction) / N turn at 20 MHz, in 2^-32 turn
      frac = int'(reader_job.slot) >= window_shift_slot[cell_index] ?
          window_frac_new[cell_index] : window_frac[cell_index];
      ramp = longint'((16.0 + real'(frac) / 256.0) * 4294967296.0 / 2048.0);
      if (longint'(reader_job.ramp_step) != ramp) begin
        $error("window: slot %0d symbol %0d ramp %0d, expected %0d", reader_job.slot,
               reader_job.symbol, reader_job.ramp_step, ramp);
        window_errors++;
      end
      // the capture limit, 16 cycles before the tick that overwrites the first sample
      limit = first_write_cycle[reader_job.carrier] +
            (unwrap(reader_job.carrier, reader_job.start_index) + CAPTURE_DEPTH - CAPTURE_GUARD -
             first_write_index[reader_job.carrier]) * cycles_per_sample[reader_job.carrier] - 16;
      slack = int'(32'(limit) - reader_job.deadline);
      if (slack < 0 || slack > 72) begin
        $error("window: deadline %0d, capture limit %0d", reader_job.deadline, limit);
        window_errors++;
      end
    end
  end
end

// window of a slot-0 symbol at 20 MHz, normal prefix, relative to the frame start
function automatic longint window_last_offset(int symbol, int backoff);
  return 160 + symbol * 2192 - backoff + 2047;
endfunction

// load a 20 MHz cell so that the given symbol of its slot 0 completes after lead samples
task automatic track_cell(int carrier, int entry, int symbol, longint lead, bit serving,
                          logic [9:0] mask, longint slot_shift);
  longint frame_start;
  frame_start = longint'(carrier_index[carrier]) + lead -
      window_last_offset(symbol, int'(carrier_backoff[carrier])) + slot_shift;
  set_cell(carrier, entry, CELL_PENDING, serving, 1'b0, mask);
  load_cell(carrier, entry, frame_start, '0, '0);
endtask

task automatic enable_cell(int carrier, int entry);
  cell_cfg[cell_number(carrier, entry)].state = CELL_TRACK;
endtask

// random sources for the reference scheduler
int job_id;
bit traffic_on;

function automatic int next_id();
  job_id = (job_id + 1) % 16384;
  return job_id;
endfunction

function automatic hoh_job_t id_job(hoh_job_type_e job_type, int carrier, longint start_index,
                                    hoh_fft_size_e size, longint deadline);
  int id;
  id = next_id();
  return make_job(
      job_type, carrier, (id >> 12) & 1, (id >> 9) & 7, id & 511, start_index, size, deadline
  );
endfunction

task automatic chest_source();
  while (traffic_on) begin
    hoh_job_t job;
    wait_cycles($urandom_range(200, 1400));
    if (!traffic_on) break;
    job = id_job(JOB_CIR, $urandom_range(0, 1), job_id, FFT_512, now + $urandom_range(300, 20000));
    chest_pushes.push_back(job);
    while (chest_pushes.size() > 0 && rst_n) @(posedge clk);
  end
endtask

task automatic pssgen_source();
  while (traffic_on) begin
    hoh_job_t job;
    wait_cycles($urandom_range(100, 1000));
    if (!traffic_on) break;
    job = id_job(JOB_REPLICA, 0, job_id, FFT_128, now + $urandom_range(150, 6000));
    @(posedge clk);
    pssgen_valid <= 1'b1;
    pssgen_job   <= job;
    @(posedge clk);
    while (!pssgen_ready && rst_n) @(posedge clk);
    pssgen_valid <= 1'b0;
  end
endtask

task automatic ctrl_source();
  while (traffic_on) begin
    hoh_job_t job;
    int pick;
    wait_cycles($urandom_range(200, 1600));
    if (!traffic_on) break;
    pick = $urandom_range(0, 9);
    if (pick == 0) begin
      job = id_job(
          JOB_SSS,
          0,
          longint'(carrier_index[0]) - 2048 - $urandom_range(
              0, 500
          ),
          FFT_2048,
          now + $urandom_range(
              3000, 30000)
      );
    end else if (pick < 4) begin
      job = id_job(
          JOB_CP,
          1,
          longint'(carrier_index[1]) - 320 - $urandom_range(
              0, 300
          ),
          FFT_128,
          now + $urandom_range(
              1000, 30000)
      );
    end else begin
      job = id_job(
          pick < 7 ? JOB_SSS : JOB_PSS,
          1,
          longint'(carrier_index[1]) - 128 - $urandom_range(
              0, 300
          ),
          FFT_128,
          now + $urandom_range(
              500, 30000)
      );
    end
    @(posedge clk);
    ctrl_valid <= 1'b1;
    ctrl_job   <= job;
    @(posedge clk);
    while (!ctrl_ready && rst_n) @(posedge clk);
    ctrl_valid <= 1'b0;
  end
endtask

task automatic readiness_source();
  while (traffic_on) begin
    wait_cycles($urandom_range(200, 3000));
    if ($urandom_range(0, 2) == 0) begin
      // every executor away for a while, so that many jobs compete when they return
      cp_exec_ready <= 1'b0;
      chest_exec_ready <= 1'b0;
      pssgen_exec_ready <= 1'b0;
      wait_cycles($urandom_range(1500, 4000));
    end
    cp_exec_ready <= $urandom_range(0, 3) != 0;
    chest_exec_ready <= $urandom_range(0, 5) != 0;
    pssgen_exec_ready <= $urandom_range(0, 5) != 0;
  end
  cp_exec_ready <= 1'b1;
  chest_exec_ready <= 1'b1;
  pssgen_exec_ready <= 1'b1;
endtask

task automatic random_traffic(longint cycles);
  traffic_on = 1'b1;
  fork
    chest_source();
    pssgen_source();
    ctrl_source();
    readiness_source();
    begin
      wait_cycles(cycles);
      traffic_on = 1'b0;
    end
  join
endtask

task automatic test_edf_random();
  ref_on = 1'b1;
  random_traffic(120_000);
  wait_idle(200_000);
  if (ref_sched.starts < 200) begin
    $error("edf: only %0d starts", ref_sched.starts);
    errors++;
  end
  if (ref_sched.jobs.size() != 0) begin
    $error("edf: %0d jobs never started or dropped", ref_sched.jobs.size());
    errors++;
  end
  if (drops_seen != int'(drop_total) || irq_seen != drops_seen) begin
    $error("edf: %0d drops seen, counter %0d, %0d interrupts", drops_seen, drop_total, irq_seen);
    errors++;
  end
endtask

task automatic test_drop_deadline();
  hoh_job_t job;
  ref_on = 1'b1;
  cp_exec_ready = 1'b0;
  pssgen_exec_ready = 1'b0;
  for (int count = 0; count < 6; count++) begin
    job = id_job(JOB_CP, 1, longint'(carrier_index[1]) - 400, FFT_128, now + 100 * count + 80);
    push_ctrl(job);
  end
  for (int count = 0; count < 3; count++) begin
    job = id_job(JOB_REPLICA, 0, job_id, FFT_128, now + 37 * count + 20);
    push_pssgen(job);
  end
  job = id_job(JOB_REPLICA, 0, job_id, FFT_128, now + 5000);
  push_pssgen(job);
  wait_cycles(1500);
  pssgen_exec_ready = 1'b1;
  cp_exec_ready = 1'b1;
  wait_idle(20_000);
  if (drops_seen != 9 || irq_seen != 9 || drop_total != 9 || replica_starts != 1) begin
    $error("drop: %0d drops, %0d interrupts, counter %0d, %0d replica starts", drops_seen,
           irq_seen, drop_total, replica_starts);
    errors++;
  end
endtask

task automatic test_dr3();
  longint first;
  chest_model_on = 1'b1;
  expect_no_drops = 1'b1;
  carrier_bw[1] = BW_20M;
  carrier_backoff[1] = SPAN_W'(16);
  cycles_per_sample[1] = 11;
  wait_cycles(40);
  first = longint'(carrier_index[0]) + 400;
  // every other cell is one slot further on, so pdp owners differ in slot number
  for (int entry = NUM_ENTRIES - 1; entry >= 0; entry--) begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      longint shift;
      longint frame;
      shift = ((entry + carrier) % 2) ? -15360 : 0;
      set_cell(carrier, entry, CELL_PENDING, 1'b0, 1'b0, 10'h3ff);
      frame = longint'(carrier_index[0]) + 1200 - window_last_offset(0, 16) + shift;
      load_cell(carrier, entry, frame, '0, '0);
      window_frame[cell_number(carrier, entry)] = frame;
      window_check[cell_number(carrier, entry)] = 1'b1;
    end
  end
  wait_cycles(600);
  for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) enable_cell(carrier, entry);
  end
  wait_index(0, longint'(carrier_index[0]) + 10959);
  wait_cycles(300);
  for (int number = 0; number < NUM_CELLS; number++) cell_cfg[number].state = CELL_PENDING;
  fft_busy_cycles = 0;
  first = now;
  wait_idle(300_000);
  $display("dr3: fft input busy %0d of %0d cycles after the last window", fft_busy_cycles,
           now - first);
  if (forward_starts != 64 || grid_job_starts != 32 || cir_starts != 64) begin
    $error("dr3: %0d forward, %0d grid, %0d cir starts", forward_starts, grid_job_starts,
           cir_starts);
    errors++;
  end
  if (grid_busy != '0 || pdp_busy != '0) begin
    $error("dr3: grids %b, pdp buffers %b still held", grid_busy, pdp_busy);
    errors++;
  end
endtask

task automatic test_sr3();
  int accepted;
  hoh_job_t job;
  expect_no_drops = 1'b1;
  cp_exec_ready = 1'b0;
  pssgen_exec_ready = 1'b0;
  chest_exec_ready = 1'b0;
  track_cell(0, 0, 4, 1500, 1'b0, 10'h001, 0);
  // confirm work is pushed while the queue reports room, as the cell control does
  accepted = 0;
  wait_cycles(4);
  while (confirm_room != 0) begin
    job = id_job(JOB_CP, 1, longint'(carrier_index[1]) - 400, FFT_128, now + 1_500_000);
    push_ctrl(job);
    accepted++;
    wait_cycles(6);
  end
  wait_cycles(10);
  if (queue_depth != 32 || accepted != 32) begin
    $error("sr3: %0d confirm jobs queued after %0d pushes", queue_depth, accepted);
    errors++;
  end
  enable_cell(0, 0);
  while (grid_busy != 8'h0f) @(posedge clk);
  // other work fills what is left, less the places kept for the reserved grids
  for (int count = 0; count < 28; count++) begin
    push_pssgen(id_job(JOB_REPLICA, 0, job_id, FFT_128, now + 1_500_000));
  end
  @(posedge clk);
  pssgen_valid <= 1'b1;
  pssgen_job   <= id_job(JOB_REPLICA, 0, job_id, FFT_128, now + 1_500_000);
  repeat (200) begin
    @(posedge clk);
    if (pssgen_ready) begin
      $error("sr3: a job took a place kept for a cir job");
      errors++;
    end
  end
  if (queue_depth != 60) begin
    $error("sr3: %0d queued after 28 replica jobs", queue_depth);
    errors++;
  end
  chest_model_on = 1'b1;
  while (results.size() > 0) @(posedge clk);
  wait_cycles(100);
  if (queue_depth != 64 || chest_pushes.size() != 0) begin
    $error("sr3: %0d queued with %0d cir jobs waiting", queue_depth, chest_pushes.size());
    errors++;
  end
  cell_cfg[0].state = CELL_PENDING;
  cp_exec_ready = 1'b1;
  pssgen_exec_ready = 1'b1;
  chest_exec_ready = 1'b1;
  while (!pssgen_ready) @(posedge clk);
  pssgen_valid <= 1'b0;
  wait_idle(400_000);
  if (cir_starts != 4 || grid_busy != '0 || pdp_busy != '0) begin
    $error("sr3: %0d cir starts, grids %b, pdp %b", cir_starts, grid_busy, pdp_busy);
    errors++;
  end
endtask

task automatic test_sr1();
  longint frame_start;
  chest_model_on  = 1'b1;
  expect_no_drops = 1'b1;
  track_cell(0, 2, 4, 800, 1'b0, 10'h001, 0);
  frame_start = longint'(carrier_index[0]) + 800 - window_last_offset(4, 16);
  mark_invalid(0, frame_start + 160 + 4 * 2192 + 700);
  wait_cycles(600);
  enable_cell(0, 2);
  wait_index(0, frame_start + window_last_offset(4, 16) + 1);
  wait_cycles(300);
  cell_cfg[2].state = CELL_PENDING;
  wait_idle(200_000);
  if (grid_job_starts != 2 || cir_starts != 2 || grid_busy != '0 || pdp_busy != '0) begin
    $error("sr1: %0d grid jobs, %0d cir starts, grids %b, pdp %b", grid_job_starts, cir_starts,
           grid_busy, pdp_busy);
    errors++;
  end
endtask

task automatic test_sr2();
  hoh_owner_t stale_owner;
  longint frame_a;
  carrier_bw[1] = BW_20M;
  carrier_backoff[1] = SPAN_W'(16);
  cycles_per_sample[1] = 11;
  wait_cycles(40);
  track_cell(0, 5, 4, 600, 1'b0, 10'h001, 0);
  frame_a = longint'(carrier_index[0]) + 600 - window_last_offset(4, 16);
  track_cell(1, 5, 4, 1400, 1'b0, 10'h001, 0);
  wait_cycles(600);
  enable_cell(0, 5);
  enable_cell(1, 5);
  while (grid_busy[1:0] != 2'b11) @(posedge clk);
  stale_owner = '0;
  stale_owner.carrier = 1'b0;
  stale_owner.entry = 3'd5;
  stale_owner.gen = cell_cfg[5].gen;
  stale_owner.slot = '0;
  stale_owner.antenna = 1'b0;
  wait_cycles(50);
  // soft reset of carrier 0 while its grids are held
  @(posedge clk);
  soft_reset <= 2'b01;
  @(posedge clk);
  soft_reset <= 2'b00;
  for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
    cell_cfg[entry].gen   = cell_cfg[entry].gen + 1'b1;
    cell_cfg[entry].state = CELL_FREE;
  end
  wait_cycles(3);
  if (grid_busy[3:0] != '0 || pdp_busy != '0) begin
    $error("sr2: soft reset left grids %b, pdp %b", grid_busy, pdp_busy);
    errors++;
  end
  while (grid_busy[1:0] != 2'b11) @(posedge clk);
  // late release by the reset carrier's owner
  grid_releases.push_back('{GRID_W'(0), stale_owner});
  wait_cycles(5);
  if (grid_busy[0] != 1'b1) begin
    $error("sr2: a late release freed a grid of the other carrier");
    errors++;
  end
  chest_model_on = 1'b1;
  wait_index(1, frame_a + 800 + window_last_offset(4, 16) + 1);
  wait_cycles(300);
  cell_cfg[NUM_ENTRIES+5].state = CELL_PENDING;
  wait_idle(200_000);
  if (cir_starts != 4 || grid_busy != '0 || pdp_busy != '0) begin
    $error("sr2: %0d cir starts, grids %b, pdp %b", cir_starts, grid_busy, pdp_busy);
    errors++;
  end
endtask

task automatic test_invalid();
  hoh_job_t job;
  longint   start;
  expect_no_drops = 1'b1;
  // linear order with one bad sample
  start = longint'(carrier_index[1]) - 128 - 50;
  mark_invalid(2, start + 37);
  job = id_job(JOB_SSS, 1, start, FFT_128, now + 50_000);
  job.antenna = 1'b0;
  push_ctrl(job);
  // clean window
  job = id_job(JOB_PSS, 1, start - 10, FFT_128, now + 50_000);
  job.antenna = 1'b1;
  push_ctrl(job);
  // cp pairs, bad late sample
  start = longint'(carrier_index[1]) - 320 - 20;
  mark_invalid(3, start + 128 + 60);
  job = id_job(JOB_CP, 1, start, FFT_128, now + 50_000);
  job.antenna = 1'b1;
  push_ctrl(job);
  wait_idle(100_000);
  // stride-3 order at 15 MHz
  carrier_bw[1] = BW_15M;
  cycles_per_sample[1] = 15;
  wait_cycles(4000);
  start = longint'(carrier_index[1]) - 1536 - 40;
  for (int index = 0; index < 1536; index++) begin
    mem[2][(start+index)%CAPTURE_DEPTH] = capture_word(2, start + index);
  end
  mark_invalid(2, start + 1000);
  job = id_job(JOB_SSS, 1, start, FFT_1536, now + 50_000);
  job.antenna = 1'b0;
  push_ctrl(job);
  wait_idle(100_000);
  if (start_count[JOB_SSS] != 2 || start_count[JOB_PSS] != 1 || start_count[JOB_CP] != 1) begin
    $error("invalid: starts %0d sss, %0d pss, %0d cp", start_count[JOB_SSS], start_count[JOB_PSS],
           start_count[JOB_CP]);
    errors++;
  end
endtask

task automatic test_gen_discard();
  hoh_job_t job;
  hoh_loop_cmd_t cmd;
  longint frame_start;
  int waited;
  expect_no_drops = 1'b1;
  cp_exec_ready   = 1'b0;
  for (int count = 0; count < 5; count++) begin
    job =
        make_job(JOB_CP, 1, 0, 3, count, longint'(carrier_index[1]) - 400, FFT_128, now + 100_000);
    push_ctrl(job);
  end
  wait_cycles(20);
  if (queue_depth != 5) begin
    $error("gen: %0d queued", queue_depth);
    errors++;
  end
  cell_cfg[NUM_ENTRIES+3].gen = cell_cfg[NUM_ENTRIES+3].gen + 1'b1;
  wait_cycles(20);
  cp_exec_ready = 1'b1;
  wait_cycles(20);
  if (queue_depth != 0 || cp_starts != 0) begin
    $error("gen: stale jobs left %0d queued, %0d started", queue_depth, cp_starts);
    errors++;
  end
  // cir jobs that go stale while holding grids
  chest_model_on   = 1'b1;
  chest_exec_ready = 1'b0;
  track_cell(0, 1, 4, 500, 1'b0, 10'h001, 0);
  frame_start = longint'(carrier_index[0]) + 500 - window_last_offset(4, 16);
  wait_cycles(600);
  enable_cell(0, 1);
  while (queue_depth < 4 || chest_pushes.size() != 0) @(posedge clk);
  wait_cycles(10);
  if (grid_busy != 8'h0f || pdp_busy == '0) begin
    $error("gen: grids %b, pdp %b before the entry is freed", grid_busy, pdp_busy);
    errors++;
  end
  cell_cfg[1].gen   = cell_cfg[1].gen + 1'b1;
  cell_cfg[1].state = CELL_FREE;
  wait_cycles(30);
  if (grid_busy != '0 || pdp_busy != '0 || queue_depth != 0) begin
    $error("gen: stale cir jobs left grids %b, pdp %b, %0d queued", grid_busy, pdp_busy,
           queue_depth);
    errors++;
  end
  chest_exec_ready = 1'b1;
  // a stale loop command is taken and ignored
  cmd = '0;
  cmd.carrier = 1'b0;
  cmd.entry = 3'd1;
  cmd.gen = cell_cfg[1].gen - 1'b1;
  cmd.set_freq = 1'b1;
  cmd.freq_word = 32'h1234_5678;
  @(posedge clk);
  loop_valid <= 1'b1;
  loop_cmd   <= cmd;
  waited = 0;
  @(posedge clk);
  while (!loop_ready && waited < 10) begin
    @(posedge clk);
    waited++;
  end
  loop_valid <= 1'b0;
  if (waited >= 10) begin
    $error("gen: stale loop command not taken");
    errors++;
  end
  wait_idle(100_000);
  if (cir_starts != 0) begin
    $error("gen: %0d stale cir jobs started", cir_starts);
    errors++;
  end
endtask

task automatic test_reset_mid_traffic();
  hoh_job_t job;
  int replicas_before;
  int queued_before;
  ref_on = 1'b1;
  random_traffic(15_000);
  for (int count = 0; count < 4; count++) begin
    push_pssgen(id_job(JOB_REPLICA, 0, job_id, FFT_128, now + 50_000));
  end
  wait_cycles(12);
  // reset with work queued and running, and a request held on every source port
  queued_before = int'(queue_depth);
  job = make_job(JOB_REPLICA, 0, 0, 7, 511, 12345, FFT_128, 0);
  job.deadline = 32'd3000;
  @(posedge clk);
  rst_n <= 1'b0;
  pssgen_valid <= 1'b1;
  pssgen_job <= job;
  repeat (6) begin
    @(posedge clk);
    if (pssgen_ready || chest_ready || ctrl_ready || loop_ready) begin
      $error("reset: a port accepted a transfer in reset");
      errors++;
    end
  end
  ref_sched.reset();
  replicas_before = replica_starts;
  rst_n <= 1'b1;
  @(posedge clk);
  if (!pssgen_ready) begin
    $error("reset: job in the first cycle after reset not taken");
    errors++;
  end
  pssgen_valid <= 1'b0;
  wait_idle(100_000);
  if (replica_starts != replicas_before + 1 || queued_before == 0) begin
    $error("reset: %0d replica starts after reset, %0d queued before it",
           replica_starts - replicas_before, queued_before);
    errors++;
  end
endtask

task automatic test_loop_cmd();
  hoh_loop_cmd_t cmd;
  hoh_job_t job;
  hoh_rot_params_t want;
  longint effective;
  longint start;
  int waited;
  logic [63:0] product;
  expect_no_drops = 1'b1;
  rotation_check = 1'b1;
  carrier_bw[1] = BW_20M;
  cycles_per_sample[1] = 11;
  wait_cycles(40);
  set_cell(1, 2, CELL_PENDING, 1'b0, 1'b0, 10'h001);
  // initial load sets both sets
  cmd = '0;
  cmd.carrier = 1'b1;
  cmd.entry = 3'd2;
  cmd.gen = cell_cfg[NUM_ENTRIES+2].gen;
  cmd.set_freq = 1'b1;
  cmd.freq_word = 32'h0123_4567;
  cmd.phase_offset = 32'h89ab_cdef;
  send_loop(cmd);
  cell_params[NUM_ENTRIES+2] = '{
      cmd.freq_word,
      cmd.phase_offset,
      cmd.freq_word,
      cmd.phase_offset,
      48'd0,
      cmd.param_set,
      cmd.param_set
  };
  // a queued window of the cell holds the next command back
  cp_exec_ready = 1'b0;
  start = longint'(carrier_index[1]) - 5120 - 10;
  job = make_job(JOB_CP, 1, 0, 2, 1, start, FFT_2048, now + 40_000);
  push_ctrl(job);
  effective = longint'(carrier_index[1]) - 1000;
  cmd.freq_word = 32'hfedc_ba98;
  cmd.phase_offset = 32'h5555_5555;
  cmd.effective_index = INDEX_W'(effective);
  @(posedge clk);
  loop_valid <= 1'b1;
  loop_cmd   <= cmd;
  waited = 0;
  @(posedge clk);
  while (!loop_ready && waited < 300) begin
    @(posedge clk);
    waited++;
  end
  if (waited < 300) begin
    $error("loop: command taken while a window of the cell was queued");
    errors++;
  end
  cp_exec_ready = 1'b1;
  while (!loop_ready) @(posedge clk);
  loop_valid <= 1'b0;
  // continuity at m, computed here
  want.freq_old = 32'h0123_4567;
  want.offset_old = 32'h89ab_cdef;
  want.freq_new = 32'hfedc_ba98;
  product = 64'(want.freq_old - want.freq_new) * 64'(effective[31:0]);
  want.offset_new = want.offset_old + product[31:0];
  want.effective_index = INDEX_W'(effective);
  cell_params[NUM_ENTRIES+2] = want;
  wait_idle(100_000);
  // a window across m, checked sample by sample against the sets
  job = make_job(JOB_SSS, 1, 0, 2, 2, effective - 700, FFT_2048, now + 40_000);
  push_ctrl(job);
  while (!reader_start) @(posedge clk);
  if (reader_params != want) begin
    $error("loop: reader got %h, expected %h", reader_params, want);
    errors++;
  end
  if (rotator_phase(want, effective - 1) + want.freq_old != rotator_phase(want, effective)) begin
    $error("loop: phase not continuous at m");
    errors++;
  end
  wait_idle(100_000);
  if (start_count[JOB_SSS] != 1 || start_count[JOB_CP] != 1) begin
    $error("loop: %0d sss and %0d cp starts", start_count[JOB_SSS], start_count[JOB_CP]);
    errors++;
  end
endtask

task automatic test_serving_extended();
  longint frame_serving;
  longint frame_extended;
  chest_model_on = 1'b1;
  expect_no_drops = 1'b1;
  carrier_bw[1] = BW_20M;
  carrier_backoff[1] = SPAN_W'(16);
  cycles_per_sample[1] = 11;
  wait_cycles(40);
  // serving cell, normal prefix, every symbol of subframe 0
  frame_serving = longint'(carrier_index[0]) + 1500 - window_last_offset(0, 16);
  set_cell(0, 0, CELL_PENDING, 1'b1, 1'b0, 10'h001);
  load_cell(0, 0, frame_serving, '0, '0);
  window_frame[0] = frame_serving;
  window_check[0] = 1'b1;
  // tracked cell, extended prefix, reference symbols 0 and 3
  frame_extended  = longint'(carrier_index[1]) + 1500 - (512 - 16 + 2047);
  set_cell(1, 0, CELL_PENDING, 1'b0, 1'b1, 10'h001);
  load_cell(1, 0, frame_extended, '0, '0);
  window_frame[NUM_ENTRIES] = frame_extended;
  window_check[NUM_ENTRIES] = 1'b1;
  wait_cycles(600);
  enable_cell(0, 0);
  enable_cell(1, 0);
  // the last windows of slot 0
  wait_index(0, frame_serving + window_last_offset(6, 16) + 1);
  wait_index(1, frame_extended + 512 + 5 * 2560 - 16 + 2047 + 1);
  wait_cycles(300);
  cell_cfg[0].state = CELL_PENDING;
  cell_cfg[NUM_ENTRIES].state = CELL_PENDING;
  wait_idle(300_000);
  errors += window_errors;
  if (data_starts != 14 || track_starts != 4 || grid_job_starts != 4 || cir_starts != 8) begin
    $error("serving: %0d data, %0d track, %0d grid, %0d cir starts", data_starts, track_starts,
           grid_job_starts, cir_starts);
    errors++;
  end
  if (grid_busy != '0 || pdp_busy != '0) begin
    $error("serving: grids %b, pdp %b still held", grid_busy, pdp_busy);
    errors++;
  end
endtask

// a timing command takes effect at the first window at or after its index
task automatic test_timing_cmd();
  longint frame;
  hoh_loop_cmd_t cmd;
  int number;
  chest_model_on = 1'b1;
  expect_no_drops = 1'b1;
  number = cell_number(0, 3);
  frame = longint'(carrier_index[0]) + 1500 - window_last_offset(0, 16);
  set_cell(0, 3, CELL_PENDING, 1'b1, 1'b0, 10'h003);
  load_cell(0, 3, frame, '0, '0);
  window_frame[number] = frame;
  window_check[number] = 1'b1;
  wait_cycles(600);
  enable_cell(0, 3);
  while (!(reader_start && reader_job.symbol == 2)) @(posedge clk);
  cmd = '0;
  cmd.carrier = 1'b0;
  cmd.entry = 3'd3;
  cmd.gen = cell_cfg[number].gen;
  cmd.set_timing = 1'b1;
  cmd.frame_start = INDEX_W'(frame + 7);
  cmd.frame_frac = 8'h40;
  cmd.effective_index = INDEX_W'(frame + 15360);
  window_shift_slot[number] = 1;
  window_shift[number] = 7;
  window_frac_new[number] = 8'h40;
  send_loop(cmd);
  wait_index(0, frame + 7 + 15360 + window_last_offset(2, 16) + 1);
  wait_cycles(300);
  cell_cfg[number].state = CELL_PENDING;
  wait_idle(300_000);
  errors += window_errors;
  if (data_starts != 20) begin
    $error("timing: %0d data jobs", data_starts);
    errors++;
  end
endtask

// Across a slot wrap the loop names the frame of its latest slot, so a command's frame start
// can lie one radio frame from the frame of the cursor it moves.
task automatic test_timing_frame_wrap();
  longint frame;
  hoh_loop_cmd_t cmd;
  int number;
  chest_model_on = 1'b1;
  expect_no_drops = 1'b1;
  number = cell_number(0, 2);

  // slot 18 of the loaded frame opens now, so the next frame starts two slots later
  frame = longint'(carrier_index[0]) + 20000 - window_last_offset(0, 16) - 307200;
  set_cell(0, 2, CELL_PENDING, 1'b1, 1'b0, 10'h001);
  load_cell(0, 2, frame, '0, '0);
  wait_cycles(6000);

  // from slot 19, the new set takes effect in slot 0 of the next frame
  cmd = '0;
  cmd.carrier = 1'b0;
  cmd.entry = 3'd2;
  cmd.gen = cell_cfg[number].gen;
  cmd.set_timing = 1'b1;
  cmd.frame_start = INDEX_W'(frame + 3);
  cmd.frame_frac = 8'h20;
  cmd.effective_index = INDEX_W'(frame + 307200);
  send_loop(cmd);
  window_frame[number] = frame + 307200 + 3;
  window_frac[number] = 8'h20;
  window_check[number] = 1'b1;
  enable_cell(0, 2);

  // from slot 0 of the next frame, which names that frame
  while (!(reader_start && reader_job.slot == 0 && reader_job.symbol == 2)) @(posedge clk);
  cmd.frame_start = INDEX_W'(frame + 307200 + 7);
  cmd.frame_frac = 8'h40;
  cmd.effective_index = INDEX_W'(frame + 307200 + 15360);
  window_shift_slot[number] = 1;
  window_shift[number] = 4;
  window_frac_new[number] = 8'h40;
  send_loop(cmd);
  wait_index(0, frame + 307200 + 7 + 15360 + window_last_offset(6, 16) + 1);
  wait_cycles(300);
  cell_cfg[number].state = CELL_PENDING;
  wait_idle(300_000);
  errors += window_errors;
  if (data_starts != 28) begin
    $error("frame wrap: %0d data jobs, 28 expected in slots 0 and 1", data_starts);
    errors++;
  end
endtask

// first window started, starts and drops of every cell
int first_slot[NUM_CELLS] = '{default: -1};
int first_symbol[NUM_CELLS];
int cell_starts[NUM_CELLS];
int cell_drops[NUM_CELLS];
always @(posedge clk) begin
  if (rst_n && reader_start && reader_job.job_type inside {JOB_TRACK, JOB_DATA}) begin
    int number;
    number = reader_job.carrier * NUM_ENTRIES + reader_job.entry;
    if (first_slot[number] < 0) begin
      first_slot[number] = reader_job.slot;
      first_symbol[number] = reader_job.symbol;
    end
    cell_starts[number]++;
  end
  if (rst_n && drop_valid) cell_drops[drop_report.carrier*NUM_ENTRIES+drop_report.entry]++;
end

// After a load, slots whose last reference window has completed are skipped without jobs or
// drops, except slot 19 of the loaded frame.
task automatic test_catch_up();
  longint index_a;
  longint index_b;
  longint frame_a;
  longint frame_b;
  int number_a;
  int number_b;
  chest_model_on = 1'b1;
  carrier_bw[1] = BW_20M;
  carrier_backoff[1] = SPAN_W'(16);
  cycles_per_sample[1] = 11;
  wait_cycles(40);
  number_a = cell_number(0, 4);
  number_b = cell_number(1, 5);

  // cell a: 3,000 samples into slot 5, whose symbol 4 window is still to come
  index_a = longint'(carrier_index[0]);
  frame_a = index_a - 5 * 15360 - 3000;
  set_cell(0, 4, CELL_TRACK, 1'b0, 1'b0, 10'h3ff);
  window_frame[number_a] = frame_a;
  window_check[number_a] = 1'b1;
  load_cell(0, 4, frame_a, '0, '0);

  // cell b: 11,500 samples into slot 19, past its symbol 4 window, with symbol 0 already too old
  index_b = longint'(carrier_index[1]);
  frame_b = index_b - 19 * 15360 - 11500;
  set_cell(1, 5, CELL_TRACK, 1'b0, 1'b0, 10'h3ff);
  window_frame[number_b] = frame_b;
  window_check[number_b] = 1'b1;
  load_cell(1, 5, frame_b, '0, '0);

  // skipping 19 slots takes 133 visits of 16 cycles
  wait_cycles(4000);
  cell_cfg[number_b].state = CELL_PENDING;
  wait_index(0, frame_a + 5 * 15360 + window_last_offset(4, 16) + 1);
  wait_cycles(300);
  cell_cfg[number_a].state = CELL_PENDING;
  wait_idle(300_000);
  errors += window_errors;
  if (first_slot[number_a] != 5 || first_symbol[number_a] != 0 || cell_starts[number_a] != 4 ||
      cell_drops[number_a] != 0) begin
    $error("catch-up: cell a started at slot %0d symbol %0d, %0d starts, %0d drops",
           first_slot[number_a], first_symbol[number_a], cell_starts[number_a],
           cell_drops[number_a]);
    errors++;
  end
  if (first_slot[number_b] != 19 || first_symbol[number_b] != 4 || cell_starts[number_b] != 2 ||
      cell_drops[number_b] != 2) begin
    $error("catch-up: cell b started at slot %0d symbol %0d, %0d starts, %0d drops",
           first_slot[number_b], first_symbol[number_b], cell_starts[number_b],
           cell_drops[number_b]);
    errors++;
  end
endtask

// With subframes 0 and 5 only, slot 11 is the last downlink slot of the frame and is kept like
// slot 19, so that the first measured slot stays in the loaded frame.
task automatic test_catch_up_tdd();
  longint index_c;
  longint frame_c;
  int number_c;
  chest_model_on = 1'b1;
  carrier_bw[1] = BW_20M;
  carrier_backoff[1] = SPAN_W'(16);
  cycles_per_sample[1] = 11;
  wait_cycles(40);
  number_c = cell_number(1, 6);

  // 11,500 samples into slot 11, past its symbol 4 window, with symbol 0 already too old
  index_c = longint'(carrier_index[1]);
  frame_c = index_c - 11 * 15360 - 11500;
  set_cell(1, 6, CELL_TRACK, 1'b0, 1'b0, 10'h021);
  window_frame[number_c] = frame_c;
  window_check[number_c] = 1'b1;
  load_cell(1, 6, frame_c, '0, '0);

  wait_cycles(4000);
  cell_cfg[number_c].state = CELL_PENDING;
  wait_idle(300_000);
  errors += window_errors;
  if (first_slot[number_c] != 11 || first_symbol[number_c] != 4 || cell_starts[number_c] != 2 ||
      cell_drops[number_c] != 2) begin
    $error("catch-up: TDD cell started at slot %0d symbol %0d, %0d starts, %0d drops",
           first_slot[number_c], first_symbol[number_c], cell_starts[number_c],
           cell_drops[number_c]);
    errors++;
  end
endtask

task automatic run_test(string name);
  case (name)
    "sched_edf_deadlines": test_edf_random();
    "sched_drop_deadline": test_drop_deadline();
    "sched_dr3_aligned_16_cells": test_dr3();
    "sched_sr3_confirm_fill": test_sr3();
    "sched_sr1_invalid_grid_release": test_sr1();
    "sched_sr2_late_release": test_sr2();
    "sched_invalid_propagation": test_invalid();
    "sched_gen_discard": test_gen_discard();
    "sched_reset_mid_traffic": test_reset_mid_traffic();
    "sched_loop_cmd": test_loop_cmd();
    "sched_serving_extended": test_serving_extended();
    "sched_timing_cmd": test_timing_cmd();
    "sched_timing_frame_wrap": test_timing_frame_wrap();
    "sched_replica_soft_reset": test_replica_soft_reset();
    "sched_catch_up": test_catch_up();
    "sched_catch_up_tdd": test_catch_up_tdd();
    "sched_loop_cmd_early": test_loop_cmd_early();
    "sched_lost_windows": test_lost_windows();
    "sched_loop_cmd_late": test_loop_cmd_late();
    "sched_loop_cmd_behind": test_loop_cmd_behind();
    "sched_loop_cmd_wrap_near": test_loop_cmd_wrap(100);
    "sched_loop_cmd_wrap_across": test_loop_cmd_wrap(5000);
    "sched_loop_cmd_wrap_window": test_loop_cmd_wrap(1000);
    default: begin
      $error("unknown test %s", name);
      errors++;
    end
  endcase
endtask

// Replica jobs carry carrier 0 and entries 0 to 2 but belong to no cell, so a soft reset of
// carrier 0 and new generations of those entries must leave them queued.
task automatic test_replica_soft_reset();
  hoh_job_t job;
  expect_no_drops = 1'b1;
  pssgen_exec_ready = 1'b0;
  cp_exec_ready = 1'b0;
  for (int root = 0; root < 3; root++) begin
    job = make_job(JOB_REPLICA, 0, 0, root, 0, 0, FFT_128, now + 200_000);
    job.gen = '0;
    push_pssgen(job);
  end
  job = make_job(JOB_CP, 0, 0, 3, 0, longint'(carrier_index[0]) - 400, FFT_128, now + 200_000);
  push_ctrl(job);
  wait_cycles(20);
  if (queue_depth != 4) begin
    $error("replica: %0d queued before the soft reset", queue_depth);
    errors++;
  end

  // soft reset of carrier 0, which advances the generations of its entries
  soft_reset <= 2'b01;
  for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
    cell_cfg[entry].gen = cell_cfg[entry].gen + 1'b1;
  end
  wait_cycles(8);
  soft_reset <= 2'b00;
  wait_cycles(20);
  if (queue_depth != 3) begin
    $error("replica: %0d queued after the soft reset, the three replicas expected", queue_depth);
    errors++;
  end

  pssgen_exec_ready = 1'b1;
  cp_exec_ready = 1'b1;
  wait_idle(20_000);
  if (replica_starts != 3 || cp_starts != 0 || queue_depth != 0) begin
    $error("replica: %0d replica and %0d cp starts, %0d left queued", replica_starts, cp_starts,
           queue_depth);
    errors++;
  end
endtask

// next set of a cell's history, continuous at m as the scheduler forms it
function automatic phase_set_t next_set(int number, longint effective, logic [31:0] freq);
  phase_set_t last;
  logic [63:0] product;
  last = cell_history[number][$];
  product = 64'(last.freq - freq) * 64'(effective[31:0]);
  return '{effective, freq, last.offset + product[31:0]};
endfunction

// A command sent before the cursor has passed the last command's index must wait for it, or the
// windows before that index would be rotated with the newer set. A queued window that reads only
// samples at or after the index must not hold a command.
task automatic test_loop_cmd_early();
  localparam int SLOT = 15360;
  longint frame;
  longint taken_index;
  hoh_loop_cmd_t cmd;
  hoh_job_t job;
  int number;
  int waited;
  chest_model_on = 1'b1;
  expect_no_drops = 1'b1;
  rotation_check = 1'b1;
  number = cell_number(0, 4);
  frame = longint'(carrier_index[0]) + 1500 - window_last_offset(0, 16);
  set_cell(0, 4, CELL_PENDING, 1'b0, 1'b0, 10'h003);
  load_cell(0, 4, frame, 32'h0040_0000, 32'h1234_5678);
  cell_history[number].push_back('{0, 32'h0040_0000, 32'h1234_5678});
  window_frame[number] = frame;
  window_check[number] = 1'b1;
  wait_cycles(600);
  enable_cell(0, 4);

  // set 1 from slot 2, sent while the cursor is in slot 0
  cmd = '0;
  cmd.carrier = 1'b0;
  cmd.entry = 3'd4;
  cmd.gen = cell_cfg[number].gen;
  cmd.set_freq = 1'b1;
  cmd.freq_word = 32'hffd0_0000;
  cmd.effective_index = INDEX_W'(frame + 2 * SLOT);
  cmd.param_set = PARAM_SET_W'(1);
  send_loop(cmd);
  cell_history[number].push_back(next_set(number, frame + 2 * SLOT, cmd.freq_word));

  // set 2 from slot 3, sent at once, waits until the cursor passes slot 2's start
  cmd.freq_word = 32'h0011_0000;
  cmd.effective_index = INDEX_W'(frame + 3 * SLOT);
  cmd.param_set = PARAM_SET_W'(2);
  @(posedge clk);
  loop_valid <= 1'b1;
  loop_cmd   <= cmd;
  @(posedge clk);
  while (!loop_ready) @(posedge clk);
  loop_valid  <= 1'b0;
  taken_index = longint'(carrier_index[0]);
  cell_history[number].push_back(next_set(number, frame + 3 * SLOT, cmd.freq_word));
  // the last window before slot 2 is complete 16 samples before it
  if (taken_index < frame + 2 * SLOT - 16 || taken_index > frame + 2 * SLOT + 16) begin
    $error("early: command taken at index %0d, slot 2 starts at %0d", taken_index,
           frame + 2 * SLOT);
    errors++;
  end

  // a cp job of another entry keeps the reader busy while slot 3's first windows are queued
  wait_index(0, frame + 3 * SLOT + 144 + 2048 - 200);
  job = make_job(JOB_CP, 0, 0, 5, 1, longint'(carrier_index[0]) - 5120 - 10, FFT_2048,
                 now + 40_000);
  push_ctrl(job);
  wait_index(0, frame + 3 * SLOT + 144 + 2048 + 4);
  if (queue_depth == 0 || !reader_busy) begin
    $error("early: no window of slot 3 queued behind the cp job (%0d queued)", queue_depth);
    errors++;
  end
  cmd.freq_word = 32'h0020_0000;
  cmd.effective_index = INDEX_W'(frame + 5 * SLOT);
  @(posedge clk);
  loop_valid <= 1'b1;
  loop_cmd   <= cmd;
  @(posedge clk);
  waited = 0;
  while (!loop_ready) begin
    @(posedge clk);
    waited++;
  end
  loop_valid <= 1'b0;
  cell_history[number].push_back(next_set(number, frame + 5 * SLOT, cmd.freq_word));
  if (waited > 40 || queue_depth == 0) begin
    $error("early: command behind windows of the new set waited %0d cycles, %0d queued", waited,
           queue_depth);
    errors++;
  end

  wait_index(0, frame + 3 * SLOT + window_last_offset(6, 16) + 1);
  wait_cycles(300);
  cell_cfg[number].state = CELL_PENDING;
  wait_idle(300_000);
  errors += window_errors;
  if (track_starts != 16 || cp_starts != 1) begin
    $error("early: %0d track and %0d cp starts", track_starts, cp_starts);
    errors++;
  end
endtask

// A LOST entry keeps its reference windows, so that the loops can declare lock again. Slot 0 is
// tracked, slots 1 and 2 are LOST and slot 3 is tracked again.
task automatic test_lost_windows();
  localparam int SLOT = 15360;
  longint frame;
  int number;
  chest_model_on = 1'b1;
  expect_no_drops = 1'b1;
  number = cell_number(0, 4);
  frame = longint'(carrier_index[0]) + 1500 - window_last_offset(0, 16);
  set_cell(0, 4, CELL_PENDING, 1'b0, 1'b0, 10'h3ff);
  load_cell(0, 4, frame, '0, '0);
  window_frame[number] = frame;
  window_check[number] = 1'b1;
  wait_cycles(600);
  enable_cell(0, 4);

  wait_index(0, frame + window_last_offset(4, 16) + 1);
  wait_cycles(300);
  cell_cfg[number].state = CELL_LOST;
  wait_index(0, frame + 2 * SLOT + window_last_offset(4, 16) + 1);
  wait_cycles(3000);
  if (cell_starts[number] != 12) begin
    $error("lost: %0d windows started by the end of slot 2, 12 expected", cell_starts[number]);
    errors++;
  end
  cell_cfg[number].state = CELL_TRACK;
  wait_index(0, frame + 3 * SLOT + window_last_offset(4, 16) + 1);
  wait_cycles(300);
  cell_cfg[number].state = CELL_PENDING;
  wait_idle(300_000);
  errors += window_errors;
  if (first_slot[number] != 0 || first_symbol[number] != 0 || cell_starts[number] != 16 ||
      cell_drops[number] != 0) begin
    $error("lost: started at slot %0d symbol %0d, %0d starts, %0d drops", first_slot[number],
           first_symbol[number], cell_starts[number], cell_drops[number]);
    errors++;
  end
endtask

// A command for slot 1 that comes after both symbol 0 windows of slot 1 were made acts from
// slot 2, with its timing and its set, so that every window of slot 1 keeps the old ones.
task automatic test_loop_cmd_late();
  localparam int SLOT = 15360;
  longint frame;
  hoh_loop_cmd_t cmd;
  int number;
  chest_model_on = 1'b1;
  expect_no_drops = 1'b1;
  rotation_check = 1'b1;
  number = cell_number(0, 5);
  frame = longint'(carrier_index[0]) + 1500 - window_last_offset(0, 16);
  set_cell(0, 5, CELL_PENDING, 1'b0, 1'b0, 10'h003);
  load_cell(0, 5, frame, 32'h0040_0000, 32'h1234_5678);
  cell_history[number].push_back('{0, 32'h0040_0000, 32'h1234_5678});
  window_frame[number] = frame;
  window_check[number] = 1'b1;
  wait_cycles(600);
  enable_cell(0, 5);

  wait_index(0, frame + SLOT + window_last_offset(0, 16) + 1);
  wait_cycles(1500);
  if (cell_starts[number] < 6) begin
    $error("late: %0d windows started before the command, 6 expected", cell_starts[number]);
    errors++;
  end
  cmd = '0;
  cmd.carrier = 1'b0;
  cmd.entry = 3'd5;
  cmd.gen = cell_cfg[number].gen;
  cmd.set_timing = 1'b1;
  cmd.set_freq = 1'b1;
  cmd.frame_start = INDEX_W'(frame + 3);
  cmd.frame_frac = 8'h20;
  cmd.freq_word = 32'hffe0_0000;
  cmd.effective_index = INDEX_W'(frame + SLOT);
  cmd.param_set = PARAM_SET_W'(1);
  window_shift_slot[number] = 2;
  window_shift[number] = 3;
  window_frac_new[number] = 8'h20;
  cell_history[number].push_back(next_set(number, frame + 2 * SLOT, cmd.freq_word));
  send_loop(cmd);

  wait_index(0, frame + 3 + 2 * SLOT + window_last_offset(4, 16) + 1);
  wait_cycles(300);
  cell_cfg[number].state = CELL_PENDING;
  wait_idle(300_000);
  errors += window_errors;
  if (cell_starts[number] != 12 || cell_drops[number] != 0) begin
    $error("late: %0d windows started and %0d dropped, 12 and 0 expected", cell_starts[number],
           cell_drops[number]);
    errors++;
  end
  // slots 0 and 1 on set 0, slot 2 on set 1, each window's set checked at the transform input
  if (set_tags_checked != 12) begin
    $error("late: %0d window sets checked, 12 expected", set_tags_checked);
    errors++;
  end
endtask

// A command in time whose index lies a few samples before the index wrap. Every window of the slot
// it names starts at or after that index modulo 2^48, whether all of them start after the wrap or
// the slot straddles it, so all of them are tagged with the new set and rotated with it. The run
// needs the carrier's index preloaded at least 16,000 samples before the wrap.
task automatic test_loop_cmd_wrap(longint before_wrap);
  localparam int SLOT = 15360;
  longint frame;
  hoh_loop_cmd_t cmd;
  int number;
  chest_model_on = 1'b1;
  expect_no_drops = 1'b1;
  rotation_check = 1'b1;
  number = cell_number(0, 5);
  frame = (longint'(1) << INDEX_W) - before_wrap - SLOT;
  if (unwrap(0, carrier_index[0]) > frame + 1500 - window_last_offset(0, 16)) begin
    $error("wrap: index %0d already past the load point, preload earlier", carrier_index[0]);
    errors++;
    return;
  end
  wait_index(0, frame - 1500 + window_last_offset(0, 16));
  set_cell(0, 5, CELL_PENDING, 1'b0, 1'b0, 10'h003);
  load_cell(0, 5, frame, 32'h0040_0000, 32'h1234_5678);
  cell_history[number].push_back('{0, 32'h0040_0000, 32'h1234_5678});
  window_frame[number] = frame;
  window_check[number] = 1'b1;
  wait_cycles(600);
  enable_cell(0, 5);

  // set 1 from slot 1, sent while the cursor is in slot 0
  cmd = '0;
  cmd.carrier = 1'b0;
  cmd.entry = 3'd5;
  cmd.gen = cell_cfg[number].gen;
  cmd.set_freq = 1'b1;
  cmd.freq_word = 32'hffe0_0000;
  cmd.effective_index = INDEX_W'(frame + SLOT);
  cmd.param_set = PARAM_SET_W'(1);
  cell_history[number].push_back(next_set(number, frame + SLOT, cmd.freq_word));
  send_loop(cmd);

  wait_index(0, frame + SLOT + window_last_offset(4, 16) + 1);
  wait_cycles(300);
  cell_cfg[number].state = CELL_PENDING;
  wait_idle(300_000);
  errors += window_errors;
  if (cell_starts[number] != 8 || cell_drops[number] != 0 || set_tags_checked != 8) begin
    $error("wrap: %0d windows started, %0d dropped and %0d sets checked, 8, 0 and 8 expected",
           cell_starts[number], cell_drops[number], set_tags_checked);
    errors++;
  end
endtask

// A timing step of 40 samples back leaves the serving cell's last window of slot 0 running past
// the new start of slot 1, so a command for an index inside that window acts from the first
// sample after it.
task automatic test_loop_cmd_behind();
  localparam int SLOT = 15360;
  longint frame;
  hoh_loop_cmd_t cmd;
  int number;
  chest_model_on = 1'b1;
  expect_no_drops = 1'b1;
  rotation_check = 1'b1;
  number = cell_number(0, 6);
  frame = longint'(carrier_index[0]) + 1500 - window_last_offset(0, 16);
  set_cell(0, 6, CELL_PENDING, 1'b1, 1'b0, 10'h001);
  load_cell(0, 6, frame, 32'h0040_0000, 32'h1234_5678);
  cell_history[number].push_back('{0, 32'h0040_0000, 32'h1234_5678});
  window_frame[number] = frame;
  window_check[number] = 1'b1;
  wait_cycles(600);
  enable_cell(0, 6);

  // timing 40 samples back from slot 1, sent after slot 0 has begun
  wait_index(0, frame + window_last_offset(4, 16) + 1);
  wait_cycles(300);
  cmd = '0;
  cmd.carrier = 1'b0;
  cmd.entry = 3'd6;
  cmd.gen = cell_cfg[number].gen;
  cmd.set_timing = 1'b1;
  cmd.set_freq = 1'b1;
  cmd.frame_start = INDEX_W'(frame - 40);
  cmd.freq_word = 32'h0010_0000;
  cmd.effective_index = INDEX_W'(frame + SLOT - 40);
  cmd.param_set = PARAM_SET_W'(1);
  window_shift_slot[number] = 1;
  window_shift[number] = -40;
  cell_history[number].push_back(next_set(number, frame + SLOT, cmd.freq_word));
  send_loop(cmd);

  // the last window of slot 0 ends 17 samples before the old slot 1 start
  wait_index(0, frame + SLOT + 200);
  wait_cycles(100);
  cmd.set_timing = 1'b0;
  cmd.freq_word = 32'h0020_0000;
  cmd.effective_index = INDEX_W'(frame + SLOT - 30);
  cmd.param_set = PARAM_SET_W'(2);
  cell_history[number].push_back(next_set(number, frame + SLOT - 16, cmd.freq_word));
  send_loop(cmd);

  wait_index(0, frame - 40 + SLOT + window_last_offset(6, 16) + 1);
  wait_cycles(300);
  cell_cfg[number].state = CELL_PENDING;
  wait_idle(300_000);
  errors += window_errors;
  if (data_starts != 28 || cell_drops[number] != 0) begin
    $error("behind: %0d data windows started and %0d dropped, 28 and 0 expected", data_starts,
           cell_drops[number]);
    errors++;
  end
endtask
