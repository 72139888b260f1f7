module hoh_chan_store
  import hoh_pkg::*;
  import hoh_sched_pkg::hoh_drop_t;
  import hoh_chan_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 2,
    parameter int unsigned NUM_ENTRIES = 8,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES,
    localparam int unsigned CELL_IDX_W = $clog2(NUM_CELLS)
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CARRIERS-1:0] soft_reset_i,
    input hoh_cell_cfg_t [NUM_CELLS-1:0] cell_cfg_i,

    input logic         ls_valid_i,
    input hoh_chan_ls_t ls_i,

    input logic      sched_drop_valid_i,
    input hoh_drop_t sched_drop_i,

    // pilots with their neighbours, for the grids of a built job
    output logic           [1:0] store_item_valid_o,
    output hoh_chan_item_t       store_item_o,

    output logic              store_summary_valid_o,
    output hoh_chan_summary_t store_summary_o,
    output logic              store_overflow_o
);

  localparam int unsigned STORE_DEPTH = 4 * PILOTS_MAX;
  localparam int unsigned STORE_ADDR_W = $clog2(STORE_DEPTH);
  localparam int unsigned PILOT_QUEUE_DEPTH = 16;
  localparam int unsigned DRAIN_CYCLES = 14;

  typedef enum logic [2:0] {
    STORE_IDLE,
    STORE_SETUP,
    STORE_RUN,
    STORE_DRAIN,
    STORE_SUMMARY
  } store_state_e;

  // pilot queue in front of the single read port
  logic         [$clog2(PILOT_QUEUE_DEPTH+1)-1:0] unused_level;
  logic                                           queue_in_valid;
  logic                                           queue_in_ready;
  logic                                           queue_out_valid;
  logic                                           queue_pop;
  hoh_chan_ls_t                                   head;

  assign queue_in_valid = ls_valid_i && (ls_i.first || ls_i.last || ls_i.pilot_valid);

  hoh_fifo #(
      .WIDTH($bits(hoh_chan_ls_t)),
      .DEPTH(PILOT_QUEUE_DEPTH)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_i    (1'b0),
      .in_valid_i (queue_in_valid),
      .in_ready_o (queue_in_ready),
      .in_data_i  (ls_i),
      .out_valid_o(queue_out_valid),
      .out_ready_i(queue_pop),
      .out_data_o (head),
      .level_o    (unused_level)
  );

  assign store_overflow_o = queue_in_valid && !queue_in_ready;

  logic unused_drop;

  assign unused_drop = ^{sched_drop_i.antenna, sched_drop_i.slot, sched_drop_i.grid_valid,
                         sched_drop_i.grid};

  // A late drop report can name a window of the cell dropped before the entry was seeded again.
  // It is ignored unless its generation is the entry's, so the live prefix is then its own.
  logic [CELL_IDX_W-1:0] drop_cell;
  logic                  drop_stales;

  always_comb begin
    drop_cell = CELL_IDX_W'(sched_drop_i.carrier * NUM_ENTRIES + 32'(sched_drop_i.entry));
    drop_stales = sched_drop_valid_i && (sched_drop_i.job_type inside {JOB_TRACK, JOB_DATA}) &&
        sched_drop_i.gen == cell_cfg_i[drop_cell].gen &&
        is_reference_symbol(cell_cfg_i[drop_cell].extended_cp, sched_drop_i.symbol);
  end

  // status of the stored symbol of each cell_index and antenna
  logic          [NUM_CELLS*2-1:0]              status_valid_q;
  logic          [NUM_CELLS*2-1:0][  GEN_W-1:0] status_gen_q;
  logic          [NUM_CELLS*2-1:0][ SLOT_W-1:0] status_slot_q;
  logic          [NUM_CELLS*2-1:0]              status_second_q;
  hoh_xexp_t     [NUM_CELLS*2-1:0]              status_exponent_q;
  logic          [NUM_CELLS*2-1:0][STAMP_W-1:0] status_start_q;

  // job being processed
  store_state_e                                 state_q;
  hoh_chan_job_t                                job_q;
  logic          [   CELL_IDX_W:0]              job_status_q;
  logic          [ CELL_IDX_W-1:0]              job_cell_q;
  logic                                         job_active_q;
  logic                                         job_paired_q;
  logic                                         job_built_q;
  logic                                         job_stale_q;
  hoh_xexp_t                                    job_common_q;
  logic          [            4:0]              shift_current_q;
  logic          [            4:0]              shift_previous_q;
  logic          [    STAMP_W-1:0]              job_span_q;
  logic          [    PILOT_W-1:0]              job_pilots_q;
  logic          [            3:0]              drain_q;
  logic                                         read_second_q;
  logic                                         late_stale;

  // a soft reset or a new generation during the job also discards it
  assign late_stale = job_stale_q || job_q.gen != cell_cfg_i[job_cell_q].gen ||
      soft_reset_i[job_q.carrier];

  // neighbour registers per port
  logic      [        1:0]              held_valid_q;
  logic      [        1:0][PILOT_W-1:0] held_index_q;
  hoh_cplx_t [        1:0]              held_value_q;
  logic      [        1:0]              junction_valid_q;
  logic      [        1:0][PILOT_W-1:0] junction_index_q;
  hoh_cplx_t [        1:0]              junction_value_q;
  logic      [        1:0]              seen_q;

  // head pilot decode
  logic                                 head_pilot;
  logic                                 port;
  logic      [  PILOT_W:0]              lower_index;
  logic      [  PILOT_W:0]              upper_index;
  logic                                 lower_exists;
  logic                                 upper_exists;
  logic                                 lower_from_held;
  logic                                 lower_from_junction;
  logic                                 upper_from_junction;
  logic                                 lower_read;
  logic                                 upper_read;
  logic                                 issue;
  logic                                 issue_last;
  logic                                 issue_upper;
  logic      [PILOT_W-1:0]              read_index;

  always_comb begin
    logic below;
    head_pilot = queue_out_valid && state_q == STORE_RUN && head.pilot_valid && job_active_q;
    port = head.pilot.port;
    below = head.pilot.offset < 3'd3;
    lower_index = {1'b0, head.pilot.m} - (PILOT_W + 1)'(below);
    upper_index = lower_index + (PILOT_W + 1)'(1);
    lower_exists = !lower_index[PILOT_W];
    upper_exists = upper_index < (PILOT_W + 1)'(job_pilots_q);
    lower_from_held = held_valid_q[port] && {1'b0, held_index_q[port]} == lower_index;
    lower_from_junction = junction_valid_q[port] && {1'b0, junction_index_q[port]} == lower_index;
    upper_from_junction = junction_valid_q[port] && {1'b0, junction_index_q[port]} == upper_index;
    lower_read = job_paired_q && lower_exists && !lower_from_held && !lower_from_junction;
    upper_read = job_paired_q && upper_exists && !upper_from_junction;
    issue = head_pilot;
    issue_upper = !lower_read || read_second_q;
    issue_last = issue && issue_upper;
    read_index = issue_upper ? upper_index[PILOT_W-1:0] : lower_index[PILOT_W-1:0];
  end

  // queue pops
  always_comb begin
    queue_pop = 1'b0;
    if (queue_out_valid) begin
      case (state_q)
        STORE_IDLE: queue_pop = !head.first;
        STORE_RUN: begin
          if (head.pilot_valid && job_active_q) queue_pop = issue_last && !head.last;
          else queue_pop = !head.last;
        end
        STORE_SUMMARY: queue_pop = 1'b1;
        default: queue_pop = 1'b0;
      endcase
    end
  end

  // store ram, one bank per cell
  // Reads and writes are registered per bank before the macros, so that no request net fans
  // out to the macros of every cell. Writes take the same stage as reads, which keeps a read
  // of the previous symbol ahead of the write that replaces it.
  logic      [STORE_ADDR_W-1:0]                   block_base;
  logic      [STORE_ADDR_W-1:0]                   read_address;
  logic      [STORE_ADDR_W-1:0]                   write_address;
  logic                                           store_read;
  logic                                           store_write;
  logic      [   NUM_CELLS-1:0]                   bank_read_q;
  logic      [   NUM_CELLS-1:0][STORE_ADDR_W-1:0] bank_read_address_q;
  logic      [   NUM_CELLS-1:0]                   bank_write_q;
  logic      [   NUM_CELLS-1:0][STORE_ADDR_W-1:0] bank_write_address_q;
  hoh_cplx_t [   NUM_CELLS-1:0]                   bank_write_data_q;
  hoh_cplx_t [   NUM_CELLS-1:0]                   bank_read_data;
  logic      [  CELL_IDX_W-1:0]                   request_cell_q;
  logic      [  CELL_IDX_W-1:0]                   data_cell_q;
  hoh_cplx_t                                      store_read_data;

  always_comb begin
    logic [1:0] block;
    block = {job_q.antenna, port};
    block_base = (STORE_ADDR_W'(block) << 7) + (STORE_ADDR_W'(block) << 6) +
        (STORE_ADDR_W'(block) << 3);
    read_address = block_base + STORE_ADDR_W'(read_index);
    write_address = block_base + STORE_ADDR_W'(head.pilot.m);
    store_read = issue && (issue_upper ? upper_read : 1'b1);
    store_write = issue_last && !job_stale_q && !job_q.invalid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_read_q  <= '0;
      bank_write_q <= '0;
    end else begin
      for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
        bank_read_q[cell_index]  <= store_read && job_cell_q == CELL_IDX_W'(cell_index);
        bank_write_q[cell_index] <= store_write && job_cell_q == CELL_IDX_W'(cell_index);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
      if (store_read && job_cell_q == CELL_IDX_W'(cell_index))
        bank_read_address_q[cell_index] <= read_address;
      if (store_write && job_cell_q == CELL_IDX_W'(cell_index)) begin
        bank_write_address_q[cell_index] <= write_address;
        bank_write_data_q[cell_index] <= head.pilot.value;
      end
    end
    request_cell_q <= job_cell_q;
    data_cell_q <= request_cell_q;
  end

  for (genvar cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin : g_bank
    hoh_ram_1r1w #(
        .DEPTH(STORE_DEPTH),
        .WIDTH($bits(hoh_cplx_t))
    ) u_store (
        .clk      (clk),
        .wr_en_i  (bank_write_q[cell_index]),
        .wr_addr_i(bank_write_address_q[cell_index]),
        .wr_data_i(bank_write_data_q[cell_index]),
        .rd_en_i  (bank_read_q[cell_index]),
        .rd_addr_i(bank_read_address_q[cell_index]),
        .rd_data_o(bank_read_data[cell_index])
    );
  end

  assign store_read_data = bank_read_data[data_cell_q];

  // job setup and bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= STORE_IDLE;
      job_q <= '0;
      job_status_q <= '0;
      job_cell_q <= '0;
      job_active_q <= 1'b0;
      job_paired_q <= 1'b0;
      job_built_q <= 1'b0;
      job_stale_q <= 1'b0;
      job_common_q <= '0;
      shift_current_q <= '0;
      shift_previous_q <= '0;
      job_span_q <= '0;
      job_pilots_q <= '0;
      drain_q <= '0;
      read_second_q <= 1'b0;
      held_valid_q <= '0;
      held_index_q <= '0;
      junction_valid_q <= '0;
      junction_index_q <= '0;
      seen_q <= '0;
      status_valid_q <= '0;
      status_gen_q <= '0;
      status_slot_q <= '0;
      status_second_q <= '0;
      status_exponent_q <= '0;
      status_start_q <= '0;
    end else begin
      case (state_q)
        STORE_IDLE: begin
          if (queue_out_valid && head.first) begin
            job_q <= head.job;
            job_cell_q <= CELL_IDX_W'(head.job.carrier * NUM_ENTRIES + 32'(head.job.entry));
            job_status_q <= (CELL_IDX_W + 1)'((head.job.carrier * NUM_ENTRIES +
                                               32'(head.job.entry)) * 2 + 32'(head.job.antenna));
            state_q <= STORE_SETUP;
          end
        end
        STORE_SETUP: begin
          logic consecutive;
          logic previous_ok;
          logic stale;
          logic [SLOT_W-1:0] next_slot;
          hoh_xexp_t previous;
          next_slot = status_slot_q[job_status_q] == SLOT_W'(19) ? '0 :
              status_slot_q[job_status_q] + SLOT_W'(1);
          consecutive = job_q.second ?
              (!status_second_q[job_status_q] && status_slot_q[job_status_q] == job_q.slot) :
              (status_second_q[job_status_q] && next_slot == job_q.slot);
          previous_ok = status_valid_q[job_status_q] && status_gen_q[job_status_q] == job_q.gen &&
              consecutive;
          stale = job_q.gen != cell_cfg_i[job_cell_q].gen || soft_reset_i[job_q.carrier];
          previous = status_exponent_q[job_status_q];
          job_stale_q <= stale;
          job_active_q <= !stale && !job_q.invalid;
          job_paired_q <= previous_ok && !stale && !job_q.invalid;
          job_built_q <= previous_ok && !stale && !job_q.invalid && job_q.second &&
              job_q.grid_valid;
          if (previous_ok && previous > job_q.exponent) begin
            job_common_q <= previous;
            shift_current_q <= previous - job_q.exponent > 8'sd15 ? 5'd15 :
                5'(previous - job_q.exponent);
            shift_previous_q <= '0;
          end else begin
            job_common_q <= job_q.exponent;
            shift_current_q <= '0;
            shift_previous_q <= previous_ok ?
                (job_q.exponent - previous > 8'sd15 ? 5'd15 : 5'(job_q.exponent - previous)) : '0;
          end
          job_span_q <= job_q.start_index[STAMP_W-1:0] - status_start_q[job_status_q];
          job_pilots_q <= chan_pilots(job_q.bw);
          held_valid_q <= '0;
          junction_valid_q <= '0;
          seen_q <= '0;
          read_second_q <= 1'b0;
          state_q <= STORE_RUN;
        end
        STORE_RUN: begin
          if (issue) begin
            read_second_q <= !issue_upper;
            if (issue_last) begin
              held_valid_q[port] <= upper_exists;
              held_index_q[port] <= upper_index[PILOT_W-1:0];
              seen_q[port] <= 1'b1;
              if (!seen_q[port] && lower_exists && !lower_from_held) begin
                junction_valid_q[port] <= 1'b1;
                junction_index_q[port] <= lower_index[PILOT_W-1:0];
              end
            end
          end
          if (queue_out_valid && head.last && !(head.pilot_valid && job_active_q && !issue_last))
          begin
            drain_q <= 4'(DRAIN_CYCLES);
            state_q <= STORE_DRAIN;
          end
        end
        STORE_DRAIN: begin
          drain_q <= drain_q - 4'd1;
          if (drain_q == '0) state_q <= STORE_SUMMARY;
        end
        default: begin
          // the stored symbol of both antennas goes stale with an invalid window
          if (job_q.invalid && !late_stale) begin
            status_valid_q[job_status_q&~(CELL_IDX_W+1)'(1)] <= 1'b0;
            status_valid_q[job_status_q|(CELL_IDX_W+1)'(1)]  <= 1'b0;
          end else if (!late_stale) begin
            status_valid_q[job_status_q] <= 1'b1;
            status_gen_q[job_status_q] <= job_q.gen;
            status_slot_q[job_status_q] <= job_q.slot;
            status_second_q[job_status_q] <= job_q.second;
            status_exponent_q[job_status_q] <= job_q.exponent;
            status_start_q[job_status_q] <= job_q.start_index[STAMP_W-1:0];
          end
          state_q <= STORE_IDLE;
        end
      endcase

      // dropped reference windows and soft reset make the stored symbols stale
      if (drop_stales) begin
        status_valid_q[{drop_cell, 1'b0}] <= 1'b0;
        status_valid_q[{drop_cell, 1'b1}] <= 1'b0;
      end
      for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
        if (soft_reset_i[cell_index/NUM_ENTRIES]) begin
          status_valid_q[2*cell_index]   <= 1'b0;
          status_valid_q[2*cell_index+1] <= 1'b0;
        end
      end
    end
  end

  // read returns
  typedef struct packed {
    logic                     upper;
    logic                     last;
    logic                     port;
    logic                     lower_from_held;
    logic                     lower_from_junction;
    logic                     upper_from_junction;
    logic                     lower_valid;
    logic                     upper_valid;
    logic                     junction_capture;
    logic                     lowest;
    logic                     highest;
    logic signed [SUBC_W-1:0] k;
    hoh_cplx_t                current;
  } read_tag_t;

  logic      r0_valid_q;
  read_tag_t r0_q;
  logic      wait_valid_q;
  read_tag_t wait_q;
  logic      r1_valid_q;
  read_tag_t r1_q;
  hoh_cplx_t r1_data_q;
  hoh_cplx_t lower_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r0_valid_q   <= 1'b0;
      wait_valid_q <= 1'b0;
      r1_valid_q   <= 1'b0;
    end else begin
      r0_valid_q   <= issue;
      wait_valid_q <= r0_valid_q;
      r1_valid_q   <= wait_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      r0_q.upper <= issue_upper;
      r0_q.last <= issue_last;
      r0_q.port <= port;
      r0_q.lower_from_held <= lower_from_held;
      r0_q.lower_from_junction <= lower_from_junction;
      r0_q.upper_from_junction <= upper_from_junction;
      r0_q.lower_valid <= job_paired_q && lower_exists;
      r0_q.upper_valid <= job_paired_q && upper_exists;
      r0_q.junction_capture <= !seen_q[port] && lower_read;
      r0_q.lowest <= head.pilot.m == '0;
      r0_q.highest <= head.pilot.m == job_pilots_q - PILOT_W'(1);
      r0_q.k <= head.pilot.k;
      r0_q.current <= head.pilot.value;
    end
    if (r0_valid_q) wait_q <= r0_q;
    if (wait_valid_q) begin
      r1_q <= wait_q;
      r1_data_q <= store_read_data;
    end
  end

  // assemble the pilot with its neighbours
  logic           item_valid;
  hoh_chan_item_t item;

  always_comb begin
    item = '0;
    item_valid = r1_valid_q && r1_q.last;
    item.lower_valid = r1_q.lower_valid;
    item.upper_valid = r1_q.upper_valid;
    item.lowest = r1_q.lowest;
    item.highest = r1_q.highest;
    item.carrier = job_q.carrier;
    item.bw = job_q.bw;
    item.grid = job_q.grid | GRID_W'(r1_q.port);
    item.k = r1_q.k;
    item.current = r1_q.current;
    if (r1_q.lower_from_held) item.lower = held_value_q[r1_q.port];
    else if (r1_q.lower_from_junction) item.lower = junction_value_q[r1_q.port];
    else item.lower = r1_q.upper ? lower_hold_q : r1_data_q;
    if (r1_q.upper_from_junction) item.upper = junction_value_q[r1_q.port];
    else item.upper = r1_data_q;
    // missing neighbours read as zero, never as whatever the store holds
    if (!r1_q.lower_valid) item.lower = '0;
    if (!r1_q.upper_valid) item.upper = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_value_q <= '0;
      junction_value_q <= '0;
      lower_hold_q <= '0;
    end else if (r1_valid_q) begin
      if (!r1_q.upper) lower_hold_q <= r1_data_q;
      if (r1_q.junction_capture && !r1_q.upper) junction_value_q[r1_q.port] <= r1_data_q;
      if (r1_q.last && r1_q.upper_valid) held_value_q[r1_q.port] <= item.upper;
    end
  end

  // exponent alignment
  function automatic hoh_cplx_t scale_down(hoh_cplx_t value, logic [4:0] shift);
    hoh_cplx_t result;
    result.re = value.re >>> shift;
    result.im = value.im >>> shift;
    return result;
  endfunction

  logic           a_valid_q;
  logic           a_port_q;
  hoh_chan_item_t a_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
      a_port_q <= 1'b0;
      a_q <= '0;
    end else begin
      a_valid_q <= item_valid;
      if (item_valid) begin
        a_port_q <= r1_q.port;
        a_q <= item;
        a_q.current <= scale_down(item.current, shift_current_q);
        a_q.lower <= scale_down(item.lower, shift_previous_q);
        a_q.upper <= scale_down(item.upper, shift_previous_q);
      end
    end
  end

  // frequency statistic and pilot power of the job
  logic signed [ACC_W-1:0] fll_re;
  logic signed [ACC_W-1:0] fll_im;
  logic        [ACC_W-1:0] power;

  hoh_chan_stat u_stat (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear_i     (state_q == STORE_SETUP),
      .item_valid_i(a_valid_q),
      .item_i      (a_q),
      .fll_re_o    (fll_re),
      .fll_im_o    (fll_im),
      .power_o     (power)
  );

  // noise from the second differences of each port's pilots
  logic             job_finish;
  logic             job_finish_q;
  logic [ACC_W-1:0] difference;
  logic [      3:0] difference_shift;

  assign job_finish = state_q == STORE_RUN && queue_out_valid && head.last &&
      !(head.pilot_valid && job_active_q && !issue_last);

  // the finish follows the last pilot through the request stage of the store
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) job_finish_q <= 1'b0;
    else job_finish_q <= job_finish;
  end

  hoh_chan_noise u_noise (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear_i           (state_q == STORE_SETUP),
      .pilot_valid_i     (a_valid_q),
      .pilot_port_i      (a_port_q),
      .pilot_lowest_i    (a_q.lowest),
      .pilot_value_i     (a_q.current),
      .finish_i          (job_finish_q),
      .pilots_i          (job_pilots_q),
      .difference_o      (difference),
      .difference_shift_o(difference_shift)
  );

  // items and markers for the grids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_item_valid_o <= '0;
      store_item_o <= '0;
    end else begin
      store_item_valid_o <= '0;
      if (a_valid_q && job_built_q && !late_stale) begin
        store_item_valid_o[a_port_q] <= 1'b1;
        store_item_o <= a_q;
      end else if (state_q == STORE_SUMMARY && job_built_q && !late_stale) begin
        store_item_valid_o <= 2'b11;
        store_item_o <= '0;
        store_item_o.marker <= 1'b1;
        store_item_o.carrier <= job_q.carrier;
        store_item_o.bw <= job_q.bw;
      end
    end
  end

  // summary once the last pilot has left the pipeline
  function automatic logic [SPAN_UNITS_W-1:0] span_units(hoh_bw_e bw, logic [STAMP_W-1:0] span);
    logic [STAMP_W+15:0] scaled;
    case (bw)
      BW_1M4:  return SPAN_UNITS_W'(span);
      BW_3M:   return SPAN_UNITS_W'(span >> 1);
      BW_5M:   return SPAN_UNITS_W'(span >> 2);
      BW_10M:  return SPAN_UNITS_W'(span >> 3);
      BW_15M: begin
        // span / 12, exact for the symbol distances that occur
        scaled = (STAMP_W + 16)'(span) * (STAMP_W + 16)'(5462);
        return SPAN_UNITS_W'(scaled >> 16);
      end
      default: return SPAN_UNITS_W'(span >> 4);
    endcase
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_summary_valid_o <= 1'b0;
      store_summary_o <= '0;
    end else begin
      store_summary_valid_o <= state_q == STORE_SUMMARY;
      if (state_q == STORE_SUMMARY) begin
        store_summary_o.job <= job_q;
        store_summary_o.stale <= late_stale;
        store_summary_o.paired <= job_paired_q && !late_stale;
        store_summary_o.built <= job_built_q && !late_stale;
        store_summary_o.fll_re <= fll_re;
        store_summary_o.fll_im <= fll_im;
        store_summary_o.fll_exponent <= (job_common_q <<< 1) + XEXP_W'(PRODUCT_SHIFT);
        store_summary_o.span <= span_units(job_q.bw, job_span_q);
        store_summary_o.power <= power;
        store_summary_o.difference <= difference;
        store_summary_o.difference_exponent <= (job_common_q <<< 1) +
            XEXP_W'(PRODUCT_SHIFT - 8) + XEXP_W'(difference_shift);
        store_summary_o.power_exponent <= (job_common_q <<< 1) + XEXP_W'(PRODUCT_SHIFT);
        store_summary_o.grid_exponent <= job_common_q;
      end
    end
  end

endmodule
