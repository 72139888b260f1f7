// the shared tag, job and element structs are read only in part here
/* verilator lint_off UNUSEDSIGNAL */
module hoh_chan_grid
  import hoh_pkg::*;
  import hoh_sched_pkg::hoh_owner_t;
  import hoh_sched_pkg::FFT_SRC_LATENCY;
  import hoh_chan_pkg::*;
  import hoh_chan_tables_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 2,
    parameter int unsigned NUM_ENTRIES = 8,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CARRIERS-1:0] soft_reset_i,
    input hoh_cell_cfg_t [NUM_CELLS-1:0] cell_cfg_i,
    input logic [NUM_CARRIERS-1:0][INDEX_W-1:0] carrier_index_i,
    input logic [NUM_CARRIERS-1:0] carrier_tick_i,
    input logic [CYCLE_W-1:0] now_i,

    input logic              [1:0] store_item_valid_i,
    input hoh_chan_item_t          store_item_i,
    input logic                    store_summary_valid_i,
    input hoh_chan_summary_t       store_summary_i,

    // cir jobs to the scheduler
    output logic     chest_job_valid_o,
    input  logic     chest_job_ready_i,
    output hoh_job_t chest_job_o,

    // staging reader
    input  logic        sched_chest_start_i,
    input  hoh_job_t    sched_chest_job_i,
    output logic        chest_ready_o,
    output logic        chest_fft_valid_o,
    output hoh_fft_in_t chest_fft_o,

    // exponent of each cir as it enters the transform
    output logic                  grid_cir_valid_o,
    output logic      [PDP_W-1:0] grid_cir_pdp_o,
    output logic      [      1:0] grid_cir_index_o,
    output hoh_xexp_t             grid_cir_exponent_o,

    output logic                    chest_grid_release_valid_o,
    output logic       [GRID_W-1:0] chest_grid_release_grid_o,
    output hoh_owner_t              chest_grid_release_owner_o,
    output logic                    grid_overflow_o
);

  localparam int unsigned PENDING_DEPTH = 4;
  localparam int unsigned JOB_DEPTH = 8;
  localparam int unsigned RELEASE_DEPTH = 8;
  localparam int unsigned CELL_IDX_W = $clog2(NUM_CELLS);

  logic [2:0] unused_pending_level;
  logic [3:0] unused_job_level;
  logic [3:0] unused_release_level;

  function automatic logic [CELL_IDX_W-1:0] cell_of(logic [CARRIER_W-1:0] carrier,
                                                    logic [ENTRY_W-1:0] entry);
    return CELL_IDX_W'(carrier * NUM_ENTRIES + 32'(entry));
  endfunction

  function automatic hoh_owner_t owner_of(hoh_chan_job_t job);
    hoh_owner_t owner;
    owner.carrier = job.carrier;
    owner.entry = job.entry;
    owner.gen = job.gen;
    owner.slot = job.slot;
    owner.antenna = job.antenna;
    return owner;
  endfunction

  function automatic hoh_owner_t cir_owner(hoh_job_t job);
    return {job.carrier, job.entry, job.gen, job.slot, job.antenna};
  endfunction

  // grid points of both ports
  logic      [1:0]             write_valid;
  logic      [1:0][GRID_W-1:0] write_grid;
  logic      [1:0][ TAP_W-1:0] write_index;
  hoh_cplx_t [1:0]             write_value;
  logic      [1:0]             port_done;
  logic      [1:0]             expand_overflow;

  for (genvar port = 0; port < 2; port++) begin : g_expand
    hoh_chan_expand u_expand (
        .clk               (clk),
        .rst_n             (rst_n),
        .item_valid_i      (store_item_valid_i[port]),
        .item_i            (store_item_i),
        .item_overflow_o   (expand_overflow[port]),
        .grid_write_valid_o(write_valid[port]),
        .grid_write_grid_o (write_grid[port]),
        .grid_write_index_o(write_index[port]),
        .grid_write_value_o(write_value[port]),
        .grid_done_o       (port_done[port])
    );
  end

  // staging reader state
  logic                       pending_q;
  hoh_job_t                   pending_job_q;
  logic     [            4:0] pending_count_q;
  logic                       active_q;
  hoh_job_t                   active_job_q;
  logic     [BANK_ADDR_W-1:0] active_beat_q;
  logic     [BANK_ADDR_W-1:0] active_last_q;
  logic     [        TAP_W:0] active_half_q;
  logic     [        TAP_W:0] active_keep_low_q;
  logic     [        TAP_W:0] active_keep_high_q;

  // the band edge as a tap distance, the half band over the tap step rounded down
  function automatic logic [TAP_W:0] keep_distance(hoh_bw_e bw);
    case (bw)
      BW_1M4:  return (TAP_W + 1)'(32'(chan_half_band(BW_1M4)) / bw_cir_step(BW_1M4));
      BW_3M:   return (TAP_W + 1)'(32'(chan_half_band(BW_3M)) / bw_cir_step(BW_3M));
      BW_5M:   return (TAP_W + 1)'(32'(chan_half_band(BW_5M)) / bw_cir_step(BW_5M));
      BW_10M:  return (TAP_W + 1)'(32'(chan_half_band(BW_10M)) / bw_cir_step(BW_10M));
      BW_15M:  return (TAP_W + 1)'(32'(chan_half_band(BW_15M)) / bw_cir_step(BW_15M));
      default: return (TAP_W + 1)'(32'(chan_half_band(BW_20M)) / bw_cir_step(BW_20M));
    endcase
  endfunction

  // staging grids, even and odd points in separate banks
  hoh_cplx_t [NUM_GRIDS-1:0][1:0] bank_data;

  for (genvar grid = 0; grid < NUM_GRIDS; grid++) begin : g_grid
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      logic write;
      logic [BANK_ADDR_W-1:0] address;
      hoh_cplx_t value;
      always_comb begin
        write   = 1'b0;
        address = '0;
        value   = '0;
        for (int port = 0; port < 2; port++) begin
          if (write_valid[port] && write_grid[port] == GRID_W'(grid) &&
              write_index[port][0] == bank[0]) begin
            write   = 1'b1;
            address = write_index[port][TAP_W-1:1];
            value   = write_value[port];
          end
        end
      end

      hoh_ram_1r1w #(
          .DEPTH(CIR_MAX / 2),
          .WIDTH($bits(hoh_cplx_t))
      ) u_bank (
          .clk      (clk),
          .wr_en_i  (write),
          .wr_addr_i(address),
          .wr_data_i(value),
          .rd_en_i  (active_q && active_job_q.grid == GRID_W'(grid)),
          .rd_addr_i(active_beat_q),
          .rd_data_o(bank_data[grid][bank])
      );
    end
  end

  // grid exponents and band edges, set when the forward job is summarised
  hoh_xexp_t [NUM_GRIDS-1:0]          grid_exponent_q;
  logic      [NUM_GRIDS-1:0][TAP_W:0] grid_keep_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_exponent_q <= '0;
      grid_keep_q <= '0;
    end else if (store_summary_valid_i && store_summary_i.built) begin
      hoh_xexp_t exponent;
      exponent = store_summary_i.grid_exponent - chan_grid_shift(store_summary_i.job.bw);
      grid_exponent_q[store_summary_i.job.grid] <= exponent;
      grid_exponent_q[store_summary_i.job.grid|GRID_W'(1)] <= exponent;
      grid_keep_q[store_summary_i.job.grid] <= keep_distance(store_summary_i.job.bw);
      grid_keep_q[store_summary_i.job.grid|GRID_W'(1)] <= keep_distance(store_summary_i.job.bw);
    end
  end

  // deadline of the slot's cir jobs from the tick of the window's last sample
  logic [NUM_CARRIERS-1:0][7:0] since_tick_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_tick_q <= '0;
    end else begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (carrier_tick_i[carrier]) since_tick_q[carrier] <= '0;
        else if (since_tick_q[carrier] != 8'hff)
          since_tick_q[carrier] <= since_tick_q[carrier] + 8'd1;
      end
    end
  end

  logic                            d1_valid_q;
  hoh_chan_summary_t               d1_q;
  logic              [       15:0] d1_lag_q;
  logic              [        7:0] d1_since_q;
  logic              [       15:0] d1_cycles_q;
  logic                            d2_valid_q;
  hoh_chan_summary_t               d2_q;
  logic              [       31:0] d2_elapsed_q;
  logic              [        7:0] d2_since_q;
  logic              [CYCLE_W-1:0] d2_now_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid_q <= 1'b0;
      d1_q <= '0;
      d1_lag_q <= '0;
      d1_since_q <= '0;
      d1_cycles_q <= '0;
      d2_valid_q <= 1'b0;
      d2_q <= '0;
      d2_elapsed_q <= '0;
      d2_since_q <= '0;
      d2_now_q <= '0;
    end else begin
      d1_valid_q <= store_summary_valid_i && store_summary_i.built;
      if (store_summary_valid_i && store_summary_i.built) begin
        logic [STAMP_W-1:0] index;
        logic [STAMP_W-1:0] last;
        logic [16:0] low;
        logic in_range;
        // The carrier index arrives late, so only the low 16 bits are subtracted after it. The
        // lag fits 16 bits when the high bits differ by the low half's borrow, which is found
        // with two compares against values formed from the window alone.
        index = carrier_index_i[store_summary_i.job.carrier][STAMP_W-1:0];
        last = store_summary_i.job.start_index[STAMP_W-1:0] +
            STAMP_W'(bw_fft_points(store_summary_i.job.bw) - 1);
        low = {1'b0, index[15:0]} - {1'b0, last[15:0]};
        in_range = low[16] ? index[STAMP_W-1:16] == last[STAMP_W-1:16] + 1'b1 :
            index[STAMP_W-1:16] == last[STAMP_W-1:16];
        d1_q <= store_summary_i;
        d1_lag_q <= in_range ? low[15:0] : 16'hffff;
        d1_since_q <= since_tick_q[store_summary_i.job.carrier];
        d1_cycles_q <= chan_cycles_fixed(store_summary_i.job.bw);
      end
      d2_valid_q <= d1_valid_q;
      if (d1_valid_q) begin
        d2_q <= d1_q;
        d2_elapsed_q <= 32'(d1_lag_q) * 32'(d1_cycles_q);
        d2_since_q <= d1_since_q;
        d2_now_q <= now_i;
      end
    end
  end

  // jobs waiting for their grids
  typedef struct packed {
    hoh_chan_job_t      job;
    logic [CYCLE_W-1:0] deadline;
  } pending_t;

  logic     pending_push;
  pending_t pending_in;
  logic     pending_valid;
  logic     pending_pop;
  pending_t pending_head;
  logic     pending_ready;

  always_comb begin
    pending_push = d2_valid_q;
    pending_in.job = d2_q.job;
    pending_in.deadline = d2_now_q - (d2_elapsed_q >> 8) - CYCLE_W'(d2_since_q) +
        chan_cir_budget(d2_q.job.bw);
  end

  hoh_fifo #(
      .WIDTH($bits(pending_t)),
      .DEPTH(PENDING_DEPTH)
  ) u_pending (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_i    (1'b0),
      .in_valid_i (pending_push),
      .in_ready_o (pending_ready),
      .in_data_i  (pending_in),
      .out_valid_o(pending_valid),
      .out_ready_i(pending_pop),
      .out_data_o (pending_head),
      .level_o    (unused_pending_level[2:0])
  );

  // both grids written, two cir jobs follow; the ports finish their jobs independently
  logic     [1:0][2:0] done_count_q;
  logic                both_done;
  logic                push_second_q;
  logic                job_push;
  hoh_job_t            job_in;
  logic                job_ready;

  assign both_done = done_count_q[0] != '0 && done_count_q[1] != '0;

  function automatic hoh_job_t cir_job(pending_t entry, logic port, logic [CYCLE_W-1:0] now);
    hoh_job_t job;
    job = '0;
    job.job_type = JOB_CIR;
    job.carrier = entry.job.carrier;
    job.antenna = entry.job.antenna;
    job.entry = entry.job.entry;
    job.gen = entry.job.gen;
    job.slot = entry.job.slot;
    job.symbol = entry.job.extended_cp ? SYMBOL_W'(3) : SYMBOL_W'(4);
    job.start_index = entry.job.start_index;
    job.size = chan_cir_size(entry.job.bw);
    job.inverse = 1'b1;
    job.extended_cp = entry.job.extended_cp;
    job.grid_valid = 1'b1;
    job.grid = entry.job.grid | GRID_W'(port);
    job.pdp_valid = entry.job.pdp_valid;
    job.pdp = entry.job.pdp;
    job.ready_time = now;
    job.deadline = entry.deadline;
    return job;
  endfunction

  always_comb begin
    job_push = pending_valid && (push_second_q || both_done);
    job_in = cir_job(pending_head, push_second_q, now_i);
    pending_pop = job_push && push_second_q && job_ready;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_count_q  <= '0;
      push_second_q <= 1'b0;
    end else begin
      logic taken;
      taken = job_push && job_ready && !push_second_q;
      if (job_push && job_ready) push_second_q <= !push_second_q;
      for (int port = 0; port < 2; port++) begin
        done_count_q[port] <= done_count_q[port] + 3'(port_done[port]) - 3'(taken);
      end
    end
  end

  // cir job queue; jobs of a stale cell_index are dropped at its head and give their grid back
  logic     job_valid;
  hoh_job_t job_head;
  logic     job_stale;
  logic     job_discard;

  hoh_fifo #(
      .WIDTH($bits(hoh_job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_jobs (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_i    (1'b0),
      .in_valid_i (job_push),
      .in_ready_o (job_ready),
      .in_data_i  (job_in),
      .out_valid_o(job_valid),
      .out_ready_i(job_stale ? job_discard : chest_job_ready_i),
      .out_data_o (job_head),
      .level_o    (unused_job_level)
  );

  assign job_stale = job_head.gen != cell_cfg_i[cell_of(
      job_head.carrier, job_head.entry
  )].gen || soft_reset_i[job_head.carrier];
  assign chest_job_valid_o = job_valid && !job_stale;
  assign chest_job_o = job_head;

  // staging reader: first beat exactly FFT_SRC_LATENCY cycles after the start pulse
  assign chest_ready_o = rst_n && !pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      pending_job_q <= '0;
      pending_count_q <= '0;
      active_q <= 1'b0;
      active_job_q <= '0;
      active_beat_q <= '0;
      active_last_q <= '0;
      active_half_q <= '0;
      active_keep_low_q <= '0;
      active_keep_high_q <= '0;
    end else begin
      if (sched_chest_start_i) begin
        pending_q <= 1'b1;
        pending_job_q <= sched_chest_job_i;
        pending_count_q <= 5'd1;
      end else if (pending_q) begin
        pending_count_q <= pending_count_q + 5'd1;
        if (pending_count_q == 5'(FFT_SRC_LATENCY - 3)) pending_q <= 1'b0;
      end
      if (pending_q && pending_count_q == 5'(FFT_SRC_LATENCY - 3)) begin
        active_q <= 1'b1;
        active_job_q <= pending_job_q;
        active_beat_q <= '0;
        active_last_q <= BANK_ADDR_W'(fft_size_points(pending_job_q.size) / 2 - 1);
        begin
          logic [TAP_W:0] points;
          logic [TAP_W:0] distance;
          points   = (TAP_W + 1)'(fft_size_points(pending_job_q.size));
          distance = grid_keep_q[pending_job_q.grid];
          active_half_q <= points >> 1;
          active_keep_low_q <= distance;
          active_keep_high_q <= distance >= points ? '0 : points - distance;
        end
      end else if (active_q) begin
        active_beat_q <= active_beat_q + 1'b1;
        if (active_beat_q == active_last_q) active_q <= 1'b0;
      end
    end
  end

  // read data and band mask
  logic           read_valid_q;
  logic           read_first_q;
  logic           read_last_q;
  hoh_job_t       read_job_q;
  logic     [1:0] read_keep_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_first_q <= 1'b0;
      read_last_q  <= 1'b0;
      read_job_q   <= '0;
      read_keep_q  <= '0;
    end else begin
      read_valid_q <= active_q;
      if (active_q) begin
        read_first_q <= active_beat_q == '0;
        read_last_q  <= active_beat_q == active_last_q;
        read_job_q   <= active_job_q;
        for (int lane = 0; lane < 2; lane++) begin
          logic [TAP_W:0] index;
          index = {1'b0, active_beat_q, lane[0]};
          read_keep_q[lane] <= index < active_half_q ? index <= active_keep_low_q :
              index >= active_keep_high_q;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chest_fft_valid_o <= 1'b0;
      chest_fft_o <= '0;
    end else begin
      chest_fft_valid_o <= read_valid_q;
      if (read_valid_q) begin
        chest_fft_o.first <= read_first_q;
        chest_fft_o.last <= read_last_q;
        chest_fft_o.tag <= job_to_tag(read_job_q, 1'b0);
        chest_fft_o.sample0 <= read_keep_q[0] ? bank_data[read_job_q.grid][0] : '0;
        chest_fft_o.sample1 <= read_keep_q[1] ? bank_data[read_job_q.grid][1] : '0;
      end else begin
        chest_fft_o <= '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_cir_valid_o <= 1'b0;
      grid_cir_pdp_o <= '0;
      grid_cir_index_o <= '0;
      grid_cir_exponent_o <= '0;
    end else begin
      grid_cir_valid_o <= read_valid_q && read_first_q;
      if (read_valid_q && read_first_q) begin
        grid_cir_pdp_o <= read_job_q.pdp;
        grid_cir_index_o <= {read_job_q.antenna, read_job_q.grid[0]};
        grid_cir_exponent_o <= grid_exponent_q[read_job_q.grid];
      end
    end
  end

  // grid releases: after the last beat of a cir job, or both grids of a job that builds none
  typedef struct packed {
    logic [GRID_W-1:0] grid;
    hoh_owner_t        owner;
  } release_t;

  logic           release_push;
  release_t       release_in;
  logic           release_ready;
  logic           release_valid;
  release_t       release_head;
  logic     [1:0] pair_count_q;
  release_t       pair_q;
  logic           stream_release;

  assign stream_release = read_valid_q && read_last_q;

  // A stale cir job waits at the queue head while another release is pushed. Its slot's pdp
  // buffer is not released here, because the slot bookkeeping discards the slot and does that.
  assign job_discard = job_valid && job_stale && !stream_release && pair_count_q == '0;

  always_comb begin
    release_push = 1'b0;
    release_in   = '0;
    if (stream_release) begin
      release_push = 1'b1;
      release_in.grid = read_job_q.grid;
      release_in.owner = cir_owner(read_job_q);
    end else if (pair_count_q != '0) begin
      release_push = 1'b1;
      release_in = pair_q;
      release_in.grid = pair_q.grid | GRID_W'(pair_count_q == 2'd1);
    end else if (job_discard) begin
      release_push = 1'b1;
      release_in.grid = job_head.grid;
      release_in.owner = cir_owner(job_head);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_count_q <= '0;
      pair_q <= '0;
    end else begin
      if (store_summary_valid_i && store_summary_i.job.grid_valid && !store_summary_i.built) begin
        pair_count_q <= 2'd2;
        pair_q.grid  <= store_summary_i.job.grid;
        pair_q.owner <= owner_of(store_summary_i.job);
      end else if (pair_count_q != '0 && !stream_release) begin
        pair_count_q <= pair_count_q - 2'd1;
      end
    end
  end

  hoh_fifo #(
      .WIDTH($bits(release_t)),
      .DEPTH(RELEASE_DEPTH)
  ) u_release (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_i    (1'b0),
      .in_valid_i (release_push),
      .in_ready_o (release_ready),
      .in_data_i  (release_in),
      .out_valid_o(release_valid),
      .out_ready_i(1'b1),
      .out_data_o (release_head),
      .level_o    (unused_release_level)
  );

  assign chest_grid_release_valid_o = release_valid;
  assign chest_grid_release_grid_o = release_head.grid;
  assign chest_grid_release_owner_o = release_head.owner;

  assign grid_overflow_o = (|expand_overflow) || (pending_push && !pending_ready) ||
      (release_push && !release_ready);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
