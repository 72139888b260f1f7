module hoh_edf_queue
  import hoh_pkg::*;
  import hoh_sched_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 2,
    parameter int unsigned NUM_ENTRIES = 8,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [NUM_CARRIERS-1:0] soft_reset_i,
    input logic [     CYCLE_W-1:0] now_i,

    // enqueue, room checked by the caller, old if the job is or its cell is marked in this cycle
    input logic     enq_valid_i,
    input hoh_job_t enq_job_i,
    input logic     enq_old_i,

    // places that read samples before their cell's switch index, and a mark of every place of a
    // cell whose switch index moves
    input  logic [NUM_CELLS-1:0] mark_old_i,
    output logic [NUM_CELLS-1:0] old_jobs_o,

    // executors, exact and a few cycles ahead
    input logic fft_free_i,
    input logic fft_soon_i,
    input logic reader_free_i,
    input logic reader_soon_i,
    input logic cp_ready_i,
    input logic chest_ready_i,
    input logic pssgen_ready_i,
    input logic [NUM_CELLS-1:0] cell_hold_i,

    // reservations
    input logic                                  pair_free_any_i,
    input logic                                  pdp_free_any_i,
    input logic       [  NUM_PDP-1:0]            pdp_busy_i,
    input hoh_owner_t [  NUM_PDP-1:0]            pdp_owner_i,
    input logic       [NUM_CELLS-1:0][GEN_W-1:0] cell_gen_i,

    // start decision, taken in this cycle
    output logic                 start_valid_o,
    output hoh_job_t             start_job_o,
    output logic                 start_old_o,
    output logic                 start_pdp_new_o,
    output logic     [PDP_W-1:0] start_pdp_o,

    // removal of overdue and stale jobs, one a cycle
    output logic     drop_valid_o,
    output logic     drop_silent_o,
    output hoh_job_t drop_job_o,

    output logic [QUEUE_SLOT_W:0] occupancy_o,
    output logic [QUEUE_SLOT_W:0] grid_jobs_o,
    output logic [QUEUE_SLOT_W:0] confirm_jobs_o
);

  localparam int unsigned DEPTH = QUEUE_DEPTH;
  localparam int unsigned CELL_IDX_W = $clog2(NUM_CELLS);

  // fields the tree, the eligibility and the drop report read, 64 bits a place
  typedef struct packed {
    logic [CYCLE_W-1:0]   deadline;
    hoh_job_type_e        job_type;
    logic [CARRIER_W-1:0] carrier;
    logic                 antenna;
    logic [ENTRY_W-1:0]   entry;
    logic [GEN_W-1:0]     gen;
    logic [SLOT_W-1:0]    slot;
    logic [SYMBOL_W-1:0]  symbol;
    logic                 extended_cp;
    hoh_fft_size_e        size;
    logic                 grid_valid;
    logic [GRID_W-1:0]    grid;
    logic                 pdp_valid;
    logic [PDP_W-1:0]     pdp;
  } slot_small_t;

  // the rest of a descriptor, in the 1r1w ram
  typedef struct packed {
    logic [1:0]               position;
    logic [INDEX_W-1:0]       start_index;
    logic                     inverse;
    logic [PILOT_SHIFT_W-1:0] pilot_shift;
    logic signed [IFO_W-1:0]  ifo;
    logic [PHASE_W-1:0]       ramp_step;
    logic [CYCLE_W-1:0]       ready_time;
  } slot_rest_t;

  typedef struct packed {
    logic [QUEUE_SLOT_W-1:0] slot;
    logic                    epoch;
    logic                    eligible;
    logic [CYCLE_W-1:0]      key;
  } candidate_t;

  // storage
  logic        [       DEPTH-1:0]              slot_valid_q;
  logic        [       DEPTH-1:0]              slot_epoch_q;
  logic        [       DEPTH-1:0]              slot_old_q;
  slot_small_t [       DEPTH-1:0]              slot_small_q;

  // stage a, per slot
  logic        [       DEPTH-1:0]              slot_keyed_q;
  logic        [       DEPTH-1:0]              slot_eligible_q;
  logic        [       DEPTH-1:0]              slot_overdue_q;
  logic        [       DEPTH-1:0]              slot_stale_q;
  logic        [       DEPTH-1:0][CYCLE_W-1:0] slot_key_q;

  logic        [       DEPTH-1:0]              slot_leave;
  logic        [       DEPTH-1:0]              slot_enter;
  logic        [QUEUE_SLOT_W-1:0]              free_slot;
  logic                                        free_any;

  // the functions below take whole descriptors and read a few fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic hoh_job_t read_slot(slot_small_t fields, slot_rest_t rest);
    hoh_job_t job;
    job.job_type    = fields.job_type;
    job.carrier     = fields.carrier;
    job.antenna     = fields.antenna;
    job.entry       = fields.entry;
    job.gen         = fields.gen;
    job.slot        = fields.slot;
    job.symbol      = fields.symbol;
    job.position    = rest.position;
    job.start_index = rest.start_index;
    job.start_wraps = '0;
    job.size        = fields.size;
    job.inverse     = rest.inverse;
    job.extended_cp = fields.extended_cp;
    job.pilot_shift = rest.pilot_shift;
    job.ifo         = rest.ifo;
    job.ramp_step   = rest.ramp_step;
    job.grid_valid  = fields.grid_valid;
    job.grid        = fields.grid;
    job.pdp_valid   = fields.pdp_valid;
    job.pdp         = fields.pdp;
    job.param_set   = '0;
    job.ready_time  = rest.ready_time;
    job.deadline    = fields.deadline;
    return job;
  endfunction

  function automatic slot_small_t fields_of(hoh_job_t job);
    slot_small_t fields;
    fields.deadline    = job.deadline;
    fields.job_type    = job.job_type;
    fields.carrier     = job.carrier;
    fields.antenna     = job.antenna;
    fields.entry       = job.entry;
    fields.gen         = job.gen;
    fields.slot        = job.slot;
    fields.symbol      = job.symbol;
    fields.extended_cp = job.extended_cp;
    fields.size        = job.size;
    fields.grid_valid  = job.grid_valid;
    fields.grid        = job.grid;
    fields.pdp_valid   = job.pdp_valid;
    fields.pdp         = job.pdp;
    return fields;
  endfunction

  function automatic slot_rest_t rest_of(hoh_job_t job);
    slot_rest_t rest;
    rest.position    = job.position;
    rest.start_index = job.start_index;
    rest.inverse     = job.inverse;
    rest.pilot_shift = job.pilot_shift;
    rest.ifo         = job.ifo;
    rest.ramp_step   = job.ramp_step;
    rest.ready_time  = job.ready_time;
    return rest;
  endfunction

  function automatic logic [CELL_IDX_W-1:0] cell_of(logic [CARRIER_W-1:0] carrier,
                                                    logic [ENTRY_W-1:0] entry);
    return CELL_IDX_W'(carrier * NUM_ENTRIES + entry);
  endfunction

  function automatic logic pdp_held(slot_small_t fields, logic [NUM_PDP-1:0] busy,
                                    hoh_owner_t [NUM_PDP-1:0] owner);
    hoh_owner_t probe;
    logic held;
    probe.carrier = fields.carrier;
    probe.entry = fields.entry;
    probe.gen = fields.gen;
    probe.slot = fields.slot;
    probe.antenna = fields.antenna;
    held = 1'b0;
    for (int pdp = 0; pdp < NUM_PDP; pdp++) begin
      held |= busy[pdp] && same_slot_owner(owner[pdp], probe);
    end
    return held;
  endfunction

  function automatic logic executor_ok(hoh_job_type_e job_type, logic fft, logic reader, logic cp,
                                       logic chest, logic pssgen);
    logic ok;
    ok = (job_type == JOB_CP) || fft;
    if (is_capture_job(job_type)) ok &= reader;
    if (job_type == JOB_CP) ok &= cp;
    if (job_type == JOB_CIR) ok &= chest;
    if (job_type == JOB_REPLICA) ok &= pssgen;
    return ok;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // first free slot
  always_comb begin
    free_any  = 1'b0;
    free_slot = '0;
    for (int index = DEPTH - 1; index >= 0; index--) begin
      if (!slot_valid_q[index]) begin
        free_any  = 1'b1;
        free_slot = QUEUE_SLOT_W'(index);
      end
    end
  end

  // stage a: keys, eligibility, removal flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_keyed_q <= '0;
      slot_eligible_q <= '0;
      slot_overdue_q <= '0;
      slot_stale_q <= '0;
      slot_key_q <= '0;
    end else begin
      for (int index = 0; index < DEPTH; index++) begin
        logic [CYCLE_W-1:0] key;
        logic grid_job;
        logic resv_ok;
        slot_small_t fields;
        fields = slot_small_q[index];
        key = fields.deadline - now_i;
        grid_job = is_grid_job(fields.job_type, fields.extended_cp, fields.symbol);
        resv_ok = !grid_job ||
            (pair_free_any_i && (pdp_free_any_i || pdp_held(fields, pdp_busy_i, pdp_owner_i)));
        slot_key_q[index] <= key;
        slot_keyed_q[index] <= slot_valid_q[index] && !slot_leave[index];
        slot_overdue_q[index] <= key[CYCLE_W-1] || (key == '0);
        slot_stale_q[index] <= (cell_gen_i[cell_of(
            fields.carrier, fields.entry
        )] != fields.gen) && is_cell_job(
            fields.job_type
        );
        slot_eligible_q[index] <= slot_valid_q[index] && !slot_leave[index] &&
            resv_ok && !(is_capture_job(
            fields.job_type
        ) && cell_hold_i[cell_of(
            fields.carrier, fields.entry
        )]) && executor_ok(
            fields.job_type, fft_soon_i, reader_soon_i, cp_ready_i, chest_ready_i, pssgen_ready_i
        );
      end
    end
  end

  // comparator tree, four ways a stage
  // A key is deadline - now of the cycle before stage a, so the winner's deadline is still ahead
  // when its key exceeds the cycles it spent in stage a and the tree.
  localparam int unsigned TREE_AGE = 4;

  function automatic logic first_wins(logic first_eligible, logic [CYCLE_W-1:0] first_key,
                                      logic second_eligible, logic [CYCLE_W-1:0] second_key);
    return first_eligible && (!second_eligible || first_key <= second_key);
  endfunction

  // Every pair of the four is compared at once and the winner taken one-hot, so each tree level
  // holds one key compare, not two in series. The winner is the one that a pairwise pick of
  // 0 with 1, 2 with 3 and then the two winners gives.
  function automatic candidate_t pick4(candidate_t [3:0] four);
    logic [3:0][3:0] beats;
    logic [3:0] chosen;
    candidate_t winner;
    beats = '0;
    for (int first = 0; first < 4; first++) begin
      for (int second = first + 1; second < 4; second++) begin
        beats[first][second] = first_wins(four[first].eligible, four[first].key,
                                          four[second].eligible, four[second].key);
      end
    end
    winner = '0;
    for (int member = 0; member < 4; member++) begin
      chosen[member] = 1'b1;
      for (int other = 0; other < 4; other++) begin
        if (other > member) chosen[member] &= beats[member][other];
        if (other < member) chosen[member] &= !beats[other][member];
      end
      winner |= chosen[member] ? four[member] : '0;
    end
    return winner;
  endfunction

  candidate_t level_d;
  slot_rest_t winner_rest;
  candidate_t [15:0] level_b_q;
  candidate_t [3:0] level_c_q;
  candidate_t level_d_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_b_q <= '0;
      level_c_q <= '0;
      level_d_q <= '0;
    end else begin
      for (int group = 0; group < 16; group++) begin
        candidate_t [3:0] leaf;
        for (int member = 0; member < 4; member++) begin
          int unsigned index;
          index = group * 4 + member;
          leaf[member].slot = QUEUE_SLOT_W'(index);
          leaf[member].epoch = slot_epoch_q[index];
          leaf[member].eligible = slot_eligible_q[index] && slot_keyed_q[index] &&
              !slot_overdue_q[index] && !slot_stale_q[index];
          leaf[member].key = slot_key_q[index];
        end
        level_b_q[group] <= pick4(leaf);
      end
      for (int group = 0; group < 4; group++) begin
        level_c_q[group] <= pick4(level_b_q[4*group+:4]);
      end
      level_d_q <= level_d;
    end
  end

  // the winner's ram word is read as it enters the last register
  assign level_d = pick4(level_c_q);

  hoh_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(slot_rest_t))
  ) u_rest (
      .clk      (clk),
      .wr_en_i  (enq_valid_i && free_any),
      .wr_addr_i(free_slot),
      .wr_data_i(rest_of(enq_job_i)),
      .rd_en_i  (1'b1),
      .rd_addr_i(level_d.slot),
      .rd_data_o(winner_rest)
  );

  // final check against the live state
  hoh_job_t winner_job;
  slot_small_t winner_small;
  logic winner_fresh;
  logic winner_grid;
  logic winner_pdp_held;

  always_comb begin
    winner_small = slot_small_q[level_d_q.slot];
    winner_job = read_slot(winner_small, winner_rest);
    winner_grid = is_grid_job(winner_small.job_type, winner_small.extended_cp, winner_small.symbol);
    winner_pdp_held = pdp_held(winner_small, pdp_busy_i, pdp_owner_i);
    winner_fresh = level_d_q.eligible && slot_valid_q[level_d_q.slot] &&
        slot_epoch_q[level_d_q.slot] == level_d_q.epoch && level_d_q.key > TREE_AGE &&
        (cell_gen_i[cell_of(winner_small.carrier, winner_small.entry)] == winner_small.gen ||
        !is_cell_job(winner_small.job_type));
    start_valid_o = winner_fresh && executor_ok(winner_small.job_type, fft_free_i, reader_free_i,
                                                cp_ready_i, chest_ready_i, pssgen_ready_i) &&
        (!winner_grid || (pair_free_any_i && (pdp_free_any_i || winner_pdp_held))) &&
        !(soft_reset_i[winner_small.carrier] && is_cell_job(winner_small.job_type)) &&
        !(is_capture_job(winner_small.job_type) &&
          cell_hold_i[cell_of(winner_small.carrier, winner_small.entry)]);
    start_pdp_new_o = winner_grid && !winner_pdp_held;
    start_pdp_o = '0;
    for (int pdp = 0; pdp < NUM_PDP; pdp++) begin
      if (pdp_busy_i[pdp] && same_slot_owner(pdp_owner_i[pdp], job_owner(winner_job))) begin
        start_pdp_o = PDP_W'(pdp);
      end
    end
    start_job_o = winner_job;
    start_old_o = slot_old_q[level_d_q.slot];
  end

  // one removal a cycle, lowest slot first
  // The removal does not wait for the start decision. A started job was neither overdue nor
  // stale in stage a, because its tree key is TREE_AGE cycles older than the stage-a key and a
  // generation never returns within a cycle, so the two never pick one slot.
  logic remove_any;
  logic [QUEUE_SLOT_W-1:0] remove_slot;

  always_comb begin
    remove_any  = 1'b0;
    remove_slot = '0;
    for (int index = DEPTH - 1; index >= 0; index--) begin
      if (slot_keyed_q[index] && slot_valid_q[index] &&
          (slot_overdue_q[index] || slot_stale_q[index])) begin
        remove_any  = 1'b1;
        remove_slot = QUEUE_SLOT_W'(index);
      end
    end
  end

  always_comb begin
    slot_leave = '0;
    slot_enter = '0;
    for (int index = 0; index < DEPTH; index++) begin
      if (is_cell_job(slot_small_q[index].job_type) && soft_reset_i[slot_small_q[index].carrier])
        slot_leave[index] = slot_valid_q[index];
    end
    if (start_valid_o) slot_leave[level_d_q.slot] = 1'b1;
    if (remove_any) slot_leave[remove_slot] = 1'b1;
    if (enq_valid_i && free_any) slot_enter[free_slot] = 1'b1;
  end

  // storage update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      slot_epoch_q <= '0;
    end else begin
      for (int index = 0; index < DEPTH; index++) begin
        if (slot_enter[index]) begin
          slot_valid_q[index] <= 1'b1;
          slot_epoch_q[index] <= !slot_epoch_q[index];
        end else if (slot_leave[index]) begin
          slot_valid_q[index] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < DEPTH; index++) begin
      if (slot_enter[index]) begin
        slot_small_q[index] <= fields_of(enq_job_i);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_old_q <= '0;
    end else begin
      for (int index = 0; index < DEPTH; index++) begin
        if (slot_enter[index]) begin
          slot_old_q[index] <= enq_old_i;
        end else if (mark_old_i[cell_of(
                slot_small_q[index].carrier, slot_small_q[index].entry
            )]) begin
          slot_old_q[index] <= 1'b1;
        end
      end
    end
  end

  // removal report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_valid_o <= 1'b0;
      drop_silent_o <= 1'b0;
      drop_job_o <= '0;
    end else begin
      drop_valid_o <= remove_any && !soft_reset_i[slot_small_q[remove_slot].carrier];
      if (remove_any) begin
        drop_silent_o <= slot_stale_q[remove_slot];
        drop_job_o <= read_slot(slot_small_q[remove_slot], '0);
      end
    end
  end

  // counts, one cycle behind the slots
  // Each count is an adder tree over the slot flags, because a running count over 64 slots is
  // a chain far longer than one cycle.
  function automatic logic [QUEUE_SLOT_W:0] count_set(logic [DEPTH-1:0] flags);
    logic [QUEUE_SLOT_W:0] level[DEPTH];
    for (int index = 0; index < DEPTH; index++) level[index] = (QUEUE_SLOT_W + 1)'(flags[index]);
    for (int width = DEPTH / 2; width >= 1; width = width / 2) begin
      for (int index = 0; index < width; index++) begin
        level[index] = level[2*index] + level[2*index+1];
      end
    end
    return level[0];
  endfunction

  logic [DEPTH-1:0] grid_flags;
  logic [DEPTH-1:0] confirm_flags;
  logic [NUM_CELLS-1:0] old_flags;

  always_comb begin
    for (int index = 0; index < DEPTH; index++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      slot_small_t fields;
      /* verilator lint_on UNUSEDSIGNAL */
      fields = slot_small_q[index];
      grid_flags[index] = slot_valid_q[index] &&
          is_grid_job(fields.job_type, fields.extended_cp, fields.symbol);
      confirm_flags[index] = slot_valid_q[index] && is_confirm_job(fields.job_type);
    end
    old_flags = '0;
    for (int index = 0; index < DEPTH; index++) begin
      if (slot_valid_q[index] && slot_old_q[index] && is_capture_job(
              slot_small_q[index].job_type
          )) begin
        old_flags[cell_of(slot_small_q[index].carrier, slot_small_q[index].entry)] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_o <= '0;
      grid_jobs_o <= '0;
      confirm_jobs_o <= '0;
      old_jobs_o <= '0;
    end else begin
      occupancy_o <= count_set(slot_valid_q);
      grid_jobs_o <= count_set(grid_flags);
      confirm_jobs_o <= count_set(confirm_flags);
      old_jobs_o <= old_flags;
    end
  end

endmodule
