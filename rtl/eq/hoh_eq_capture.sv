module hoh_eq_capture
  import hoh_pkg::*;
  import hoh_sched_pkg::hoh_drop_t;
  import hoh_chan_pkg::hoh_chan_ls_t;
  import hoh_eq_pkg::*;
  import hoh_eq_tables_pkg::*;
#(
    parameter logic [ENTRY_W-1:0] SERVING_ENTRY = '0
) (
    input logic clk,
    input logic rst_n,
    input logic soft_reset_i,

    // verilator lint_off UNUSEDSIGNAL
    input hoh_cell_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input hoh_bw_e       bw_i,

    input logic           post_elem_valid_i,
    input hoh_elem_beat_t post_elem_beat_i,
    input logic           ls_valid_i,
    input hoh_chan_ls_t   ls_i,
    input logic           drop_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input hoh_drop_t      drop_i,
    // verilator lint_on UNUSEDSIGNAL

    // symbol buffer writes, one bank per resource-element parity
    output logic [1:0]                  data_wr_en_o,
    output logic [1:0][BUF_W-1:0]       data_wr_buffer_o,
    output logic [1:0][DATA_ADDR_W-1:0] data_wr_addr_o,
    output hoh_cplx_t [1:0]             data_wr_data_o,

    // pilot store writes, bank {antenna, port, parity}
    output logic                    pilot_wr_en_o,
    output logic [2:0]              pilot_wr_bank_o,
    output logic [PILOT_ADDR_W-1:0] pilot_wr_addr_o,
    output hoh_cplx_t               pilot_wr_data_o,

    output hoh_eq_exp_t [NUM_BUFS-1:0][1:0] data_exp_o,
    output hoh_eq_pbuf_t [NUM_PBUFS-1:0]    pbuf_o,

    output logic        job_valid_o,
    input  logic        job_ready_i,
    output hoh_eq_job_t job_o,

    input logic        reader_active_i,
    // verilator lint_off UNUSEDSIGNAL
    input hoh_eq_job_t reader_job_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic        reader_done_i,

    // sinr taken by each pilot buffer as it completes
    input  hoh_eq_sinr_hist_t sinr_hist_i,
    output logic              sinr_settle_o,

    output logic discard_o
);

  localparam int unsigned JOB_SLOTS = 8;
  localparam int unsigned QUEUE_W = 3;
  localparam int unsigned HELD_DEPTH = 4;
  localparam int unsigned HELD_W = 2;

  typedef enum logic [1:0] {
    FLUSH_INTERP,
    FLUSH_LAST,
    FLUSH_FOLLOWING
  } flush_mode_e;

  typedef struct packed {
    logic                valid;
    logic [SLOT_W-1:0]   slot;
    logic [SYMBOL_W-1:0] symbol;
    logic [BUF_W-1:0]    buffer;
    logic                reference_symbol;
    logic [1:0]          done;
    logic                invalid;
    logic                discard;
  } open_t;

  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
    logic [SYMBOL_W-1:0] symbol;
    logic              second;
    logic [PBUF_W-1:0] pbuf;
    logic [BUF_W-1:0]  buffer;
    logic [1:0]        ls_done;
    logic              invalid;
    logic              failed;
  } ref_t;

  typedef struct packed {
    logic [BUF_W-1:0]    buffer;
    logic [SLOT_W-1:0]   slot;
    logic [SYMBOL_W-1:0] symbol;
    logic                invalid;
  } held_t;

  logic clear;
  logic [GEN_W-1:0] gen_q;

  assign clear = soft_reset_i || cfg_i.state != CELL_TRACK || cfg_i.gen != gen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) gen_q <= '0;
    else gen_q <= cfg_i.gen;
  end

  // reference symbol positions
  // The prefix and mask are passed as arguments, because simulation does not evaluate a
  // continuous assignment again when only a signal read inside its function changes.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [SYMBOL_W-1:0] second_reference(logic extended);
    return extended ? SYMBOL_W'(3) : SYMBOL_W'(4);
  endfunction

  function automatic logic is_reference(logic [SYMBOL_W-1:0] symbol, logic extended);
    return symbol == '0 || symbol == second_reference(extended);
  endfunction

  function automatic logic [SLOT_W+SYMBOL_W-1:0] next_reference(logic [SLOT_W-1:0] slot,
                                                               logic [SYMBOL_W-1:0] symbol,
                                                               logic extended);
    if (symbol < second_reference(extended)) return {slot, second_reference(extended)};
    return {slot == SLOT_W'(19) ? SLOT_W'(0) : slot + SLOT_W'(1), SYMBOL_W'(0)};
  endfunction

  // the reference symbol before a reference symbol
  function automatic logic [SLOT_W+SYMBOL_W-1:0] previous_reference(logic [SLOT_W-1:0] slot,
                                                                   logic [SYMBOL_W-1:0] symbol,
                                                                   logic extended);
    if (symbol != '0) return {slot, SYMBOL_W'(0)};
    return {slot == '0 ? SLOT_W'(19) : slot - SLOT_W'(1), second_reference(extended)};
  endfunction

  function automatic logic next_reference_masked(logic [SLOT_W-1:0] slot,
                                                 logic [SYMBOL_W-1:0] symbol, logic extended,
                                                 logic [9:0] dl_mask);
    logic [SLOT_W-1:0] next_slot;
    logic [15:0] mask;
    next_slot = slot == SLOT_W'(19) ? SLOT_W'(0) : slot + SLOT_W'(1);
    mask = 16'(dl_mask);
    return !is_reference(symbol, extended) && symbol > second_reference(extended) && slot[0] &&
        !mask[next_slot[SLOT_W-1:1]];
  endfunction

  function automatic logic [15:0] time_weight(logic [SYMBOL_W-1:0] symbol, logic extended);
    return extended ? eq_weight_extended(3'(symbol)) : eq_weight_normal(3'(symbol));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // element input stage
  logic           beat_valid_q;
  hoh_elem_beat_t beat_q;
  logic [RE_W-1:0] half;

  assign half = bw_elements(bw_i) >> 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= post_elem_valid_i && !post_elem_beat_i.tag.inverse &&
          post_elem_beat_i.tag.job_type == JOB_DATA && post_elem_beat_i.tag.carrier == '0 &&
          post_elem_beat_i.tag.entry == SERVING_ENTRY && post_elem_beat_i.tag.gen == cfg_i.gen;
    end
  end

  always_ff @(posedge clk) begin
    if (post_elem_valid_i) beat_q <= post_elem_beat_i;
  end

  // buffer and queue occupancy
  logic [NUM_BUFS-1:0] alloc_q;
  hoh_eq_job_t [JOB_SLOTS-1:0] queue_q;
  logic [QUEUE_W-1:0] queue_head_q;
  logic [QUEUE_W-1:0] queue_tail_q;
  logic [QUEUE_W:0] queue_count_q;
  logic [NUM_PBUFS-1:0] pbuf_busy;
  logic [BUF_W-1:0] free_buffer;
  logic free_buffer_found;
  logic [PBUF_W-1:0] free_pbuf;
  logic free_pbuf_found;

  open_t open_q;
  ref_t ref_q;
  logic last_valid_q;
  logic [PBUF_W-1:0] last_pbuf_q;
  logic [SLOT_W+SYMBOL_W-1:0] last_position_q;
  held_t [HELD_DEPTH-1:0] held_q;
  logic [HELD_W:0] held_count_q;
  logic [SLOT_W+SYMBOL_W-1:0] awaited_q;

  logic flush_active_q;
  flush_mode_e flush_mode_q;
  logic [PBUF_W-1:0] flush_pbuf_q;
  logic [PBUF_W-1:0] flush_last_q;
  logic final_valid_q;
  hoh_eq_job_t final_job_q;

  always_comb begin
    for (int pbuf = 0; pbuf < NUM_PBUFS; pbuf++) begin
      pbuf_busy[pbuf] = (last_valid_q && last_pbuf_q == PBUF_W'(pbuf)) ||
          (ref_q.valid && ref_q.pbuf == PBUF_W'(pbuf)) ||
          (reader_active_i && (reader_job_i.earlier == PBUF_W'(pbuf) ||
                               reader_job_i.later == PBUF_W'(pbuf))) ||
          (flush_active_q && (flush_pbuf_q == PBUF_W'(pbuf) || flush_last_q == PBUF_W'(pbuf)));
      for (int entry = 0; entry < JOB_SLOTS; entry++) begin
        if (QUEUE_W'(entry - int'(queue_head_q)) < QUEUE_W'(queue_count_q) ||
            queue_count_q == (QUEUE_W + 1)'(JOB_SLOTS)) begin
          if (queue_q[entry].earlier == PBUF_W'(pbuf) || queue_q[entry].later == PBUF_W'(pbuf))
            pbuf_busy[pbuf] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    free_buffer = '0;
    free_buffer_found = 1'b0;
    for (int buffer = NUM_BUFS - 1; buffer >= 0; buffer--) begin
      if (!alloc_q[buffer]) begin
        free_buffer = BUF_W'(buffer);
        free_buffer_found = 1'b1;
      end
    end
    free_pbuf = '0;
    free_pbuf_found = 1'b0;
    for (int pbuf = NUM_PBUFS - 1; pbuf >= 0; pbuf--) begin
      if (!pbuf_busy[pbuf]) begin
        free_pbuf = PBUF_W'(pbuf);
        free_pbuf_found = 1'b1;
      end
    end
  end

  // symbol events of this beat
  logic beat_first;
  logic beat_last;
  logic new_symbol;
  logic beat_dropped;
  logic [SLOT_W+SYMBOL_W-1:0] beat_position;
  logic beat_reference;

  assign beat_first = beat_valid_q && beat_q.first;
  assign beat_last = beat_valid_q && beat_q.last;
  assign beat_reference = is_reference(beat_q.tag.symbol, cfg_i.extended_cp);
  assign beat_position = {beat_q.tag.slot, beat_q.tag.symbol};
  assign new_symbol = beat_first &&
      !(open_q.valid && {open_q.slot, open_q.symbol} == beat_position);

  // drop notices of the serving cell's windows
  logic drop_hit;
  logic drop_pending_q;
  logic [SLOT_W+SYMBOL_W-1:0] drop_position_q;
  logic [SLOT_W+SYMBOL_W-1:0] dropped_position_q;
  logic dropped_valid_q;

  assign drop_hit = drop_valid_i && drop_i.job_type == JOB_DATA && drop_i.carrier == '0 &&
      drop_i.entry == SERVING_ENTRY && drop_i.gen == cfg_i.gen;
  assign beat_dropped = dropped_valid_q && dropped_position_q == beat_position;

  logic ls_hit;
  logic [1:0] ls_done_next;

  assign ls_hit = ls_valid_i && ls_i.job.carrier == '0 && ls_i.job.entry == SERVING_ENTRY &&
      ls_i.job.gen == cfg_i.gen && ref_q.valid && ls_i.job.slot == ref_q.slot &&
      ls_i.job.second == ref_q.second;
  always_comb begin
    ls_done_next = ref_q.ls_done;
    if (ls_hit && ls_i.last) ls_done_next[ls_i.job.antenna] = 1'b1;
  end

  // pilot store writes and pilot power
  logic power_db_valid;
  hoh_eq_pbuf_t [NUM_PBUFS-1:0] pbuf_q;

  hoh_eq_pilots u_pilots (
      .clk            (clk),
      .rst_n          (rst_n),
      .bw_i           (bw_i),
      .ls_hit_i       (ls_hit),
      .ls_i           (ls_i),
      .pbuf_i         (ref_q.pbuf),
      .complete_i     (ls_done_next == 2'b11 && ref_q.ls_done != 2'b11),
      .sinr_hist_i    (sinr_hist_i),
      .sinr_settle_o  (sinr_settle_o),
      .pilot_wr_en_o  (pilot_wr_en_o),
      .pilot_wr_bank_o(pilot_wr_bank_o),
      .pilot_wr_addr_o(pilot_wr_addr_o),
      .pilot_wr_data_o(pilot_wr_data_o),
      .pbuf_o         (pbuf_q),
      .power_valid_o  (power_db_valid)
  );

  // element writes
  logic [1:0] lane_write;
  logic [1:0][RE_W-1:0] lane_re;
  logic [BUF_W-1:0] write_buffer;
  logic write_enable;

  // verilator lint_off UNUSEDSIGNAL
  always_comb begin
    hoh_elem_t elem;
    for (int lane = 0; lane < 2; lane++) begin
      elem = lane == 0 ? beat_q.elem0 : beat_q.elem1;
      lane_write[lane] = beat_q.lane_valid[lane] && elem.kind inside {ELEM_DATA, ELEM_PILOT};
      if (elem.k < 0) lane_re[lane] = RE_W'(elem.k) + half;
      else lane_re[lane] = RE_W'(elem.k) + half - RE_W'(1);
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_wr_en_o <= '0;
    end else begin
      data_wr_en_o <= '0;
      if (beat_valid_q && write_enable) begin
        for (int lane = 0; lane < 2; lane++) begin
          if (lane_write[lane]) data_wr_en_o[lane_re[lane][0]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (beat_valid_q && lane_write[lane]) begin
        data_wr_buffer_o[lane_re[lane][0]] <= write_buffer;
        data_wr_addr_o[lane_re[lane][0]] <= (beat_q.tag.antenna ? DATA_ADDR_W'(RE_MAX / 2) : '0) +
            (lane_re[lane] >> 1);
        data_wr_data_o[lane_re[lane][0]] <= lane == 0 ? beat_q.elem0.value : beat_q.elem1.value;
      end
    end
  end

  // the symbol this beat belongs to
  logic new_discard;
  logic half_start;

  // A symbol that starts on antenna 1 lacks its antenna-0 window, which happens when cell 0
  // enters TRACK between the two windows of a symbol. It is left out like a dropped window.
  assign half_start = beat_q.tag.antenna;
  assign new_discard = beat_dropped || half_start || !free_buffer_found ||
      (beat_reference && !free_pbuf_found);
  assign write_buffer = new_symbol ? free_buffer : open_q.buffer;
  assign write_enable = new_symbol ? !new_discard : open_q.valid && !open_q.discard;

  // symbol bookkeeping, held symbols and job issue
  logic [1:0] done_next;

  assign done_next = open_q.done | (beat_last ? (2'b01 << beat_q.tag.antenna) : 2'b00);

  always_ff @(posedge clk) begin
    if (beat_first && write_enable) data_exp_o[write_buffer][beat_q.tag.antenna] <=
        hoh_eq_exp_t'(beat_q.exponent);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    logic start_flush;
    flush_mode_e start_mode;
    logic start_final;
    hoh_eq_job_t start_job;
    logic [PBUF_W-1:0] start_pbuf;
    logic fail_reference;
    logic [BUF_W-1:0] fail_buffer;
    logic fail_has_data;
    logic fail_invalid;
    logic [SLOT_W+SYMBOL_W-1:0] fail_position;
    logic queue_push;
    hoh_eq_job_t queue_in;

    if (!rst_n) begin
      alloc_q <= '0;
      open_q <= '0;
      ref_q <= '0;
      last_valid_q <= 1'b0;
      last_pbuf_q <= '0;
      last_position_q <= '0;
      held_q <= '0;
      held_count_q <= '0;
      awaited_q <= '0;
      flush_active_q <= 1'b0;
      flush_mode_q <= FLUSH_LAST;
      flush_pbuf_q <= '0;
      flush_last_q <= '0;
      final_valid_q <= 1'b0;
      final_job_q <= '0;
      queue_q <= '0;
      queue_head_q <= '0;
      queue_tail_q <= '0;
      queue_count_q <= '0;
      drop_pending_q <= 1'b0;
      drop_position_q <= '0;
      dropped_valid_q <= 1'b0;
      dropped_position_q <= '0;
      discard_o <= 1'b0;
    end else begin
      start_flush = 1'b0;
      start_mode = FLUSH_LAST;
      start_final = 1'b0;
      start_job = '0;
      start_pbuf = last_pbuf_q;
      fail_reference = 1'b0;
      fail_buffer = ref_q.buffer;
      fail_has_data = 1'b0;
      fail_invalid = 1'b0;
      fail_position = {ref_q.slot, ref_q.symbol};
      discard_o <= 1'b0;

      // queue pop and finished jobs
      if (job_valid_o && job_ready_i) begin
        queue_head_q <= queue_head_q + QUEUE_W'(1);
      end
      if (reader_done_i) alloc_q[reader_job_i.buffer] <= 1'b0;

      if (drop_hit) begin
        drop_pending_q <= 1'b1;
        drop_position_q <= {drop_i.slot, drop_i.symbol};
      end

      // new symbol
      if (new_symbol) begin
        if (open_q.valid && open_q.done != 2'b11 && !open_q.discard && !open_q.reference_symbol)
          alloc_q[open_q.buffer] <= 1'b0;
        open_q.valid <= 1'b1;
        open_q.slot <= beat_q.tag.slot;
        open_q.symbol <= beat_q.tag.symbol;
        open_q.buffer <= free_buffer;
        open_q.reference_symbol <= beat_reference;
        open_q.done <= beat_last ? (2'b01 << beat_q.tag.antenna) : 2'b00;
        open_q.invalid <= beat_q.tag.invalid;
        open_q.discard <= new_discard;
        if (!new_discard) alloc_q[free_buffer] <= 1'b1;
        if (!beat_dropped && !half_start && new_discard) discard_o <= 1'b1;
        if (!new_discard && beat_reference) begin
          ref_q.valid <= 1'b1;
          ref_q.slot <= beat_q.tag.slot;
          ref_q.symbol <= beat_q.tag.symbol;
          ref_q.second <= beat_q.tag.symbol != '0;
          ref_q.pbuf <= free_pbuf;
          ref_q.buffer <= free_buffer;
          ref_q.ls_done <= '0;
          ref_q.invalid <= beat_q.tag.invalid;
          ref_q.failed <= 1'b0;
        end

        // a symbol outside the held group means its reference never came
        if (held_count_q != '0 && !flush_active_q &&
            !(ref_q.valid && {ref_q.slot, ref_q.symbol} == awaited_q) &&
            (beat_reference ? beat_position :
                 next_reference(beat_q.tag.slot, beat_q.tag.symbol, cfg_i.extended_cp))
            != awaited_q) begin
          start_flush = 1'b1;
          start_mode = FLUSH_LAST;
        end
      end else if (beat_valid_q) begin
        open_q.done <= done_next;
        open_q.invalid <= open_q.invalid | beat_q.tag.invalid;
      end

      if (beat_valid_q && open_q.reference_symbol && !new_symbol && ref_q.valid &&
          ref_q.buffer == open_q.buffer)
        ref_q.invalid <= ref_q.invalid | beat_q.tag.invalid;

      // a data symbol complete on both antennas
      if (beat_last && !new_symbol && open_q.valid && !open_q.discard && !open_q.reference_symbol &&
          done_next == 2'b11) begin
        if (!last_valid_q) begin
          alloc_q[open_q.buffer] <= 1'b0;
        end else if (next_reference_masked(open_q.slot, open_q.symbol, cfg_i.extended_cp,
                                           cfg_i.dl_subframe_mask)) begin
          start_final = 1'b1;
          start_job.buffer = open_q.buffer;
          start_job.earlier = last_pbuf_q;
          start_job.later = last_pbuf_q;
          start_job.slot = open_q.slot;
          start_job.symbol = open_q.symbol;
          start_job.invalid = open_q.invalid | beat_q.tag.invalid;
          start_flush = held_count_q != '0;
          start_mode = FLUSH_LAST;
        end else begin
          held_q[held_count_q[HELD_W-1:0]].buffer <= open_q.buffer;
          held_q[held_count_q[HELD_W-1:0]].slot <= open_q.slot;
          held_q[held_count_q[HELD_W-1:0]].symbol <= open_q.symbol;
          held_q[held_count_q[HELD_W-1:0]].invalid <= open_q.invalid | beat_q.tag.invalid;
          held_count_q <= held_count_q + 1'b1;
          awaited_q <= next_reference(open_q.slot, open_q.symbol, cfg_i.extended_cp);
        end
      end

      // pilots of both antennas in
      if (ls_hit) ref_q.ls_done <= ls_done_next;

      // reference symbol ready with its pilot power
      if (power_db_valid && ref_q.valid) begin
        ref_q.valid <= 1'b0;
        if (ref_q.invalid || ref_q.failed) begin
          fail_reference = 1'b1;
          fail_has_data = 1'b1;
          fail_invalid = 1'b1;
        end else begin
          start_flush = held_count_q != '0;
          start_mode = last_valid_q && last_position_q ==
              previous_reference(ref_q.slot, ref_q.symbol, cfg_i.extended_cp) ?
              FLUSH_INTERP : FLUSH_FOLLOWING;
          start_pbuf = ref_q.pbuf;
          start_final = 1'b1;
          start_job.buffer = ref_q.buffer;
          start_job.earlier = ref_q.pbuf;
          start_job.later = ref_q.pbuf;
          start_job.slot = ref_q.slot;
          start_job.symbol = ref_q.symbol;
          start_job.invalid = 1'b0;
          last_valid_q <= 1'b1;
          last_pbuf_q <= ref_q.pbuf;
          last_position_q <= {ref_q.slot, ref_q.symbol};
        end
      end else if (drop_pending_q && !flush_active_q && !final_valid_q) begin
        drop_pending_q <= drop_hit;
        dropped_valid_q <= 1'b1;
        dropped_position_q <= drop_position_q;
        if (open_q.valid && {open_q.slot, open_q.symbol} == drop_position_q && !open_q.discard) begin
          open_q.discard <= 1'b1;
          if (!open_q.reference_symbol && open_q.done != 2'b11) alloc_q[open_q.buffer] <= 1'b0;
        end
        if (is_reference(drop_position_q[SYMBOL_W-1:0], cfg_i.extended_cp)) begin
          fail_reference = 1'b1;
          fail_position = drop_position_q;
          if (ref_q.valid && {ref_q.slot, ref_q.symbol} == drop_position_q) begin
            ref_q.valid <= 1'b0;
            alloc_q[ref_q.buffer] <= 1'b0;
          end
        end
      end

      // a reference symbol that gives no estimate
      if (fail_reference) begin
        start_flush = held_count_q != '0;
        start_mode = FLUSH_LAST;
        if (fail_has_data && last_valid_q) begin
          start_final = 1'b1;
          start_job.buffer = fail_buffer;
          start_job.earlier = last_pbuf_q;
          start_job.later = last_pbuf_q;
          start_job.slot = fail_position[SYMBOL_W+:SLOT_W];
          start_job.symbol = fail_position[SYMBOL_W-1:0];
          start_job.invalid = fail_invalid;
        end else if (fail_has_data) begin
          alloc_q[fail_buffer] <= 1'b0;
        end
      end

      // flush of held symbols, then the final job
      queue_push = 1'b0;
      queue_in = '0;
      if (flush_active_q) begin
        if (held_count_q != '0) begin
          queue_push = 1'b1;
          queue_in.buffer = held_q[0].buffer;
          queue_in.slot = held_q[0].slot;
          queue_in.symbol = held_q[0].symbol;
          queue_in.invalid = held_q[0].invalid;
          case (flush_mode_q)
            FLUSH_INTERP: begin
              queue_in.earlier = flush_last_q;
              queue_in.later = flush_pbuf_q;
              queue_in.weight = time_weight(held_q[0].symbol, cfg_i.extended_cp);
            end
            FLUSH_FOLLOWING: begin
              queue_in.earlier = flush_pbuf_q;
              queue_in.later = flush_pbuf_q;
            end
            default: begin
              queue_in.earlier = flush_last_q;
              queue_in.later = flush_last_q;
            end
          endcase
          if (!last_valid_q && flush_mode_q == FLUSH_LAST) begin
            queue_push = 1'b0;
            alloc_q[held_q[0].buffer] <= 1'b0;
          end
          for (int entry = 0; entry < HELD_DEPTH - 1; entry++) held_q[entry] <= held_q[entry+1];
          held_count_q <= held_count_q - 1'b1;
        end else if (final_valid_q) begin
          queue_push = 1'b1;
          queue_in = final_job_q;
          final_valid_q <= 1'b0;
          flush_active_q <= 1'b0;
        end else begin
          flush_active_q <= 1'b0;
        end
      end else if (start_flush || start_final) begin
        flush_active_q <= 1'b1;
        flush_mode_q <= start_flush ? start_mode : FLUSH_LAST;
        flush_pbuf_q <= start_pbuf;
        flush_last_q <= last_pbuf_q;
        final_valid_q <= start_final;
        final_job_q <= start_job;
      end

      if (queue_push) begin
        queue_q[queue_tail_q] <= queue_in;
        queue_tail_q <= queue_tail_q + QUEUE_W'(1);
      end
      queue_count_q <= queue_count_q + (QUEUE_W + 1)'(queue_push) -
          (QUEUE_W + 1)'(job_valid_o && job_ready_i);

      // leaving track, a new generation or a soft reset discards everything not being read
      if (clear) begin
        for (int buffer = 0; buffer < NUM_BUFS; buffer++)
          alloc_q[buffer] <= reader_active_i && !reader_done_i &&
              reader_job_i.buffer == BUF_W'(buffer);
        open_q <= '0;
        ref_q <= '0;
        last_valid_q <= 1'b0;
        held_count_q <= '0;
        flush_active_q <= 1'b0;
        final_valid_q <= 1'b0;
        queue_head_q <= '0;
        queue_tail_q <= '0;
        queue_count_q <= '0;
        drop_pending_q <= 1'b0;
        dropped_valid_q <= 1'b0;
      end
    end
  end

  // A job is not handed over in the cycle that clears the queue, because its buffer is released
  // in that cycle.
  assign job_valid_o = queue_count_q != '0 && !clear;
  assign job_o = queue_q[queue_head_q];
  assign pbuf_o = pbuf_q;

endmodule
