// testbench arithmetic mixes int, longint and field widths on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module tb_sched;

  import hoh_pkg::*;
  import hoh_sched_pkg::*;
  import sched_ref_pkg::*;

  localparam int NUM_CARRIERS = 2;
  localparam int NUM_ENTRIES = 8;
  localparam int NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES;
  localparam int NUM_STREAMS = 4;
  localparam int FFT_LATENCY = 2304;
  localparam int GRID_WRITE = 64;
  localparam int EXEC_LATENCY = 16;
  localparam int MUX_LATENCY = 1;
  localparam int CIR_BUDGET = 60000;
  localparam longint INDEX_PRELOAD = 100000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // stimulus and dut ports
  logic [NUM_CARRIERS-1:0] soft_reset;
  hoh_cell_cfg_t [NUM_CELLS-1:0] cell_cfg;
  hoh_bw_e [NUM_CARRIERS-1:0] carrier_bw;
  logic [NUM_CARRIERS-1:0][SPAN_W-1:0] carrier_backoff;
  logic [NUM_CARRIERS-1:0][INDEX_W-1:0] carrier_index;
  logic [NUM_CARRIERS-1:0][WRAPS_W-1:0] carrier_wraps;
  logic ctrl_valid;
  logic ctrl_ready;
  hoh_job_t ctrl_job;
  logic [QUEUE_SLOT_W-1:0] confirm_room;
  logic chest_valid;
  logic chest_ready;
  hoh_job_t chest_job;
  logic pssgen_valid;
  logic pssgen_ready;
  hoh_job_t pssgen_job;
  logic cp_exec_ready;
  logic chest_exec_ready;
  logic pssgen_exec_ready;
  logic reader_start;
  hoh_job_t reader_job;
  hoh_rot_params_t reader_params;
  logic chest_start;
  hoh_job_t chest_start_job;
  logic pssgen_start;
  hoh_job_t pssgen_start_job;
  logic grid_release_valid;
  logic [GRID_W-1:0] grid_release_grid;
  hoh_owner_t grid_release_owner;
  logic pdp_release_valid;
  logic [PDP_W-1:0] pdp_release_pdp;
  hoh_owner_t pdp_release_owner;
  logic loop_valid;
  logic loop_ready;
  hoh_loop_cmd_t loop_cmd;
  logic drop_valid;
  hoh_drop_t drop_report;
  logic irq_drop;
  logic [QUEUE_SLOT_W:0] queue_depth;
  logic [NUM_CARRIERS-1:0][CYCLE_W-1:0] drop_count;
  logic [CYCLE_W-1:0] drop_total;

  assign drop_total = drop_count[0] + drop_count[1];
  logic [7:0][CYCLE_W-1:0] start_count;
  logic fft_busy;
  logic [NUM_GRIDS-1:0] grid_busy;
  logic [NUM_PDP-1:0] pdp_busy;

  logic [NUM_STREAMS-1:0][1:0] rd_en;
  logic [NUM_STREAMS-1:0][1:0][CAPTURE_ADDR_W-1:0] rd_addr;
  hoh_capture_word_t [NUM_STREAMS-1:0][1:0] rd_data;
  logic [NUM_STREAMS-1:0][1:0] rd_valid;
  logic reader_fft_valid;
  hoh_fft_in_t reader_fft_beat;
  logic cp_pair_valid;
  hoh_cp_pair_t cp_pair;
  logic reader_busy;

  logic [2:0] mux_valid;
  hoh_fft_in_t [2:0] mux_beat;
  logic fft_valid;
  hoh_fft_in_t fft_beat;

  hoh_window_sched #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ENTRIES (NUM_ENTRIES)
  ) dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .soft_reset_i              (soft_reset),
      .cell_cfg_i                (cell_cfg),
      .carrier_bw_i              (carrier_bw),
      .carrier_backoff_i         (carrier_backoff),
      .carrier_index_i           (carrier_index),
      .carrier_wraps_i           (carrier_wraps),
      .ctrl_job_valid_i          (ctrl_valid),
      .ctrl_job_ready_o          (ctrl_ready),
      .ctrl_job_i                (ctrl_job),
      .ctrl_confirm_room_o       (confirm_room),
      .chest_job_valid_i         (chest_valid),
      .chest_job_ready_o         (chest_ready),
      .chest_job_i               (chest_job),
      .pssgen_job_valid_i        (pssgen_valid),
      .pssgen_job_ready_o        (pssgen_ready),
      .pssgen_job_i              (pssgen_job),
      .cp_ready_i                (cp_exec_ready),
      .chest_ready_i             (chest_exec_ready),
      .pssgen_ready_i            (pssgen_exec_ready),
      .sched_reader_start_o      (reader_start),
      .sched_reader_job_o        (reader_job),
      .sched_reader_params_o     (reader_params),
      .sched_chest_start_o       (chest_start),
      .sched_chest_job_o         (chest_start_job),
      .sched_pssgen_start_o      (pssgen_start),
      .sched_pssgen_job_o        (pssgen_start_job),
      .chest_grid_release_valid_i(grid_release_valid),
      .chest_grid_release_grid_i (grid_release_grid),
      .chest_grid_release_owner_i(grid_release_owner),
      .chest_pdp_release_valid_i (pdp_release_valid),
      .chest_pdp_release_pdp_i   (pdp_release_pdp),
      .chest_pdp_release_owner_i (pdp_release_owner),
      .loop_cmd_valid_i          (loop_valid),
      .loop_cmd_ready_o          (loop_ready),
      .loop_cmd_i                (loop_cmd),
      .sched_drop_valid_o        (drop_valid),
      .sched_drop_o              (drop_report),
      .sched_irq_drop_o          (irq_drop),
      .queue_depth_o             (queue_depth),
      .drop_count_o              (drop_count),
      .start_count_o             (start_count),
      .fft_busy_o                (fft_busy),
      .grid_busy_o               (grid_busy),
      .pdp_busy_o                (pdp_busy)
  );

  hoh_window_reader #(
      .NUM_STREAMS(NUM_STREAMS)
  ) reader (
      .clk               (clk),
      .rst_n             (rst_n),
      .start_valid_i     (reader_start),
      .start_job_i       (reader_job),
      .start_params_i    (reader_params),
      .capture_rd_en_o   (rd_en),
      .capture_rd_addr_o (rd_addr),
      .capture_rd_data_i (rd_data),
      .capture_rd_valid_i(rd_valid),
      .fft_in_valid_o    (reader_fft_valid),
      .fft_in_o          (reader_fft_beat),
      .cp_pair_valid_o   (cp_pair_valid),
      .cp_pair_o         (cp_pair),
      .busy_o            (reader_busy)
  );

  assign mux_valid[0] = reader_fft_valid;
  assign mux_beat[0]  = reader_fft_beat;

  hoh_fft_in_mux #(
      .NUM_SOURCES(3)
  ) mux (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (mux_valid),
      .in_beat_i  (mux_beat),
      .out_valid_o(fft_valid),
      .out_beat_o (fft_beat)
  );

  // cycle time, kept like the scheduler's own
  longint now;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now <= 0;
    else now <= now + 1;
  end

  // test state
  string test_name;
  int errors;
  longint watchdog_cycles;
  bit check_samples;
  bit chest_model_on;
  bit ref_on;
  bit expect_no_drops;
  int drops_seen;
  int irq_seen;
  int forward_starts;
  int cir_starts;
  int replica_starts;
  int cp_starts;
  int grid_job_starts;
  longint fft_busy_cycles;
  RefScheduler ref_sched;

  // capture model
  hoh_capture_word_t mem[NUM_STREAMS][CAPTURE_DEPTH];
  bit invalid_at[longint];
  int cycles_per_sample[NUM_CARRIERS];
  int tick[NUM_CARRIERS];
  longint next_index[NUM_CARRIERS];
  bit ingress_on;
  longint first_write_cycle[NUM_CARRIERS];
  longint first_write_index[NUM_CARRIERS];

  // The testbench counts samples without a wrap. A 48-bit index from the design is taken as the
  // count nearest the carrier's next sample.
  function automatic longint unwrap(int carrier, logic [INDEX_W-1:0] index);
    longint near;
    longint value;
    near  = next_index[carrier];
    value = (near & ~((longint'(1) << INDEX_W) - 1)) | longint'(index);
    if (value > near + (longint'(1) << (INDEX_W - 1))) value -= longint'(1) << INDEX_W;
    else if (value < near - (longint'(1) << (INDEX_W - 1))) value += longint'(1) << INDEX_W;
    return value;
  endfunction

  // index wraps before a sample count, modulo 3
  function automatic logic [WRAPS_W-1:0] wraps_of(longint count);
    longint wraps;
    wraps = count >>> INDEX_W;
    return WRAPS_W'(((wraps % 3) + 3) % 3);
  endfunction

  function automatic hoh_cplx_t sample_value(int stream, longint index);
    hoh_cplx_t value;
    longint mix;
    mix = index * 64'd2654435761 + longint'(stream) * 64'd40503;
    value.re = 16'(((mix >> 7) % 30001) - 15000);
    value.im = 16'(((mix >> 19) % 30001) - 15000);
    return value;
  endfunction

  function automatic longint mark_key(int stream, longint index);
    return index * 4 + stream;
  endfunction

  function automatic hoh_capture_word_t capture_word(int stream, longint index);
    hoh_capture_word_t word;
    word.value   = sample_value(stream, index);
    word.invalid = invalid_at.exists(mark_key(stream, index));
    return word;
  endfunction

  // marks a sample invalid, also when it is already in the store
  function automatic void mark_invalid(int stream, longint index);
    invalid_at[mark_key(stream, index)] = 1'b1;
    mem[stream][index%CAPTURE_DEPTH].invalid = 1'b1;
  endfunction

  task automatic preload_capture();
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      for (
          longint index = next_index[carrier] - CAPTURE_DEPTH; index < next_index[carrier]; index++
      ) begin
        for (int antenna = 0; antenna < 2; antenna++) begin
          mem[2*carrier+antenna][index%CAPTURE_DEPTH] = capture_word(2 * carrier + antenna, index);
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (!ingress_on) begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        carrier_index[carrier] <= INDEX_W'(next_index[carrier] - 1);
        carrier_wraps[carrier] <= wraps_of(next_index[carrier] - 1);
      end
    end else begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        tick[carrier]++;
        if (tick[carrier] >= cycles_per_sample[carrier]) begin
          tick[carrier] = 0;
          for (int antenna = 0; antenna < 2; antenna++) begin
            mem[2*carrier+antenna][next_index[carrier]%CAPTURE_DEPTH] =
                capture_word(2 * carrier + antenna, next_index[carrier]);
          end
          carrier_index[carrier] <= INDEX_W'(next_index[carrier]);
          carrier_wraps[carrier] <= wraps_of(next_index[carrier]);
          if (first_write_cycle[carrier] < 0) begin
            first_write_cycle[carrier] = now;
            first_write_index[carrier] = next_index[carrier];
          end
          next_index[carrier]++;
        end
      end
    end
  end

  // wraps of every started window
  always @(posedge clk) begin
    logic [WRAPS_W-1:0] wraps;
    wraps = wraps_of(unwrap(reader_job.carrier, reader_job.start_index));
    if (rst_n && reader_start && reader_job.start_wraps != wraps) begin
      $error("window at %0d carries %0d index wraps, expected %0d", reader_job.start_index,
             reader_job.start_wraps, wraps);
    end
  end

  // pilot shift of every started window, from the identity of its cell
  always @(posedge clk) begin
    int identity;
    identity = int'(cell_cfg[reader_job.carrier*NUM_ENTRIES+reader_job.entry].cell_id);
    if (rst_n && reader_start && reader_job.job_type inside {JOB_TRACK, JOB_DATA} &&
        reader_job.pilot_shift != PILOT_SHIFT_W'(identity % 6)) begin
      $error("window of cell %0d carries pilot shift %0d, expected %0d", identity,
             reader_job.pilot_shift, identity % 6);
    end
  end

  hoh_capture_word_t [NUM_STREAMS-1:0][1:0] rd_stage;
  logic [NUM_STREAMS-1:0][1:0] rd_stage_valid;
  always @(posedge clk) begin
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      if (rd_en[stream] == 2'b11 && rd_addr[stream][0][1:0] == rd_addr[stream][1][1:0]) begin
        $error("capture: both lanes of stream %0d read bank %0d", stream, rd_addr[stream][0][1:0]);
        errors++;
      end
      for (int lane = 0; lane < 2; lane++) begin
        rd_stage[stream][lane] <= rd_en[stream][lane] ? mem[stream][rd_addr[stream][lane]] : '0;
        rd_stage_valid[stream][lane] <= rd_en[stream][lane];
      end
    end
    rd_data  <= rd_stage;
    rd_valid <= rd_stage_valid;
  end

  // executors that feed the fft besides the reader
  typedef struct {
    longint   first_cycle;
    hoh_job_t job;
  } beat_run_t;

  beat_run_t chest_runs [$];
  beat_run_t pssgen_runs[$];

  function automatic int job_points(hoh_job_t job);
    return int'(size_points(job.size));
  endfunction

  task automatic drive_runs(ref beat_run_t runs[$], output logic valid, output hoh_fft_in_t beat);
    longint cycle;
    cycle = now + 1;
    valid = 1'b0;
    beat  = '0;
    while (runs.size() > 0 && cycle >= runs[0].first_cycle + job_points(
        runs[0].job
    ) / 2) begin
      void'(runs.pop_front());
    end
    if (runs.size() > 0 && cycle >= runs[0].first_cycle) begin
      valid = 1'b1;
      beat.first = cycle == runs[0].first_cycle;
      beat.last = cycle == runs[0].first_cycle + job_points(runs[0].job) / 2 - 1;
      beat.tag = job_to_tag(runs[0].job, 1'b0);
      beat.sample0 = '0;
      beat.sample1 = '0;
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chest_runs.delete();
      pssgen_runs.delete();
      mux_valid[2:1] <= '0;
      mux_beat[2:1]  <= '0;
    end else begin
      logic valid;
      hoh_fft_in_t beat;
      if (chest_start) chest_runs.push_back('{now + EXEC_LATENCY, chest_start_job});
      if (pssgen_start) pssgen_runs.push_back('{now + EXEC_LATENCY, pssgen_start_job});
      drive_runs(chest_runs, valid, beat);
      mux_valid[1] <= valid;
      mux_beat[1]  <= beat;
      drive_runs(pssgen_runs, valid, beat);
      mux_valid[2] <= valid;
      mux_beat[2]  <= beat;
    end
  end

  // expected fft input, from the start pulses
  beat_run_t fft_expect[$];
  bit fft_in_job;
  int fft_beat_count;
  hoh_job_t fft_job;
  longint fft_job_first;
  bit fft_invalid_acc;
  typedef struct {
    longint   due;
    hoh_tag_t tag;
  } result_t;
  result_t results[$];

  function automatic longint beat_index(hoh_job_t job, int beat, int lane);
    if (job.size == FFT_1536) begin
      return unwrap(job.carrier, job.start_index) + beat / 256 + 6 * (beat % 256) + 3 * lane;
    end
    return unwrap(job.carrier, job.start_index) + 2 * beat + lane;
  endfunction

  // cell parameter sets as the testbench sent them, for end-to-end phase checks
  bit rotation_check;
  hoh_rot_params_t cell_params[NUM_CELLS];

  // or, where a cell has a history, every set it was given with the index it took effect at
  typedef struct {
    longint from_index;
    logic [31:0] freq;
    logic [31:0] offset;
  } phase_set_t;
  phase_set_t cell_history[NUM_CELLS][$];
  int set_tags_checked = 0;

  function automatic logic [31:0] history_phase(int cell_index, longint index);
    phase_set_t set;
    logic [63:0] product;
    set = cell_history[cell_index][0];
    for (int number = 1; number < cell_history[cell_index].size(); number++) begin
      if (index >= cell_history[cell_index][number].from_index) set = cell_history[cell_index][number];
    end
    product = 64'(set.freq) * 64'(index[31:0]);
    return product[31:0] + set.offset;
  endfunction

  // The n-th set of a history carries set number n, so a window must be tagged with the number of
  // the set that rotates its first sample.
  function automatic int history_number(int cell_index, longint index);
    int found;
    found = 0;
    for (int number = 1; number < cell_history[cell_index].size(); number++) begin
      if (index >= cell_history[cell_index][number].from_index) found = number;
    end
    return found;
  endfunction

  function automatic hoh_cplx_t expected_sample(int stream, longint index, int cell_index);
    if (!rotation_check) return sample_value(stream, index);
    if (cell_history[cell_index].size() != 0) begin
      return rotator_sample(sample_value(stream, index), history_phase(cell_index, index));
    end
    return rotator_sample(
        sample_value(stream, index), rotator_phase(cell_params[cell_index], index)
    );
  endfunction

  function automatic bit close(hoh_cplx_t a, hoh_cplx_t b);
    return (a.re - b.re <= 2) && (b.re - a.re <= 2) && (a.im - b.im <= 2) && (b.im - a.im <= 2);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_expect.delete();
      fft_in_job = 1'b0;
      results.delete();
    end else begin
      if (reader_start && reader_job.job_type != JOB_CP) fft_expect.push_back('{now, reader_job});
      if (chest_start) fft_expect.push_back('{now, chest_start_job});
      if (pssgen_start) fft_expect.push_back('{now, pssgen_start_job});
      if (fft_busy) fft_busy_cycles++;

      if (fft_valid) begin
        if (fft_beat.first) begin
          if (fft_in_job) begin
            $error("fft: first beat inside a job");
            errors++;
          end
          if (fft_expect.size() == 0) begin
            $error("fft: beats without a start");
            errors++;
          end else begin
            beat_run_t expected;
            expected = fft_expect.pop_front();
            fft_job  = expected.job;
            if (now != expected.first_cycle + EXEC_LATENCY + MUX_LATENCY) begin
              $error("fft: job type %0d first beat at %0d, start pulse at %0d",
                     int'(fft_job.job_type), now, expected.first_cycle);
              errors++;
            end
          end
          fft_in_job = 1'b1;
          fft_beat_count = 0;
          fft_invalid_acc = 1'b0;
        end
        if (!fft_in_job) begin
          $error("fft: beat outside a job");
          errors++;
        end else begin
          if (fft_beat.tag.job_type != fft_job.job_type || fft_beat.tag.entry != fft_job.entry ||
              fft_beat.tag.start_index != fft_job.start_index) begin
            $error("fft: tag does not match the started job");
            errors++;
          end
          if (fft_beat.first && rotation_check && fft_job.job_type inside {JOB_TRACK, JOB_DATA} &&
              cell_history[fft_job.carrier*NUM_ENTRIES+fft_job.entry].size() != 0) begin
            int number;
            number = history_number(fft_job.carrier * NUM_ENTRIES + fft_job.entry,
                                    unwrap(fft_job.carrier, fft_job.start_index));
            if (fft_beat.tag.param_set != PARAM_SET_W'(number)) begin
              $error("fft: window at %0d of slot %0d symbol %0d tagged with set %0d, rotated with set %0d",
                     fft_job.start_index, fft_job.slot, fft_job.symbol, fft_beat.tag.param_set, number);
              errors++;
            end
            set_tags_checked++;
          end
          if (RefScheduler::uses_reader(fft_job)) begin
            for (int lane = 0; lane < 2; lane++) begin
              longint index;
              int stream;
              index  = beat_index(fft_job, fft_beat_count, lane);
              stream = 2 * fft_job.carrier + fft_job.antenna;
              if (invalid_at.exists(mark_key(stream, index))) fft_invalid_acc = 1'b1;
              if (check_samples && !close(
                      lane ? fft_beat.sample1 : fft_beat.sample0,
                      expected_sample(
                          stream, index, fft_job.carrier * NUM_ENTRIES + fft_job.entry)
                  )) begin
                $error("fft: beat %0d lane %0d of index %0d carries %0d,%0d, expected %0d,%0d",
                       fft_beat_count, lane, fft_job.start_index,
                       lane ? fft_beat.sample1.re : fft_beat.sample0.re,
                       lane ? fft_beat.sample1.im : fft_beat.sample0.im, expected_sample(
                       stream, index, fft_job.carrier * NUM_ENTRIES + fft_job.entry).re,
                       expected_sample(stream, index, fft_job.carrier * NUM_ENTRIES + fft_job.entry
                       ).im);
                errors++;
              end
            end
            if (fft_beat.tag.invalid != fft_invalid_acc) begin
              $error("fft: beat %0d invalid flag %0b, expected %0b", fft_beat_count,
                     fft_beat.tag.invalid, fft_invalid_acc);
              errors++;
            end
          end
          fft_beat_count++;
          if (fft_beat.last) begin
            if (fft_beat_count != job_points(fft_job) / 2) begin
              $error("fft: job of %0d points had %0d beats", job_points(fft_job), fft_beat_count);
              errors++;
            end
            results.push_back('{now + FFT_LATENCY + GRID_WRITE, fft_beat.tag});
            fft_in_job = 1'b0;
          end
        end
      end else if (fft_in_job) begin
        $error("fft: gap inside a job");
        errors++;
      end
    end
  end

  // cp correlator pairs
  int cp_pair_count;
  hoh_job_t cp_job;
  hoh_job_t cp_jobs[$];
  bit cp_invalid_acc;
  always @(posedge clk) begin
    if (!rst_n) cp_jobs.delete();
    if (reader_start && reader_job.job_type == JOB_CP) cp_jobs.push_back(reader_job);
    if (cp_pair_valid) begin
      longint index;
      int stream;
      if (cp_pair.first) begin
        cp_pair_count  = 0;
        cp_invalid_acc = 1'b0;
        if (cp_jobs.size() == 0) begin
          $error("cp: pairs without a start");
          errors++;
        end else begin
          cp_job = cp_jobs.pop_front();
        end
      end
      index  = unwrap(cp_job.carrier, cp_job.start_index) + cp_pair_count;
      stream = 2 * cp_job.carrier + cp_job.antenna;
      if (invalid_at.exists(
              mark_key(stream, index)
          ) || invalid_at.exists(
              mark_key(stream, index + job_points(cp_job))
          )) begin
        cp_invalid_acc = 1'b1;
      end
      if (check_samples && (!close(
              cp_pair.early,
              expected_sample(
                  stream, index, cp_job.carrier * NUM_ENTRIES + cp_job.entry)
          ) || !close(
              cp_pair.late,
              expected_sample(
                  stream, index + job_points(cp_job), cp_job.carrier * NUM_ENTRIES + cp_job.entry)
          ))) begin
        $error("cp: pair %0d of index %0d carries the wrong samples", cp_pair_count,
               cp_job.start_index);
        errors++;
      end
      if (cp_pair.tag.invalid != cp_invalid_acc) begin
        $error("cp: pair %0d invalid flag %0b, expected %0b", cp_pair_count, cp_pair.tag.invalid,
               cp_invalid_acc);
        errors++;
      end
      cp_pair_count++;
      if (cp_pair.last && cp_pair_count != 3 * job_points(cp_job) / 2) begin
        $error("cp: job had %0d pairs", cp_pair_count);
        errors++;
      end
    end
  end

  // channel estimator model
  typedef struct {
    logic [GRID_W-1:0] grid;
    hoh_owner_t        owner;
  } grid_release_t;

  typedef struct {
    logic [PDP_W-1:0] pdp;
    hoh_owner_t       owner;
  } pdp_release_t;

  grid_release_t grid_releases[$];
  pdp_release_t pdp_releases[$];
  hoh_job_t chest_pushes[$];
  int slot_finished[string];
  int slot_pdp[string];

  function automatic hoh_owner_t owner_of_tag(hoh_tag_t tag);
    hoh_owner_t owner;
    owner.carrier = tag.carrier;
    owner.entry = tag.entry;
    owner.gen = tag.gen;
    owner.slot = tag.slot;
    owner.antenna = tag.antenna;
    return owner;
  endfunction

  function automatic string slot_key(int carrier, int entry, int gen, int slot);
    return $sformatf("%0d_%0d_%0d_%0d", carrier, entry, gen, slot);
  endfunction

  function automatic void slot_progress(string key, int finished, hoh_owner_t owner);
    if (!slot_finished.exists(key)) slot_finished[key] = 0;
    slot_finished[key] += finished;
    if (slot_finished[key] >= 4) begin
      if (slot_pdp.exists(key)) pdp_releases.push_back('{PDP_W'(slot_pdp[key]), owner});
      slot_finished.delete(key);
      slot_pdp.delete(key);
    end
  endfunction

  function automatic void chest_result(hoh_tag_t tag);
    hoh_owner_t owner;
    string key;
    bit stale;
    owner = owner_of_tag(tag);
    key   = slot_key(tag.carrier, tag.entry, tag.gen, tag.slot);
    stale = tag.gen != cell_cfg[tag.carrier*NUM_ENTRIES+tag.entry].gen;
    if (tag.pdp_valid) slot_pdp[key] = tag.pdp;
    if (tag.job_type == JOB_CIR) begin
      grid_releases.push_back('{tag.grid, owner});
      slot_progress(key, 1, owner);
    end else if (tag.grid_valid) begin
      if (tag.invalid || stale) begin
        grid_releases.push_back('{tag.grid, owner});
        grid_releases.push_back('{tag.grid + 1'b1, owner});
        slot_progress(key, 2, owner);
      end else begin
        for (int port = 0; port < 2; port++) begin
          hoh_job_t job;
          job = '0;
          job.job_type = JOB_CIR;
          job.carrier = tag.carrier;
          job.antenna = tag.antenna;
          job.entry = tag.entry;
          job.gen = tag.gen;
          job.slot = tag.slot;
          job.symbol = tag.symbol;
          job.start_index = tag.start_index + port;
          job.size = FFT_512;
          job.inverse = 1'b1;
          job.grid_valid = 1'b1;
          job.grid = tag.grid + GRID_W'(port);
          job.pdp_valid = tag.pdp_valid;
          job.pdp = tag.pdp;
          job.ready_time = 32'(now);
          job.deadline = 32'(now + CIR_BUDGET);
          chest_pushes.push_back(job);
        end
      end
    end
  endfunction

  function automatic void chest_drop(hoh_drop_t report);
    hoh_owner_t owner;
    owner.carrier = report.carrier;
    owner.entry = report.entry;
    owner.gen = report.gen;
    owner.slot = report.slot;
    owner.antenna = report.antenna;
    if (report.job_type == JOB_CIR) begin
      slot_progress(slot_key(report.carrier, report.entry, report.gen, report.slot), 1, owner);
    end else if (is_grid_job(
            report.job_type,
            cell_cfg[report.carrier*NUM_ENTRIES+report.entry].extended_cp,
            report.symbol
        )) begin
      slot_progress(slot_key(report.carrier, report.entry, report.gen, report.slot), 2, owner);
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_release_valid <= 1'b0;
      grid_release_grid <= '0;
      grid_release_owner <= '0;
      pdp_release_valid <= 1'b0;
      pdp_release_pdp <= '0;
      pdp_release_owner <= '0;
      chest_valid <= 1'b0;
      chest_job <= '0;
      chest_pushes.delete();
      grid_releases.delete();
      pdp_releases.delete();
    end else begin
      while (chest_model_on && results.size() > 0 && results[0].due <= now) begin
        result_t result;
        result = results.pop_front();
        chest_result(result.tag);
      end
      if (drop_valid && chest_model_on) chest_drop(drop_report);
      if (chest_valid && chest_ready) void'(chest_pushes.pop_front());
      grid_release_valid <= 1'b0;
      pdp_release_valid  <= 1'b0;
      if (grid_releases.size() > 0) begin
        grid_release_t release_grid;
        release_grid = grid_releases.pop_front();
        grid_release_valid <= 1'b1;
        grid_release_grid  <= release_grid.grid;
        grid_release_owner <= release_grid.owner;
      end
      if (pdp_releases.size() > 0) begin
        pdp_release_t release_pdp;
        release_pdp = pdp_releases.pop_front();
        pdp_release_valid <= 1'b1;
        pdp_release_pdp   <= release_pdp.pdp;
        pdp_release_owner <= release_pdp.owner;
      end
      // a job stays presented until it is taken
      if (!(chest_valid && !chest_ready)) begin
        chest_valid <= chest_pushes.size() > 0;
        if (chest_pushes.size() > 0) chest_job <= chest_pushes[0];
      end
    end
  end

  // general monitors
  always @(posedge clk) begin
    if (rst_n) begin
      if (ref_on) begin
        if (chest_valid && chest_ready) ref_sched.enqueue(chest_job, now, 6);
        if (pssgen_valid && pssgen_ready) ref_sched.enqueue(pssgen_job, now, 6);
        if (ctrl_valid && ctrl_ready) ref_sched.enqueue(ctrl_job, now, 12);
        if (reader_start) ref_sched.start(reader_job, now);
        if (chest_start) ref_sched.start(chest_start_job, now);
        if (pssgen_start) ref_sched.start(pssgen_start_job, now);
        if (drop_valid) ref_sched.drop(drop_report, now);
        ref_sched.tick(now, cp_exec_ready, chest_exec_ready, pssgen_exec_ready);
      end
      if (reader_start || chest_start || pssgen_start) begin
        hoh_job_t job;
        job = reader_start ? reader_job : chest_start ? chest_start_job : pssgen_start_job;
        if (RefScheduler::left(job, now - 1) <= 0) begin
          $error("start: job type %0d started at %0d after its deadline %0d", int'(job.job_type),
                 now - 1, job.deadline);
          errors++;
        end
        if (job.job_type inside {JOB_TRACK, JOB_DATA}) forward_starts++;
        if (job.job_type == JOB_CIR) cir_starts++;
        if (job.job_type == JOB_REPLICA) replica_starts++;
        if (job.job_type == JOB_CP) cp_starts++;
        if (is_grid_job(job.job_type, job.extended_cp, job.symbol)) begin
          grid_job_starts++;
          if (!job.grid_valid || !job.pdp_valid) begin
            $error("start: grid job started without its reservations");
            errors++;
          end
        end
      end
      if (drop_valid) begin
        drops_seen++;
        if (expect_no_drops) begin
          $error("drop: type %0d carrier %0d entry %0d slot %0d symbol %0d antenna %0d",
                 int'(drop_report.job_type), drop_report.carrier, drop_report.entry,
                 drop_report.slot, drop_report.symbol, drop_report.antenna);
          errors++;
        end
      end
      if (irq_drop) irq_seen++;
    end
  end

  // watchdog
  always @(posedge clk) begin
    if (now > watchdog_cycles) begin
      $fatal(1, "watchdog: %s ran past %0d cycles", test_name, watchdog_cycles);
    end
  end

  // test tasks
  function automatic int cell_number(int carrier, int entry);
    return carrier * NUM_ENTRIES + entry;
  endfunction

  task automatic set_cell(int carrier, int entry, hoh_cell_state_e state, bit serving, bit extended,
                          logic [9:0] mask);
    int number;
    number = cell_number(carrier, entry);
    cell_cfg[number].state = state;
    cell_cfg[number].serving = serving;
    cell_cfg[number].extended_cp = extended;
    cell_cfg[number].dl_subframe_mask = mask;
    cell_cfg[number].cell_id = CELL_ID_W'(number);
  endtask

  task automatic send_loop(hoh_loop_cmd_t cmd);
    @(posedge clk);
    loop_valid <= 1'b1;
    loop_cmd   <= cmd;
    @(posedge clk);
    while (!loop_ready) @(posedge clk);
    loop_valid <= 1'b0;
  endtask

  task automatic load_cell(int carrier, int entry, longint frame_start, logic [31:0] freq,
                           logic [31:0] offset);
    hoh_loop_cmd_t cmd;
    cmd = '0;
    cmd.carrier = CARRIER_W'(carrier);
    cmd.entry = ENTRY_W'(entry);
    cmd.gen = cell_cfg[cell_number(carrier, entry)].gen;
    cmd.set_timing = 1'b1;
    cmd.set_freq = 1'b1;
    cmd.frame_start = INDEX_W'(frame_start);
    cmd.freq_word = freq;
    cmd.phase_offset = offset;
    cmd.effective_index = INDEX_W'(frame_start);
    send_loop(cmd);
  endtask

  task automatic push_ctrl(hoh_job_t job);
    @(posedge clk);
    ctrl_valid <= 1'b1;
    ctrl_job   <= job;
    @(posedge clk);
    while (!ctrl_ready) @(posedge clk);
    ctrl_valid <= 1'b0;
  endtask

  task automatic push_pssgen(hoh_job_t job);
    @(posedge clk);
    pssgen_valid <= 1'b1;
    pssgen_job   <= job;
    @(posedge clk);
    while (!pssgen_ready) @(posedge clk);
    pssgen_valid <= 1'b0;
  endtask

  task automatic wait_cycles(longint cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_index(int carrier, longint index);
    while (unwrap(carrier, carrier_index[carrier]) < index) @(posedge clk);
  endtask

  task automatic wait_idle(longint limit);
    longint quiet;
    quiet = 0;
    while (quiet < 200 && limit > 0) begin
      @(posedge clk);
      limit--;
      if (queue_depth == 0 && !fft_busy && !reader_busy && results.size() == 0 &&
          chest_pushes.size() == 0 && grid_releases.size() == 0 && pdp_releases.size() == 0) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
  endtask

  function automatic hoh_job_t make_job(hoh_job_type_e job_type, int carrier, int antenna,
                                        int entry, int id, longint start_index, hoh_fft_size_e size,
                                        longint deadline);
    hoh_job_t job;
    job = '0;
    job.job_type = job_type;
    job.carrier = CARRIER_W'(carrier);
    job.antenna = antenna[0];
    job.entry = ENTRY_W'(entry);
    job.gen = cell_cfg[cell_number(carrier, entry)].gen;
    job.slot = SLOT_W'(id);
    job.symbol = SYMBOL_W'(id >> SLOT_W);
    job.start_index = INDEX_W'(start_index);
    job.size = size;
    job.inverse = job_type inside {JOB_CIR, JOB_REPLICA};
    job.ready_time = 32'(now);
    job.deadline = 32'(deadline);
    return job;
  endfunction

  task automatic reset_dut(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic init_inputs();
    soft_reset = '0;
    cell_cfg   = '0;
    for (int number = 0; number < NUM_CELLS; number++) cell_cfg[number].state = CELL_FREE;
    carrier_bw[0] = BW_20M;
    carrier_bw[1] = BW_1M4;
    carrier_backoff = '0;
    carrier_backoff[0] = SPAN_W'(16);
    carrier_backoff[1] = SPAN_W'(2);
    ctrl_valid = 1'b0;
    ctrl_job = '0;
    pssgen_valid = 1'b0;
    pssgen_job = '0;
    cp_exec_ready = 1'b1;
    chest_exec_ready = 1'b1;
    pssgen_exec_ready = 1'b1;
    loop_valid = 1'b0;
    loop_cmd = '0;
    cycles_per_sample[0] = 11;
    cycles_per_sample[1] = 176;
    tick = '{default: 0};
    first_write_cycle = '{default: -1};
    next_index[0] = INDEX_PRELOAD;
    next_index[1] = INDEX_PRELOAD;
  endtask

  `include "sched_tests.svh"

  longint index_preload;

  initial begin
    errors = 0;
    ref_sched = new();
    if (!$value$plusargs("test=%s", test_name)) test_name = "sched_edf_deadlines";
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 3_000_000;
    check_samples  = 1'b1;
    rotation_check = 1'b0;
    foreach (cell_params[number]) cell_params[number] = '0;
    chest_model_on = 1'b0;
    ref_on = 1'b0;
    expect_no_drops = 1'b0;
    ingress_on = 1'b0;
    rst_n = 1'b0;
    init_inputs();
    if ($value$plusargs("index_preload=%d", index_preload)) begin
      next_index[0] = index_preload;
      next_index[1] = index_preload;
    end
    preload_capture();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    ingress_on = 1'b1;
    @(posedge clk);
    run_test(test_name);
    if (ref_on) errors += ref_sched.errors;
    if (errors == 0) begin
      $display("%s: %0d forward, %0d cir, %0d replica, %0d cp starts, %0d drops", test_name,
               forward_starts, cir_starts, replica_starts, cp_starts, drops_seen);
      $display("TEST PASSED");
    end else begin
      $error("%s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
