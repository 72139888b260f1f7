module hoh_record_asm
  import hoh_pkg::*;
  import hoh_sched_pkg::hoh_drop_t;
  import hoh_ctrl_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = NUM_CARRIERS_MAX,
    parameter int unsigned NUM_ENTRIES = ENTRIES_PER_CARRIER_MAX,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES,
    localparam int unsigned CELL_IDX_W = $clog2(NUM_CELLS),
    localparam int unsigned ENTRY_BITS = $clog2(NUM_ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // carriers
    input logic    [NUM_CARRIERS-1:0]                           carrier_active_i,
    input hoh_bw_e [NUM_CARRIERS-1:0]                           carrier_bw_i,
    input logic    [NUM_CARRIERS-1:0][        7:0]              regs_backoff_i,
    input logic    [NUM_CARRIERS-1:0]                           timebase_tick_i,
    input logic    [NUM_CARRIERS-1:0][INDEX_W-1:0]              timebase_index_i,
    input logic    [NUM_CARRIERS-1:0][        1:0]              timebase_pps_valid_i,
    input logic    [NUM_CARRIERS-1:0][        1:0][INDEX_W-1:0] timebase_pps_index_i,
    input logic    [NUM_CARRIERS-1:0][        1:0][        7:0] timebase_pps_phase_i,
    input logic    [NUM_CARRIERS-1:0][       31:0]              timebase_pps_count_i,

    // cell_index table
    input hoh_entry_t [NUM_CELLS-1:0] table_entries_i,

    // slot results
    input logic                        meas_valid_i,
    input hoh_meas_t                   meas_i,
    input logic                        track_valid_i,
    input logic        [CARRIER_W-1:0] track_carrier_i,
    input logic        [  ENTRY_W-1:0] track_entry_i,
    input logic        [    GEN_W-1:0] track_gen_i,
    input logic        [   SLOT_W-1:0] track_slot_i,
    input logic        [  INDEX_W-1:0] track_frame_start_i,
    input logic        [   FRAC_W-1:0] track_frame_frac_i,
    input logic signed [   FREQ_W-1:0] track_freq_offset_i,
    input logic        [  PHASE_W-1:0] track_freq_word_i,
    input hoh_lock_e                   track_lock_i,
    input logic                        track_timing_valid_i,
    input logic                        track_freq_valid_i,
    input logic signed [         15:0] track_timing_error_i,
    input logic signed [         15:0] track_freq_error_i,
    input logic                        track_earlier_set_i,
    input logic                        sched_drop_valid_i,
    input hoh_drop_t                   sched_drop_i,
    input logic                        chest_snap_capture_valid_i,
    input logic        [CARRIER_W-1:0] chest_snap_capture_carrier_i,
    input logic        [  ENTRY_W-1:0] chest_snap_capture_entry_i,
    input logic        [    GEN_W-1:0] chest_snap_capture_gen_i,
    input logic        [   SLOT_W-1:0] chest_snap_capture_slot_i,

    // initial load of the loops
    input logic                 ctrl_load_valid_i,
    input logic [CARRIER_W-1:0] ctrl_load_carrier_i,
    input logic [  ENTRY_W-1:0] ctrl_load_entry_i,
    input logic [    GEN_W-1:0] ctrl_load_gen_i,
    input logic [  PHASE_W-1:0] ctrl_load_freq_word_i,

    // released records
    output logic                       asm_dma_rec_valid_o,
    output hoh_rec_entry_t             asm_dma_rec_o,
    output logic           [SEQ_W-1:0] asm_regs_seq_next_o
);

  localparam int unsigned HALF_W = INDEX_W / 2;
  localparam logic signed [DB_W-1:0] DB_NONE = 16'sh8000;

  function automatic int unsigned carrier_of(int unsigned index);
    return index >> ENTRY_BITS;
  endfunction

  function automatic logic [CELL_IDX_W-1:0] index_of(logic [CARRIER_W-1:0] carrier,
                                                     logic [ENTRY_W-1:0] entry);
    return CELL_IDX_W'((int'(carrier) << ENTRY_BITS) | int'(entry[ENTRY_BITS-1:0]));
  endfunction

  // cycle counter
  logic [CYCLE_W-1:0] now_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now_q <= '0;
    else now_q <= now_q + 1'b1;
  end

  logic [NUM_CARRIERS-1:0] stop;
  assign stop = ~carrier_active_i;

  // slot schedule of every tracked entry
  logic [NUM_CELLS-1:0] fire;
  logic [NUM_CELLS-1:0][SLOT_W-1:0] slots_slot;
  logic [NUM_CELLS-1:0][INDEX_W-1:0] slots_frame;
  logic [NUM_CELLS-1:0][INDEX_W-1:0] slots_last;
  logic [NUM_CELLS-1:0][GEN_W-1:0] slots_gen;
  logic [NUM_CELLS-1:0][LATENCY_W-1:0] slots_late;

  hoh_record_slots #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ENTRIES (NUM_ENTRIES)
  ) record_slots (
      .clk                (clk),
      .rst_n              (rst_n),
      .carrier_active_i   (carrier_active_i),
      .carrier_bw_i       (carrier_bw_i),
      .regs_backoff_i     (regs_backoff_i),
      .timebase_tick_i    (timebase_tick_i),
      .timebase_index_i   (timebase_index_i),
      .table_entries_i    (table_entries_i),
      .track_valid_i      (track_valid_i),
      .track_carrier_i    (track_carrier_i),
      .track_entry_i      (track_entry_i),
      .track_gen_i        (track_gen_i),
      .track_slot_i       (track_slot_i),
      .track_frame_start_i(track_frame_start_i),
      .slots_fire_o       (fire),
      .slots_slot_o       (slots_slot),
      .slots_frame_o      (slots_frame),
      .slots_last_o       (slots_last),
      .slots_gen_o        (slots_gen),
      .slots_late_o       (slots_late)
  );

  // released slots waiting for their cycle
  logic [NUM_CELLS-1:0] rel_pending_q;
  logic [NUM_CELLS-1:0][CYCLE_W-1:0] rel_cycle_q;
  logic [NUM_CELLS-1:0][SLOT_W-1:0] rel_slot_q;
  logic [NUM_CELLS-1:0][INDEX_W-1:0] rel_frame_q;
  logic [NUM_CELLS-1:0][INDEX_W-1:0] rel_last_q;
  logic [NUM_CELLS-1:0][GEN_W-1:0] rel_gen_q;

  // slot results held until the release
  typedef struct packed {
    logic [SLOT_W-1:0]        slot;
    logic [GEN_W-1:0]         gen;
    logic [INDEX_W-1:0]       frame_start;
    logic [FRAC_W-1:0]        frame_frac;
    logic signed [FREQ_W-1:0] freq_offset;
    logic [PHASE_W-1:0]       freq_word;
    hoh_lock_e                lock;
    logic                     timing_valid;
    logic                     freq_valid;
    logic signed [15:0]       timing_error;
    logic signed [15:0]       freq_error;
    logic                     earlier_set;
  } track_hold_t;

  typedef struct packed {
    logic [SLOT_W-1:0]      slot;
    logic [GEN_W-1:0]       gen;
    logic                   invalid;
    logic                   dropped;
    logic                   path_found;
    logic signed [DB_W-1:0] rs_power;
    logic signed [DB_W-1:0] noise;
    logic signed [DB_W-1:0] sinr;
    logic [15:0]            delay_spread;
  } meas_hold_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [GEN_W-1:0]  gen;
  } tag_t;

  track_hold_t [NUM_CELLS-1:0] track_q;
  meas_hold_t [NUM_CELLS-1:0] meas_q;
  tag_t [NUM_CELLS-1:0] drop_tag_q;
  tag_t [NUM_CELLS-1:0] snap_tag_q;
  logic [NUM_CELLS-1:0] have_track_q;
  logic [NUM_CELLS-1:0] have_meas_q;
  logic [NUM_CELLS-1:0] have_drop_q;
  logic [NUM_CELLS-1:0] have_snap_q;
  logic [NUM_CELLS-1:0][PHASE_W-1:0] word_q;

  // release selection in ascending cell_index order
  logic [NUM_CELLS-1:0] live;
  logic [NUM_CELLS-1:0] due;
  logic [NUM_CELLS-1:0] waiting_q;
  logic [NUM_CELLS-1:0] batch_q;
  logic [NUM_CELLS-1:0] batch_live;
  logic [NUM_CELLS-1:0] candidates;
  logic select_valid;
  logic [CELL_IDX_W-1:0] select_cell;

  // A release whose entry has changed generation is withdrawn in the cycle the table shows it, so
  // that it takes neither a release cycle nor a place in its group.
  always_comb begin
    for (int index = 0; index < NUM_CELLS; index++) begin
      live[index] = rel_pending_q[index] && table_entries_i[index].gen == rel_gen_q[index] &&
          !stop[carrier_of(index)];
      due[index] = live[index] && rel_cycle_q[index] == now_q;
    end
    batch_live   = batch_q & live;
    candidates   = (batch_live != '0) ? batch_live : ((waiting_q & live) | due);
    select_valid = 1'b0;
    select_cell  = '0;
    for (int index = NUM_CELLS - 1; index >= 0; index--) begin
      if (candidates[index]) begin
        select_valid = 1'b1;
        select_cell  = CELL_IDX_W'(index);
      end
    end
  end

  // cells named by the inputs
  logic [CELL_IDX_W-1:0] track_cell;
  logic [CELL_IDX_W-1:0] meas_cell;
  logic [CELL_IDX_W-1:0] drop_cell;
  logic [CELL_IDX_W-1:0] snap_cell;
  logic [CELL_IDX_W-1:0] load_cell;
  assign track_cell = index_of(track_carrier_i, track_entry_i);
  assign meas_cell  = index_of(meas_i.carrier, meas_i.entry);
  assign drop_cell  = index_of(sched_drop_i.carrier, sched_drop_i.entry);
  assign snap_cell  = index_of(chest_snap_capture_carrier_i, chest_snap_capture_entry_i);
  assign load_cell  = index_of(ctrl_load_carrier_i, ctrl_load_entry_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_pending_q <= '0;
      rel_cycle_q <= '0;
      rel_slot_q <= '0;
      rel_frame_q <= '0;
      rel_last_q <= '0;
      rel_gen_q <= '0;
      waiting_q <= '0;
      batch_q <= '0;
    end else begin
      if (batch_live != '0) waiting_q <= (waiting_q & live) | due;
      else waiting_q <= '0;
      batch_q <= candidates & ~(select_valid ? (NUM_CELLS'(1) << select_cell) : '0);

      for (int index = 0; index < NUM_CELLS; index++) begin
        if (select_valid && select_cell == CELL_IDX_W'(index)) rel_pending_q[index] <= 1'b0;
        if (rel_pending_q[index] && table_entries_i[index].gen != rel_gen_q[index]) begin
          rel_pending_q[index] <= 1'b0;
        end
        if (fire[index]) begin
          rel_pending_q[index] <= 1'b1;
          rel_cycle_q[index] <= now_q + bw_record_latency(
              carrier_bw_i[carrier_of(index)]
          ) - (ASM_LEAD + 2) - CYCLE_W'(slots_late[index]);
          rel_slot_q[index] <= slots_slot[index];
          rel_frame_q[index] <= slots_frame[index];
          rel_last_q[index] <= slots_last[index];
          rel_gen_q[index] <= slots_gen[index];
        end
        if (stop[carrier_of(index)]) begin
          rel_pending_q[index] <= 1'b0;
          waiting_q[index] <= 1'b0;
          batch_q[index] <= 1'b0;
        end
      end
    end
  end

  // slot results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q <= '0;
      meas_q <= '0;
      drop_tag_q <= '0;
      snap_tag_q <= '0;
      have_track_q <= '0;
      have_meas_q <= '0;
      have_drop_q <= '0;
      have_snap_q <= '0;
      word_q <= '0;
    end else begin
      for (int index = 0; index < NUM_CELLS; index++) begin
        if (select_valid && select_cell == CELL_IDX_W'(index)) begin
          have_track_q[index] <= 1'b0;
          have_meas_q[index]  <= 1'b0;
          have_drop_q[index]  <= 1'b0;
          have_snap_q[index]  <= 1'b0;
        end
        if (track_valid_i && track_cell == CELL_IDX_W'(index)) begin
          have_track_q[index] <= 1'b1;
          track_q[index] <= '{
              slot: track_slot_i,
              gen: track_gen_i,
              frame_start: track_frame_start_i,
              frame_frac: track_frame_frac_i,
              freq_offset: track_freq_offset_i,
              freq_word: track_freq_word_i,
              lock: track_lock_i,
              timing_valid: track_timing_valid_i,
              freq_valid: track_freq_valid_i,
              timing_error: track_timing_error_i,
              freq_error: track_freq_error_i,
              earlier_set: track_earlier_set_i
          };
        end

        // the coasting word starts from the word the entry is loaded with, and a late result
        // of the previous occupant must not replace it
        if (ctrl_load_valid_i && load_cell == CELL_IDX_W'(index) &&
            ctrl_load_gen_i == table_entries_i[index].gen) begin
          word_q[index] <= ctrl_load_freq_word_i;
        end
        if (track_valid_i && track_cell == CELL_IDX_W'(index) &&
            track_gen_i == table_entries_i[index].gen) begin
          word_q[index] <= track_freq_word_i;
        end
        if (meas_valid_i && meas_cell == CELL_IDX_W'(index)) begin
          have_meas_q[index] <= 1'b1;
          meas_q[index] <= '{
              slot: meas_i.slot,
              gen: meas_i.gen,
              invalid: meas_i.invalid,
              dropped: meas_i.dropped,
              path_found: meas_i.timing_valid,
              rs_power: meas_i.rs_power,
              noise: meas_i.noise,
              sinr: meas_i.sinr,
              delay_spread: meas_i.delay_spread
          };
        end
        if (sched_drop_valid_i && drop_cell == CELL_IDX_W'(index)) begin
          have_drop_q[index] <= 1'b1;
          drop_tag_q[index]  <= '{slot: sched_drop_i.slot, gen: sched_drop_i.gen};
        end
        if (chest_snap_capture_valid_i && snap_cell == CELL_IDX_W'(index)) begin
          have_snap_q[index] <= 1'b1;
          snap_tag_q[index]  <= '{slot: chest_snap_capture_slot_i, gen: chest_snap_capture_gen_i};
        end
        if (stop[carrier_of(index)]) begin
          have_track_q[index] <= 1'b0;
          have_meas_q[index]  <= 1'b0;
          have_drop_q[index]  <= 1'b0;
          have_snap_q[index]  <= 1'b0;
        end
      end
    end
  end

  // assembly, ASM_LEAD stages from the selection to the release cycle
  typedef struct packed {
    logic [CELL_IDX_W-1:0]    cell_index;
    logic [CARRIER_W-1:0]     carrier;
    logic [ENTRY_W-1:0]       entry;
    logic [GEN_W-1:0]         gen;
    hoh_bw_e                  bw;
    logic [SLOT_W-1:0]        slot;
    logic [INDEX_W-1:0]       last_index;
    logic [CELL_ID_W-1:0]     cell_id;
    logic                     extended_cp;
    logic                     tdd;
    hoh_lock_e                lock;
    logic                     invalid;
    logic                     deadline;
    logic                     no_meas;
    logic                     timing_valid;
    logic                     freq_valid;
    logic                     earlier_set;
    logic                     snapshot;
    logic [INDEX_W-1:0]       frame_start;
    logic [FRAC_W-1:0]        frame_frac;
    logic signed [FREQ_W-1:0] freq_offset;
    logic [PHASE_W-1:0]       freq_word;
    logic signed [DB_W-1:0]   rs_power;
    logic signed [DB_W-1:0]   noise;
    logic signed [DB_W-1:0]   sinr;
    logic [15:0]              delay_spread;
    logic signed [15:0]       timing_error;
    logic signed [15:0]       freq_error;
    logic [1:0]               pps_valid;
    logic [1:0][INDEX_W-1:0]  pps_index;
    logic [1:0][7:0]          pps_phase;
    logic [31:0]              pps_count;
  } asm_t;

  hoh_entry_t select_entry;
  assign select_entry = table_entries_i[select_cell];

  asm_t asm1_q;
  logic asm1_valid_q;
  asm_t asm2_q;
  logic asm2_valid_q;
  logic [1:0][HALF_W:0] pps_lo_q;
  logic asm3_valid_q;
  asm_t asm3_q;
  logic [1:0] pps_behind_q;
  logic [1:0][INDEX_W-1:0] pps_diff_q;
  logic asm4_valid_q;
  hoh_rec_entry_t asm4_q;
  logic [GEN_W-1:0] asm4_gen_q;
  logic [CELL_IDX_W-1:0] asm4_cell_q;
  logic [ASM_LEAD-5:0] out_valid_q;
  hoh_rec_entry_t [ASM_LEAD-5:0] out_q;
  logic [ASM_LEAD-5:0][GEN_W-1:0] out_gen_q;
  logic [ASM_LEAD-5:0][CELL_IDX_W-1:0] out_cell_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm1_q <= '0;
      asm1_valid_q <= 1'b0;
      asm2_q <= '0;
      asm2_valid_q <= 1'b0;
      pps_lo_q <= '0;
      asm3_valid_q <= 1'b0;
      asm3_q <= '0;
      pps_behind_q <= '0;
      pps_diff_q <= '0;
      asm4_valid_q <= 1'b0;
      asm4_q <= '0;
      asm4_gen_q <= '0;
      asm4_cell_q <= '0;
      out_valid_q <= '0;
      out_q <= '0;
      out_gen_q <= '0;
      out_cell_q <= '0;
    end else begin
      logic [CELL_IDX_W-1:0] cell_index;
      logic [CARRIER_W-1:0] carrier;
      logic track_ok;
      logic meas_ok;
      logic drop_ok;
      logic snap_ok;
      logic no_meas;
      cell_index = select_cell;
      carrier = CARRIER_W'(carrier_of(int'(cell_index)));
      track_ok = have_track_q[cell_index] && track_q[cell_index].slot == rel_slot_q[cell_index] &&
          track_q[cell_index].gen == rel_gen_q[cell_index];
      meas_ok = have_meas_q[cell_index] && meas_q[cell_index].slot == rel_slot_q[cell_index] &&
          meas_q[cell_index].gen == rel_gen_q[cell_index];
      drop_ok = have_drop_q[cell_index] && drop_tag_q[cell_index].slot == rel_slot_q[cell_index] &&
          drop_tag_q[cell_index].gen == rel_gen_q[cell_index];
      snap_ok = have_snap_q[cell_index] && snap_tag_q[cell_index].slot == rel_slot_q[cell_index] &&
          snap_tag_q[cell_index].gen == rel_gen_q[cell_index];
      // A slot whose estimator found no first path is unmeasured, like an invalid window, and so
      // is a slot made on a set that the loops no longer keep, which they do not use.
      no_meas = !meas_ok || meas_q[cell_index].invalid || meas_q[cell_index].dropped ||
          !meas_q[cell_index].path_found || drop_ok ||
          (track_ok && track_q[cell_index].earlier_set && !track_q[cell_index].timing_valid);

      // stage 1: gather
      asm1_valid_q <= select_valid;
      asm1_q.cell_index <= cell_index;
      asm1_q.carrier <= carrier;
      asm1_q.entry <= '0;
      asm1_q.entry[ENTRY_BITS-1:0] <= cell_index[ENTRY_BITS-1:0];
      asm1_q.gen <= rel_gen_q[cell_index];
      asm1_q.bw <= carrier_bw_i[carrier];
      asm1_q.slot <= rel_slot_q[cell_index];
      asm1_q.last_index <= rel_last_q[cell_index];
      asm1_q.cell_id <= select_entry.params.cell_id;
      asm1_q.extended_cp <= select_entry.params.extended_cp;
      asm1_q.tdd <= select_entry.params.tdd;
      asm1_q.lock <= track_ok ? track_q[cell_index].lock :
          (no_meas && select_entry.lock == LOCK_LOCKED) ? LOCK_HOLDOVER : select_entry.lock;
      asm1_q.invalid <= meas_ok && meas_q[cell_index].invalid;
      asm1_q.deadline <= drop_ok;
      asm1_q.no_meas <= no_meas;
      asm1_q.timing_valid <= !no_meas && track_ok && track_q[cell_index].timing_valid;
      asm1_q.freq_valid <= !no_meas && track_ok && track_q[cell_index].freq_valid;
      asm1_q.earlier_set <= track_ok && track_q[cell_index].earlier_set;
      asm1_q.snapshot <= snap_ok;
      asm1_q.frame_start <= track_ok ? track_q[cell_index].frame_start : rel_frame_q[cell_index];
      asm1_q.frame_frac <= track_ok ? track_q[cell_index].frame_frac : select_entry.params.frame_frac;
      asm1_q.freq_offset <= track_ok ? track_q[cell_index].freq_offset : select_entry.params.freq;
      asm1_q.freq_word <= track_ok ? track_q[cell_index].freq_word : word_q[cell_index];
      asm1_q.rs_power <= no_meas ? DB_NONE : meas_q[cell_index].rs_power;
      asm1_q.noise <= no_meas ? DB_NONE : meas_q[cell_index].noise;
      asm1_q.sinr <= no_meas ? DB_NONE : meas_q[cell_index].sinr;
      asm1_q.delay_spread <= no_meas ? '0 : meas_q[cell_index].delay_spread;
      asm1_q.timing_error <= track_q[cell_index].timing_error;
      asm1_q.freq_error <= track_q[cell_index].freq_error;
      asm1_q.pps_valid <= timebase_pps_valid_i[carrier];
      asm1_q.pps_index <= timebase_pps_index_i[carrier];
      asm1_q.pps_phase <= timebase_pps_phase_i[carrier];
      asm1_q.pps_count <= timebase_pps_count_i[carrier];

      // stage 2: pps distance, low halves
      asm2_valid_q <= asm1_valid_q;
      asm2_q <= asm1_q;
      if (!asm1_q.timing_valid) asm2_q.timing_error <= '0;
      if (!asm1_q.freq_valid) asm2_q.freq_error <= '0;
      for (int capture = 0; capture < 2; capture++) begin
        pps_lo_q[capture] <= {1'b0, asm1_q.frame_start[HALF_W-1:0]} -
            {1'b0, asm1_q.pps_index[capture][HALF_W-1:0]};
      end

      // stage 3: high halves and signs
      asm3_valid_q <= asm2_valid_q;
      asm3_q <= asm2_q;
      for (int capture = 0; capture < 2; capture++) begin
        logic [HALF_W-1:0] high;
        high = asm2_q.frame_start[INDEX_W-1:HALF_W] -
            asm2_q.pps_index[capture][INDEX_W-1:HALF_W] - HALF_W'(pps_lo_q[capture][HALF_W]);
        pps_behind_q[capture] <= asm2_q.pps_valid[capture] && !high[HALF_W-1];
        pps_diff_q[capture]   <= {high, pps_lo_q[capture][HALF_W-1:0]};
      end

      // stage 4: the record
      asm4_valid_q <= asm3_valid_q;
      asm4_gen_q <= asm3_q.gen;
      asm4_cell_q <= asm3_q.cell_index;
      asm4_q <= '0;
      asm4_q.snapshot <= asm3_q.snapshot;
      asm4_q.record.w0.cell_id <= asm3_q.cell_id;
      asm4_q.record.w0.carrier <= asm3_q.carrier;
      asm4_q.record.w0.entry <= asm3_q.entry;
      asm4_q.record.w0.slot <= asm3_q.slot;
      asm4_q.record.w0.lock <= asm3_q.lock;
      asm4_q.record.w0.extended_cp <= asm3_q.extended_cp;
      asm4_q.record.w0.tdd <= asm3_q.tdd;
      asm4_q.record.w0.bw <= asm3_q.bw;
      asm4_q.record.w0.flags <= {
        1'b0,
        asm3_q.earlier_set,
        pps_behind_q[0] || pps_behind_q[1],
        asm3_q.freq_valid,
        asm3_q.timing_valid,
        asm3_q.no_meas,
        asm3_q.deadline,
        asm3_q.invalid
      };
      asm4_q.record.w1.frame_start <= asm3_q.frame_start;
      asm4_q.record.w1.frame_frac <= asm3_q.frame_frac;
      if (pps_behind_q[0]) begin
        asm4_q.record.w2.pps_count  <= asm3_q.pps_count;
        asm4_q.record.w2.pps_phase  <= asm3_q.pps_phase[0];
        asm4_q.record.w3.pps_offset <= pps_diff_q[0];
      end else if (pps_behind_q[1]) begin
        asm4_q.record.w2.pps_count  <= asm3_q.pps_count - 1'b1;
        asm4_q.record.w2.pps_phase  <= asm3_q.pps_phase[1];
        asm4_q.record.w3.pps_offset <= pps_diff_q[1];
      end
      asm4_q.record.w4.freq_offset <= asm3_q.freq_offset;
      asm4_q.record.w4.freq_word <= asm3_q.freq_word;
      asm4_q.record.w5.rs_power <= asm3_q.rs_power;
      asm4_q.record.w5.noise <= asm3_q.noise;
      asm4_q.record.w5.sinr <= asm3_q.sinr;
      asm4_q.record.w5.delay_spread <= asm3_q.delay_spread;
      asm4_q.record.w6.timing_error <= asm3_q.timing_error;
      asm4_q.record.w6.freq_error <= asm3_q.freq_error;
      asm4_q.record.w7.last_index <= asm3_q.last_index;

      // delay to the release cycle
      out_valid_q <= {out_valid_q[ASM_LEAD-6:0], asm4_valid_q};
      out_q <= {out_q[ASM_LEAD-6:0], asm4_q};
      out_gen_q <= {out_gen_q[ASM_LEAD-6:0], asm4_gen_q};
      out_cell_q <= {out_cell_q[ASM_LEAD-6:0], asm4_cell_q};

      for (int capture = 0; capture < 2; capture++) begin
        if (stop[carrier_of(int'(out_cell_q[capture]))]) out_valid_q[capture+1] <= 1'b0;
      end
    end
  end

  logic unused;
  assign unused = ^{meas_i.timing_error, meas_i.freq_valid, meas_i.freq_angle,
                    meas_i.freq_span, meas_i.param_set, sched_drop_i.job_type, sched_drop_i.antenna,
                    sched_drop_i.symbol, sched_drop_i.grid_valid, sched_drop_i.grid,
                    asm3_q.pps_valid, asm3_q.pps_index, asm3_q.pps_phase, select_entry.state, select_entry.gen,
                    select_entry.root, select_entry.ifo, select_entry.params.dl_mask,
                    select_entry.params.frame_start};

  // release: a record of a dropped generation or stopped carrier is discarded here
  logic [SEQ_W-1:0] seq_q;
  logic [CELL_IDX_W-1:0] release_cell;
  assign release_cell = out_cell_q[ASM_LEAD-5];
  assign asm_dma_rec_valid_o = out_valid_q[ASM_LEAD-5] &&
      table_entries_i[release_cell].gen == out_gen_q[ASM_LEAD-5] &&
      !stop[carrier_of(
      int'(release_cell)
  )];

  always_comb begin
    asm_dma_rec_o = out_q[ASM_LEAD-5];
    asm_dma_rec_o.record.w0.seq_number = seq_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) seq_q <= '0;
    else if (asm_dma_rec_valid_o) seq_q <= seq_q + 1'b1;
  end

  assign asm_regs_seq_next_o = seq_q;

endmodule
