// the shared tag, job and element structs are read only in part here
/* verilator lint_off UNUSEDSIGNAL */
module hoh_chan_slot
  import hoh_pkg::*;
  import hoh_sched_pkg::hoh_drop_t;
  import hoh_chan_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 2,
    parameter int unsigned NUM_ENTRIES = 8,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CARRIERS-1:0] soft_reset_i,
    input hoh_cell_cfg_t [NUM_CELLS-1:0] cell_cfg_i,

    input logic               store_summary_valid_i,
    input hoh_chan_summary_t  store_summary_i,
    input logic               pdp_done_valid_i,
    input hoh_chan_cir_done_t pdp_done_i,
    input logic               sched_drop_valid_i,
    input hoh_drop_t          sched_drop_i,

    output logic           slot_valid_o,
    input  logic           slot_ready_i,
    output hoh_chan_slot_t slot_o,
    output logic           slot_overflow_o,
    output logic           slot_overwrite_o
);

  localparam int unsigned NUM_CONTEXTS = 2 * NUM_CELLS;
  localparam int unsigned CONTEXT_W = $clog2(NUM_CONTEXTS);
  localparam int unsigned EVENT_DEPTH = 4;

  typedef enum logic [1:0] {
    EVENT_SUMMARY,
    EVENT_CIR,
    EVENT_DROP_FORWARD,
    EVENT_DROP_CIR
  } event_kind_e;

  typedef struct packed {
    event_kind_e       kind;
    hoh_chan_summary_t summary;
    logic              bad;
  } event_t;

  // one event a cycle from three queues
  logic [2:0][$clog2(EVENT_DEPTH+1)-1:0] unused_level;
  event_t [2:0] event_in;
  logic [2:0] event_push;
  logic [2:0] event_ready;
  logic [2:0] event_valid;
  logic [2:0] event_pop;
  event_t [2:0] event_head;

  always_comb begin
    event_in = '0;
    event_push[0] = store_summary_valid_i;
    event_in[0].kind = EVENT_SUMMARY;
    event_in[0].summary = store_summary_i;

    event_push[1] = pdp_done_valid_i;
    event_in[1].kind = EVENT_CIR;
    event_in[1].summary.job.carrier = pdp_done_i.carrier;
    event_in[1].summary.job.entry = pdp_done_i.entry;
    event_in[1].summary.job.gen = pdp_done_i.gen;
    event_in[1].summary.job.slot = pdp_done_i.slot;
    event_in[1].bad = pdp_done_i.bad;

    event_push[2] = sched_drop_valid_i && (sched_drop_i.job_type == JOB_CIR ||
        ((sched_drop_i.job_type inside {JOB_TRACK, JOB_DATA}) &&
         sched_drop_i.gen == cell_cfg_i[sched_drop_i.carrier*NUM_ENTRIES+32'(sched_drop_i.entry)].gen &&
         is_reference_symbol(
      cell_cfg_i[sched_drop_i.carrier*NUM_ENTRIES+32'(sched_drop_i.entry)].extended_cp,
      sched_drop_i.symbol
    )));
    event_in[2].kind = sched_drop_i.job_type == JOB_CIR ? EVENT_DROP_CIR : EVENT_DROP_FORWARD;
    event_in[2].summary.job.carrier = sched_drop_i.carrier;
    event_in[2].summary.job.antenna = sched_drop_i.antenna;
    event_in[2].summary.job.entry = sched_drop_i.entry;
    event_in[2].summary.job.gen = sched_drop_i.gen;
    event_in[2].summary.job.slot = sched_drop_i.slot;
    event_in[2].summary.job.second = sched_drop_i.symbol != '0;
    event_in[2].bad = 1'b1;
  end

  for (genvar source = 0; source < 3; source++) begin : g_events
    hoh_fifo #(
        .WIDTH($bits(event_t)),
        .DEPTH(EVENT_DEPTH)
    ) u_events (
        .clk        (clk),
        .rst_n      (rst_n),
        .clear_i    (1'b0),
        .in_valid_i (event_push[source]),
        .in_ready_o (event_ready[source]),
        .in_data_i  (event_in[source]),
        .out_valid_o(event_valid[source]),
        .out_ready_i(event_pop[source]),
        .out_data_o (event_head[source]),
        .level_o    (unused_level[source])
    );
  end

  logic   event_take;
  logic   event_load;
  logic   event_conflict;
  logic   middle_valid_q;
  logic   middle_move;
  event_t event_middle;
  logic   event_valid_q;
  event_t event_now;
  event_t event_pick;
  logic   stale_release;
  logic   output_free;
  logic   event_blocked;

  // An event is read, aligned and applied in three cycles: the chosen head with its context's
  // sums, the sums aligned to the larger exponent, and the add. Only one event of a context is
  // in flight, so each reads the sums that the one before it wrote.
  always_comb begin
    event_pop  = '0;
    event_pick = event_head[0];
    if (event_valid[2]) begin
      event_pick = event_head[2];
    end else if (event_valid[1]) begin
      event_pick = event_head[1];
    end
    // a stale symbol-4 result hands its pdp buffer back, and waits for the output to do so
    event_take  = event_valid_q && !event_blocked && (!stale_release || output_free);
    middle_move = middle_valid_q && (!event_valid_q || event_take);
    event_load  = (|event_valid) && (!middle_valid_q || middle_move) && !event_conflict;
    if (event_load) begin
      if (event_valid[2]) event_pop[2] = 1'b1;
      else if (event_valid[1]) event_pop[1] = 1'b1;
      else event_pop[0] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      middle_valid_q <= 1'b0;
      event_valid_q  <= 1'b0;
    end else begin
      if (event_load) middle_valid_q <= 1'b1;
      else if (middle_move) middle_valid_q <= 1'b0;
      if (middle_move) event_valid_q <= 1'b1;
      else if (event_take) event_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (event_load) event_middle <= event_pick;
    if (middle_move) event_now <= event_middle;
  end

  // contexts, one per cell_index and slot parity
  logic      [NUM_CONTEXTS-1:0]                               active_q;
  logic      [NUM_CONTEXTS-1:0]                               sent_q;
  logic      [NUM_CONTEXTS-1:0][ GEN_W-1:0]                   gen_q;
  logic      [NUM_CONTEXTS-1:0][SLOT_W-1:0]                   slot_q;
  hoh_bw_e   [NUM_CONTEXTS-1:0]                               bw_q;
  logic      [NUM_CONTEXTS-1:0][       3:0]                   seen_q;
  logic      [NUM_CONTEXTS-1:0]                               invalid_q;
  logic      [NUM_CONTEXTS-1:0]                               dropped_q;
  logic      [NUM_CONTEXTS-1:0][       1:0]                   built_q;
  logic      [NUM_CONTEXTS-1:0]                               pdp_valid_q;
  logic      [NUM_CONTEXTS-1:0][ PDP_W-1:0]                   pdp_q;
  logic      [NUM_CONTEXTS-1:0][       2:0]                   cirs_q;
  logic      [NUM_CONTEXTS-1:0]                               cir_bad_q;
  logic      [NUM_CONTEXTS-1:0][PARAM_SET_W-1:0]              param_set_q;
  logic      [NUM_CONTEXTS-1:0][       1:0][       ACC_W-1:0] fll_re_q;
  logic      [NUM_CONTEXTS-1:0][       1:0][       ACC_W-1:0] fll_im_q;
  hoh_xexp_t [NUM_CONTEXTS-1:0][       1:0]                   fll_exponent_q;
  logic      [NUM_CONTEXTS-1:0][       1:0][             1:0] fll_count_q;
  logic      [NUM_CONTEXTS-1:0][       1:0][SPAN_UNITS_W-1:0] span_q;
  logic      [NUM_CONTEXTS-1:0][ ACC_W-1:0]                   power_q;
  hoh_xexp_t [NUM_CONTEXTS-1:0]                               power_exponent_q;
  logic      [NUM_CONTEXTS-1:0]                               power_seen_q;
  logic      [NUM_CONTEXTS-1:0][ ACC_W-1:0]                   difference_q;
  hoh_xexp_t [NUM_CONTEXTS-1:0]                               difference_exponent_q;

  function automatic logic [CONTEXT_W-1:0] context_of(
      logic [CARRIER_W-1:0] carrier, logic [ENTRY_W-1:0] entry, logic [SLOT_W-1:0] slot);
    return CONTEXT_W'((carrier * NUM_ENTRIES + 32'(entry)) * 2 + 32'(slot[0]));
  endfunction

  // the two values of an aligned sum, the larger exponent's value first, and that exponent
  typedef struct packed {
    hoh_xexp_t        exponent;
    logic [ACC_W-1:0] larger;
    logic [ACC_W-1:0] shifted;
  } aligned_t;

  function automatic aligned_t align(logic [ACC_W-1:0] a, hoh_xexp_t a_exp, logic [ACC_W-1:0] b,
                                     hoh_xexp_t b_exp, logic is_signed);
    aligned_t result;
    hoh_xexp_t difference;
    logic [4:0] shift;
    if (a_exp >= b_exp) begin
      difference = a_exp - b_exp;
      shift = difference > 31 ? 5'd31 : 5'(difference);
      result.larger = a;
      result.shifted = is_signed ? unsigned'($signed(b) >>> shift) : b >> shift;
      result.exponent = a_exp;
    end else begin
      difference = b_exp - a_exp;
      shift = difference > 31 ? 5'd31 : 5'(difference);
      result.larger = b;
      result.shifted = is_signed ? unsigned'($signed(a) >>> shift) : a >> shift;
      result.exponent = b_exp;
    end
    return result;
  endfunction

  // event applied to its ctx
  logic [CONTEXT_W-1:0] event_context;
  logic [CONTEXT_W-1:0] pick_context;
  logic                 event_stale;
  logic                 event_fresh;
  logic [NUM_CELLS-1:0] cell_stale;

  always_comb begin
    hoh_chan_job_t job;
    job = event_now.summary.job;
    event_context = context_of(job.carrier, job.entry, job.slot);
    event_stale = job.gen != cell_cfg_i[job.carrier * NUM_ENTRIES + 32'(job.entry)].gen ||
        soft_reset_i[job.carrier];
    event_fresh = !active_q[event_context] || gen_q[event_context] != job.gen ||
        slot_q[event_context] != job.slot;
    for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
      cell_stale[cell_index] = soft_reset_i[cell_index/NUM_ENTRIES];
    end
  end

  logic [CONTEXT_W-1:0] middle_context;

  always_comb begin
    hoh_chan_job_t job;
    job = event_pick.summary.job;
    pick_context = context_of(job.carrier, job.entry, job.slot);
    job = event_middle.summary.job;
    middle_context = context_of(job.carrier, job.entry, job.slot);
    event_conflict = (middle_valid_q && pick_context == middle_context) ||
        (event_valid_q && pick_context == event_context);
  end

  // context sums read with the chosen event, then aligned
  logic      [ACC_W-1:0] middle_fll_re_q;
  logic      [ACC_W-1:0] middle_fll_im_q;
  hoh_xexp_t             middle_fll_exponent_q;
  logic      [ACC_W-1:0] middle_power_q;
  hoh_xexp_t             middle_power_exponent_q;
  logic      [ACC_W-1:0] middle_difference_q;
  hoh_xexp_t             middle_difference_exponent_q;
  logic      [ACC_W-1:0] fll_re_next;
  logic      [ACC_W-1:0] fll_im_next;
  hoh_xexp_t             fll_exponent_next;
  logic      [ACC_W-1:0] power_next;
  hoh_xexp_t             power_exponent_next;
  logic      [ACC_W-1:0] difference_next;
  hoh_xexp_t             difference_exponent_next;
  aligned_t              aligned_fll_re_q;
  aligned_t              aligned_fll_im_q;
  aligned_t              aligned_power_q;
  aligned_t              aligned_difference_q;

  always_ff @(posedge clk) begin
    if (event_load) begin
      logic symbol;
      symbol = event_pick.summary.job.second;
      middle_fll_re_q <= fll_re_q[pick_context][symbol];
      middle_fll_im_q <= fll_im_q[pick_context][symbol];
      middle_fll_exponent_q <= fll_exponent_q[pick_context][symbol];
      middle_power_q <= power_q[pick_context];
      middle_power_exponent_q <= power_exponent_q[pick_context];
      middle_difference_q <= difference_q[pick_context];
      middle_difference_exponent_q <= difference_exponent_q[pick_context];
    end
  end

  always_ff @(posedge clk) begin
    if (middle_move) begin
      hoh_chan_summary_t summary;
      summary = event_middle.summary;
      aligned_fll_re_q <= align(
          middle_fll_re_q, middle_fll_exponent_q, summary.fll_re, summary.fll_exponent, 1'b1
      );
      aligned_fll_im_q <= align(
          middle_fll_im_q, middle_fll_exponent_q, summary.fll_im, summary.fll_exponent, 1'b1
      );
      aligned_power_q <= align(
          middle_power_q, middle_power_exponent_q, summary.power, summary.power_exponent, 1'b0
      );
      aligned_difference_q <= align(
          middle_difference_q,
          middle_difference_exponent_q,
          summary.difference,
          summary.difference_exponent,
          1'b0
      );
    end
  end

  // new sums of the event's context
  logic event_apply;

  assign event_apply = event_take && !event_stale &&
      !(event_fresh && (event_now.kind inside {EVENT_CIR, EVENT_DROP_CIR}));

  always_comb begin
    hoh_chan_summary_t summary;
    summary = event_now.summary;
    if (event_fresh || fll_count_q[event_context][summary.job.second] == '0) begin
      fll_re_next = summary.fll_re;
      fll_im_next = summary.fll_im;
      fll_exponent_next = summary.fll_exponent;
    end else begin
      fll_re_next = aligned_fll_re_q.larger + aligned_fll_re_q.shifted;
      fll_im_next = aligned_fll_im_q.larger + aligned_fll_im_q.shifted;
      fll_exponent_next = aligned_fll_re_q.exponent;
    end
    if (event_fresh || !power_seen_q[event_context]) begin
      power_next = summary.power;
      power_exponent_next = summary.power_exponent;
      difference_next = summary.difference;
      difference_exponent_next = summary.difference_exponent;
    end else begin
      power_next = aligned_power_q.larger + aligned_power_q.shifted;
      power_exponent_next = aligned_power_q.exponent;
      difference_next = aligned_difference_q.larger + aligned_difference_q.shifted;
      difference_exponent_next = aligned_difference_q.exponent;
    end
  end

  // One release per stale slot, although both antennas carry the buffer. A slot that its
  // context already holds releases the buffer when the context is discarded, so a stale result
  // of that slot releases nothing.
  logic [        NUM_CELLS-1:0]             memo_valid_q;
  logic [        NUM_CELLS-1:0][SLOT_W-1:0] memo_slot_q;
  logic [        NUM_CELLS-1:0][ GEN_W-1:0] memo_gen_q;
  logic [$clog2(NUM_CELLS)-1:0]             event_cell;
  logic                                     context_holds;

  always_comb begin
    hoh_chan_job_t job;
    job = event_now.summary.job;
    event_cell = ($clog2(NUM_CELLS))'(job.carrier * NUM_ENTRIES + 32'(job.entry));
    context_holds = active_q[event_context] && pdp_valid_q[event_context] &&
        gen_q[event_context] == job.gen && slot_q[event_context] == job.slot;
    stale_release = event_valid_q && event_stale && event_now.kind == EVENT_SUMMARY &&
        job.second && job.pdp_valid && !context_holds &&
        !(memo_valid_q[event_cell] && memo_slot_q[event_cell] == job.slot &&
          memo_gen_q[event_cell] == job.gen);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      memo_valid_q <= '0;
      memo_slot_q  <= '0;
      memo_gen_q   <= '0;
    end else if (event_take && stale_release) begin
      memo_valid_q[event_cell] <= 1'b1;
      memo_slot_q[event_cell]  <= event_now.summary.job.slot;
      memo_gen_q[event_cell]   <= event_now.summary.job.gen;
    end
  end

  assign slot_overwrite_o = event_take && !event_stale && event_fresh && active_q[event_context] &&
      !sent_q[event_context] && !(event_now.kind inside {EVENT_CIR, EVENT_DROP_CIR});
  assign slot_overflow_o = |(event_push & ~event_ready);

  // hand-over choice
  // A context that the current event writes is left out of the choice for that cycle, so the
  // context read of the next cycle never sees a half-applied event.
  logic [NUM_CONTEXTS-1:0] complete;
  logic [NUM_CONTEXTS-1:0] stale;
  logic [NUM_CONTEXTS-1:0] written;
  logic                    handover;
  logic [   CONTEXT_W-1:0] handover_context;
  logic                    handover_discard;

  always_comb begin
    written = '0;
    if (event_take) written[event_context] = 1'b1;
    for (int ctx = 0; ctx < NUM_CONTEXTS; ctx++) begin
      int unsigned cell_index;
      cell_index = ctx / 2;
      stale[ctx] = active_q[ctx] && !sent_q[ctx] && !written[ctx] &&
          gen_q[ctx] != cell_cfg_i[cell_index].gen;
      complete[ctx] = active_q[ctx] && !sent_q[ctx] && !written[ctx] && seen_q[ctx][2] &&
          seen_q[ctx][3] &&
          cirs_q[ctx] == 3'(2 * (32'(built_q[ctx][0]) + 32'(built_q[ctx][1])));
    end
    handover = 1'b0;
    handover_context = '0;
    handover_discard = 1'b0;
    for (int ctx = NUM_CONTEXTS - 1; ctx >= 0; ctx--) begin
      if (complete[ctx] || stale[ctx]) begin
        handover = 1'b1;
        handover_context = CONTEXT_W'(ctx);
        handover_discard = stale[ctx];
      end
    end
  end

  // Each context's order and shift of its two frequency sums are registered from its exponents,
  // so the context read only selects them. An event's write is left out of that cycle's choice,
  // so they are current by the read.
  logic [NUM_CONTEXTS-1:0]      fll_first_larger_q;
  logic [NUM_CONTEXTS-1:0][4:0] fll_shift_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fll_first_larger_q <= '0;
      fll_shift_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CONTEXTS; ctx++) begin
        logic first_larger;
        hoh_xexp_t difference;
        first_larger = fll_exponent_q[ctx][0] >= fll_exponent_q[ctx][1];
        difference = first_larger ? fll_exponent_q[ctx][0] - fll_exponent_q[ctx][1] :
            fll_exponent_q[ctx][1] - fll_exponent_q[ctx][0];
        fll_first_larger_q[ctx] <= first_larger;
        fll_shift_q[ctx] <= difference > 31 ? 5'd31 : 5'(difference);
      end
    end
  end

  function automatic aligned_t align_known(logic [ACC_W-1:0] a, hoh_xexp_t a_exp,
                                           logic [ACC_W-1:0] b, hoh_xexp_t b_exp, logic a_larger,
                                           logic [4:0] shift);
    aligned_t result;
    result.larger   = a_larger ? a : b;
    result.shifted  = unsigned'($signed(a_larger ? b : a) >>> shift);
    result.exponent = a_larger ? a_exp : b_exp;
    return result;
  endfunction

  // hand-over pipeline: choice, context read, output
  logic                           choice_valid_q;
  logic           [CONTEXT_W-1:0] choice_context_q;
  logic                           choice_discard_q;
  logic                           read_valid_q;
  hoh_chan_slot_t                 read_slot_q;
  logic                           read_both_q;
  aligned_t                       read_fll_re_q;
  aligned_t                       read_fll_im_q;
  logic                           output_open;
  logic                           read_move;
  logic                           read_load;
  logic                           choice_load;

  assign output_open = !slot_valid_o || slot_ready_i;
  assign read_move = read_valid_q && output_open;
  assign read_load = choice_valid_q && (!read_valid_q || read_move);
  assign choice_load = handover && (!choice_valid_q || read_load);
  assign output_free = !choice_valid_q && !read_valid_q && output_open;
  assign event_blocked = choice_valid_q && event_context == choice_context_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      choice_valid_q <= 1'b0;
      choice_context_q <= '0;
      choice_discard_q <= 1'b0;
      read_valid_q <= 1'b0;
    end else begin
      if (choice_load) begin
        choice_valid_q   <= 1'b1;
        choice_context_q <= handover_context;
        choice_discard_q <= handover_discard;
      end else if (read_load) begin
        choice_valid_q <= 1'b0;
      end
      if (read_load) read_valid_q <= 1'b1;
      else if (read_move) read_valid_q <= 1'b0;
    end
  end

  // context read, with the two symbols' frequency sums aligned for the output add
  always_ff @(posedge clk) begin
    if (read_load) begin
      logic [CONTEXT_W-1:0] ctx;
      logic [1:0] use_symbol;
      logic measured;
      ctx = choice_context_q;
      use_symbol[0] = fll_count_q[ctx][0] == 2'd2;
      use_symbol[1] = fll_count_q[ctx][1] == 2'd2;
      measured = seen_q[ctx] == 4'hf && !invalid_q[ctx] && !dropped_q[ctx] &&
          built_q[ctx] == 2'b11 && !cir_bad_q[ctx] && pdp_valid_q[ctx];
      read_both_q <= use_symbol == 2'b11;
      read_fll_re_q <= align_known(
          $signed(
              fll_re_q[ctx][0]
          ) >>> 1,
          fll_exponent_q[ctx][0],
          $signed(
              fll_re_q[ctx][1]
          ) >>> 1,
          fll_exponent_q[ctx][1],
          fll_first_larger_q[ctx],
          fll_shift_q[ctx]
      );
      read_fll_im_q <= align_known(
          $signed(
              fll_im_q[ctx][0]
          ) >>> 1,
          fll_exponent_q[ctx][0],
          $signed(
              fll_im_q[ctx][1]
          ) >>> 1,
          fll_exponent_q[ctx][1],
          fll_first_larger_q[ctx],
          fll_shift_q[ctx]
      );
      read_slot_q.carrier <= CARRIER_W'(32'(ctx) / (2 * NUM_ENTRIES));
      read_slot_q.entry <= ENTRY_W'((32'(ctx) / 2) % NUM_ENTRIES);
      read_slot_q.bw <= bw_q[ctx];
      read_slot_q.gen <= gen_q[ctx];
      read_slot_q.slot <= slot_q[ctx];
      read_slot_q.discard <= choice_discard_q;
      read_slot_q.measured <= measured;
      read_slot_q.param_set <= param_set_q[ctx];
      read_slot_q.invalid <= invalid_q[ctx] || seen_q[ctx] != 4'hf;
      read_slot_q.dropped <= dropped_q[ctx] || cir_bad_q[ctx];
      read_slot_q.pdp_valid <= pdp_valid_q[ctx];
      read_slot_q.pdp <= pdp_q[ctx];
      read_slot_q.freq_valid <= measured && (|use_symbol);
      if (use_symbol == 2'b11) begin
        read_slot_q.fll_re <= fll_re_q[ctx][0];
        read_slot_q.fll_im <= fll_im_q[ctx][0];
        read_slot_q.span <= SPAN_UNITS_W'(((SPAN_UNITS_W + 1)'(span_q[ctx][0]) +
                                           (SPAN_UNITS_W + 1)'(span_q[ctx][1])) >> 1);
      end else if (use_symbol[1]) begin
        read_slot_q.fll_re <= fll_re_q[ctx][1];
        read_slot_q.fll_im <= fll_im_q[ctx][1];
        read_slot_q.span   <= span_q[ctx][1];
      end else begin
        read_slot_q.fll_re <= fll_re_q[ctx][0];
        read_slot_q.fll_im <= fll_im_q[ctx][0];
        read_slot_q.span   <= span_q[ctx][0];
      end
      read_slot_q.power <= power_q[ctx];
      read_slot_q.power_exponent <= power_exponent_q[ctx];
      read_slot_q.difference <= difference_q[ctx];
      read_slot_q.difference_exponent <= difference_exponent_q[ctx];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
      sent_q <= '0;
      gen_q <= '0;
      slot_q <= '0;
      bw_q <= '0;
      seen_q <= '0;
      invalid_q <= '0;
      dropped_q <= '0;
      built_q <= '0;
      pdp_valid_q <= '0;
      pdp_q <= '0;
      cirs_q <= '0;
      cir_bad_q <= '0;
      param_set_q <= '0;
      fll_re_q <= '0;
      fll_im_q <= '0;
      fll_exponent_q <= '0;
      fll_count_q <= '0;
      span_q <= '0;
      power_q <= '0;
      power_exponent_q <= '0;
      power_seen_q <= '0;
      difference_q <= '0;
      difference_exponent_q <= '0;
    end else begin
      // a cir result or drop never opens a slot, so a late one after a reset is ignored
      if (event_apply) begin
        hoh_chan_summary_t summary;
        logic [CONTEXT_W-1:0] ctx;
        logic [1:0] index;
        logic symbol;
        summary = event_now.summary;
        ctx = event_context;
        symbol = summary.job.second;
        index = {summary.job.second, summary.job.antenna};
        if (event_fresh) begin
          active_q[ctx] <= 1'b1;
          sent_q[ctx] <= 1'b0;
          gen_q[ctx] <= summary.job.gen;
          slot_q[ctx] <= summary.job.slot;
          seen_q[ctx] <= '0;
          invalid_q[ctx] <= 1'b0;
          dropped_q[ctx] <= 1'b0;
          built_q[ctx] <= '0;
          pdp_valid_q[ctx] <= 1'b0;
          cirs_q[ctx] <= '0;
          cir_bad_q[ctx] <= 1'b0;
          fll_count_q[ctx] <= '0;
          power_seen_q[ctx] <= 1'b0;
        end
        case (event_now.kind)
          EVENT_SUMMARY: begin
            param_set_q[ctx] <= summary.job.param_set;
            bw_q[ctx] <= summary.job.bw;
            seen_q[ctx][index] <= 1'b1;
            if (event_fresh) seen_q[ctx] <= 4'(1) << index;
            if (summary.job.invalid) invalid_q[ctx] <= 1'b1;
            if (symbol) built_q[ctx][summary.job.antenna] <= summary.built;
            if (summary.job.pdp_valid) begin
              pdp_valid_q[ctx] <= 1'b1;
              pdp_q[ctx] <= summary.job.pdp;
            end
            if (summary.paired) begin
              fll_re_q[ctx][symbol] <= fll_re_next;
              fll_im_q[ctx][symbol] <= fll_im_next;
              fll_exponent_q[ctx][symbol] <= fll_exponent_next;
              fll_count_q[ctx][symbol] <= (event_fresh ? 2'd0 : fll_count_q[ctx][symbol]) + 2'd1;
              span_q[ctx][symbol] <= summary.span;
            end
            if (!summary.job.invalid) begin
              power_q[ctx] <= power_next;
              power_exponent_q[ctx] <= power_exponent_next;
              difference_q[ctx] <= difference_next;
              difference_exponent_q[ctx] <= difference_exponent_next;
              power_seen_q[ctx] <= 1'b1;
            end
          end
          EVENT_CIR: begin
            cirs_q[ctx] <= (event_fresh ? 3'd0 : cirs_q[ctx]) + 3'd1;
            if (event_now.bad) cir_bad_q[ctx] <= 1'b1;
          end
          EVENT_DROP_FORWARD: begin
            seen_q[ctx][index] <= 1'b1;
            if (event_fresh) seen_q[ctx] <= 4'(1) << index;
            dropped_q[ctx] <= 1'b1;
            if (symbol) built_q[ctx][summary.job.antenna] <= 1'b0;
          end
          default: begin
            cirs_q[ctx] <= (event_fresh ? 3'd0 : cirs_q[ctx]) + 3'd1;
            cir_bad_q[ctx] <= 1'b1;
            dropped_q[ctx] <= 1'b1;
          end
        endcase
      end

      if (choice_load) sent_q[handover_context] <= 1'b1;

      for (int ctx = 0; ctx < NUM_CONTEXTS; ctx++) begin
        if (cell_stale[ctx/2]) active_q[ctx] <= 1'b0;
      end
    end
  end

  // slot output, the hand-over or a stale release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_o <= 1'b0;
      slot_o <= '0;
    end else begin
      if (read_move) begin
        slot_valid_o <= 1'b1;
        slot_o <= read_slot_q;
        if (read_both_q) begin
          slot_o.fll_re <= read_fll_re_q.larger + read_fll_re_q.shifted;
          slot_o.fll_im <= read_fll_im_q.larger + read_fll_im_q.shifted;
        end
      end else if (event_take && stale_release) begin
        slot_valid_o <= 1'b1;
        slot_o <= '0;
        slot_o.carrier <= event_now.summary.job.carrier;
        slot_o.entry <= event_now.summary.job.entry;
        slot_o.gen <= event_now.summary.job.gen;
        slot_o.slot <= event_now.summary.job.slot;
        slot_o.discard <= 1'b1;
        slot_o.pdp_valid <= 1'b1;
        slot_o.pdp <= event_now.summary.job.pdp;
      end else if (slot_ready_i) begin
        slot_valid_o <= 1'b0;
      end
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
