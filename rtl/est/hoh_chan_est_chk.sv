// a checker reads only the parts of the bound module's buses that its properties need
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module hoh_chan_est_chk
  import hoh_pkg::*;
  import hoh_sched_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 2,
    parameter int unsigned NUM_ENTRIES = 8,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES,
    localparam int unsigned CELL_IDX_W = $clog2(NUM_CELLS)
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic          [NUM_CARRIERS-1:0] soft_reset_i,
    input hoh_cell_cfg_t [   NUM_CELLS-1:0] cell_cfg_i,

    input logic                            post_elem_valid_i,
    input hoh_elem_beat_t                  post_elem_beat_i,
    input logic                            regs_pilot_wr_valid_i,
    input logic                            regs_pilot_rd_valid_i,
    input logic           [CELL_IDX_W-1:0] regs_pilot_cell_i,
    input logic           [ NUM_CELLS-1:0] ls_table_read,

    input logic                     chest_job_valid_o,
    input logic                     chest_job_ready_i,
    input hoh_job_t                 chest_job_o,
    input logic                     sched_chest_start_i,
    input logic                     chest_ready_o,
    input logic                     chest_fft_valid_o,
    input hoh_fft_in_t              chest_fft_o,
    input logic                     chest_grid_release_valid_o,
    input logic        [GRID_W-1:0] chest_grid_release_grid_o,
    input logic                     chest_pdp_release_valid_o,
    input logic                     chest_meas_valid_o,
    input hoh_meas_t                chest_meas_o,
    input logic                     chest_snap_valid_o,
    input logic                     chest_snap_ready_i,
    input logic        [      63:0] chest_snap_data_o,
    input logic                     chest_snap_last_o,

    input logic                    store_overflow,
    input logic                    grid_overflow,
    input logic                    slot_overflow,
    input logic                    slot_overwrite,
    input logic [NUM_PDP-1:0][2:0] pdp_count,
    input logic                    job_stale
);

  // grids handed over by symbol-4 results, each given back once
  logic [NUM_GRIDS-1:0]                 held_q;
  logic [NUM_GRIDS-1:0][ CARRIER_W-1:0] held_carrier_q;
  logic [NUM_GRIDS-1:0][CELL_IDX_W-1:0] held_cell_q;
  logic [NUM_GRIDS-1:0][     GEN_W-1:0] held_gen_q;
  logic [NUM_GRIDS-1:0]                 orphan_q;
  logic                                 grid_arrives;

  always_comb begin
    hoh_tag_t tag;
    tag = post_elem_beat_i.tag;
    grid_arrives = post_elem_valid_i && post_elem_beat_i.first && !tag.inverse &&
        (tag.job_type inside {JOB_TRACK, JOB_DATA}) && tag.grid_valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      held_carrier_q <= '0;
      held_cell_q <= '0;
      held_gen_q <= '0;
      orphan_q <= '0;
    end else begin
      for (int grid = 0; grid < NUM_GRIDS; grid++) begin
        // A soft reset frees the grid in the scheduler, as does the removal of a stale cir job, so
        // one late release is still allowed.
        if (held_q[grid] && (soft_reset_i[held_carrier_q[grid]] ||
                             cell_cfg_i[held_cell_q[grid]].gen != held_gen_q[grid])) begin
          held_q[grid]   <= 1'b0;
          orphan_q[grid] <= 1'b1;
        end
        if (chest_grid_release_valid_o && chest_grid_release_grid_o == GRID_W'(grid)) begin
          held_q[grid]   <= 1'b0;
          orphan_q[grid] <= 1'b0;
        end
        if (grid_arrives && (post_elem_beat_i.tag.grid | GRID_W'(1)) == (GRID_W'(grid) | GRID_W'(1)))
        begin
          held_q[grid] <= 1'b1;
          held_carrier_q[grid] <= post_elem_beat_i.tag.carrier;
          held_cell_q[grid] <= CELL_IDX_W'(post_elem_beat_i.tag.carrier * NUM_ENTRIES +
                                          32'(post_elem_beat_i.tag.entry));
          held_gen_q[grid] <= post_elem_beat_i.tag.gen;
          orphan_q[grid] <= 1'b0;
        end
      end
    end
  end

  assert property (@(posedge clk) rst_n && chest_grid_release_valid_o |->
      held_q[chest_grid_release_grid_o] || orphan_q[chest_grid_release_grid_o])
  else $error("hoh_chan_est: grid %0d released without being held", chest_grid_release_grid_o);

  assert property (@(posedge clk) rst_n && grid_arrives |->
      !held_q[post_elem_beat_i.tag.grid] && !held_q[post_elem_beat_i.tag.grid | GRID_W'(1)])
  else $error("hoh_chan_est: grid pair handed over twice");

  // one measurement per cell and slot
  localparam int unsigned SLOT_GAP = 100_000;

  logic [ NUM_CELLS-1:0]             seen_q;
  logic [ NUM_CELLS-1:0][SLOT_W-1:0] last_slot_q;
  logic [ NUM_CELLS-1:0][ GEN_W-1:0] last_gen_q;
  logic [ NUM_CELLS-1:0][      16:0] age_q;
  logic [CELL_IDX_W-1:0]             meas_cell;

  assign meas_cell = CELL_IDX_W'(chest_meas_o.carrier * NUM_ENTRIES + 32'(chest_meas_o.entry));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= '0;
      last_slot_q <= '0;
      last_gen_q <= '0;
      age_q <= '0;
    end else begin
      for (int index = 0; index < NUM_CELLS; index++) begin
        if (age_q[index] != '1) age_q[index] <= age_q[index] + 1'b1;
      end
      if (chest_meas_valid_o) begin
        seen_q[meas_cell] <= 1'b1;
        last_slot_q[meas_cell] <= chest_meas_o.slot;
        last_gen_q[meas_cell] <= chest_meas_o.gen;
        age_q[meas_cell] <= '0;
      end
    end
  end

  assert property (@(posedge clk) rst_n && chest_meas_valid_o |->
      !(seen_q[meas_cell] && last_slot_q[meas_cell] == chest_meas_o.slot &&
      last_gen_q[meas_cell] == chest_meas_o.gen && age_q[meas_cell] < 17'(SLOT_GAP)))
  else
    $error("hoh_chan_est: second measurement of cell %0d slot %0d", meas_cell, chest_meas_o.slot);

  // buffers and queues never overflow
  logic pdp_in_range;

  always_comb begin
    pdp_in_range = 1'b1;
    for (int pdp = 0; pdp < NUM_PDP; pdp++) begin
      if (pdp_count[pdp] > 3'd4) pdp_in_range = 1'b0;
    end
  end

  assert property (@(posedge clk) rst_n |-> pdp_in_range)
  else $error("hoh_chan_est: more than four cirs in one pdp buffer");

  assert property (@(posedge clk) rst_n |-> !(store_overflow || grid_overflow || slot_overflow))
  else $error("hoh_chan_est: internal queue overflow");

  assert property (@(posedge clk) rst_n |-> !slot_overwrite)
  else $error("hoh_chan_est: unfinished slot overwritten");

  // firmware and hardware never meet on a pilot table
  assert property (@(posedge clk) rst_n && (regs_pilot_wr_valid_i || regs_pilot_rd_valid_i) |->
      !ls_table_read[regs_pilot_cell_i])
  else $error("hoh_chan_est: pilot table access while the hardware reads it");

  for (genvar number = 0; number < NUM_CELLS; number++) begin : g_table_state
    assert property (@(posedge clk) rst_n && ls_table_read[number] |->
        cell_cfg_i[number].state inside {CELL_TRACK, CELL_LOST})
    else $error("hoh_chan_est: pilot table %0d read outside TRACK and LOST", number);
  end

  // handshakes
  // A stalled job and snapshot word are kept in registers and compared outside the assertions,
  // which see one bit each, because an assertion that reads a wide word is slow in simulation.
  logic            job_stall_q;
  hoh_job_t        job_held_q;
  logic            snap_stall_q;
  logic     [63:0] snap_held_q;
  logic            snap_last_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_stall_q      <= 1'b0;
      job_held_q       <= '0;
      snap_stall_q     <= 1'b0;
      snap_held_q      <= '0;
      snap_last_held_q <= 1'b0;
    end else begin
      job_stall_q  <= chest_job_valid_o && !chest_job_ready_i;
      snap_stall_q <= chest_snap_valid_o && !chest_snap_ready_i;
      if (chest_job_valid_o && !chest_job_ready_i) begin
        job_held_q <= chest_job_o;
      end
      if (chest_snap_valid_o && !chest_snap_ready_i) begin
        snap_held_q      <= chest_snap_data_o;
        snap_last_held_q <= chest_snap_last_o;
      end
    end
  end

  logic job_changed;
  logic snap_changed;

  assign job_changed = job_stall_q && !(chest_job_valid_o && chest_job_o == job_held_q);
  assign snap_changed = snap_stall_q && !(chest_snap_valid_o && chest_snap_data_o == snap_held_q &&
      chest_snap_last_o == snap_last_held_q);

  assert property (@(posedge clk) rst_n |-> (!job_changed || job_stale))
  else $error("hoh_chan_est: cir job withdrawn or changed before it was taken");

  assert property (@(posedge clk) rst_n |-> !snap_changed)
  else $error("hoh_chan_est: snapshot word withdrawn or changed before it was taken");

  assert property (@(posedge clk) rst_n && sched_chest_start_i |-> chest_ready_o)
  else $error("hoh_chan_est: staging reader started while busy");

  assert property (@(posedge clk) rst_n && chest_fft_valid_o && !chest_fft_o.last |=>
      !rst_n || (chest_fft_valid_o && !chest_fft_o.first))
  else $error("hoh_chan_est: gap in the fft input of a cir job");

  logic [15:0] start_delay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_delay_q <= '0;
    end else begin
      start_delay_q <= {start_delay_q[14:0], sched_chest_start_i};
    end
  end

  assert property (@(posedge clk) rst_n && start_delay_q[15] |->
      chest_fft_valid_o && chest_fft_o.first)
  else $error("hoh_chan_est: first fft beat not 16 cycles after the start pulse");

endmodule

bind hoh_chan_est hoh_chan_est_chk #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .NUM_ENTRIES (NUM_ENTRIES)
) u_hoh_chan_est_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .soft_reset_i              (soft_reset_i),
    .cell_cfg_i                (cell_cfg_i),
    .post_elem_valid_i         (post_elem_valid_i),
    .post_elem_beat_i          (post_elem_beat_i),
    .regs_pilot_wr_valid_i     (regs_pilot_wr_valid_i),
    .regs_pilot_rd_valid_i     (regs_pilot_rd_valid_i),
    .regs_pilot_cell_i         (regs_pilot_cell_i),
    .ls_table_read             (ls_table_read),
    .chest_job_valid_o         (chest_job_valid_o),
    .chest_job_ready_i         (chest_job_ready_i),
    .chest_job_o               (chest_job_o),
    .sched_chest_start_i       (sched_chest_start_i),
    .chest_ready_o             (chest_ready_o),
    .chest_fft_valid_o         (chest_fft_valid_o),
    .chest_fft_o               (chest_fft_o),
    .chest_grid_release_valid_o(chest_grid_release_valid_o),
    .chest_grid_release_grid_o (chest_grid_release_grid_o),
    .chest_pdp_release_valid_o (chest_pdp_release_valid_o),
    .chest_meas_valid_o        (chest_meas_valid_o),
    .chest_meas_o              (chest_meas_o),
    .chest_snap_valid_o        (chest_snap_valid_o),
    .chest_snap_ready_i        (chest_snap_ready_i),
    .chest_snap_data_o         (chest_snap_data_o),
    .chest_snap_last_o         (chest_snap_last_o),
    .store_overflow            (store_overflow),
    .grid_overflow             (grid_overflow),
    .slot_overflow             (slot_overflow),
    .slot_overwrite            (slot_overwrite),
    .pdp_count                 (pdp_count),
    .job_stale                 (u_grid.job_stale)
);
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
