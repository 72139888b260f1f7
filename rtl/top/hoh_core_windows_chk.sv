module hoh_core_windows_chk
  import hoh_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = NUM_CARRIERS_MAX,
    parameter int unsigned ENTRIES_PER_CARRIER = ENTRIES_PER_CARRIER_MAX,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * ENTRIES_PER_CARRIER
) (
    input logic clk,
    input logic core_rst_n,

    input hoh_cell_cfg_t [NUM_CELLS-1:0] cell_cfg,
    input hoh_bw_e [NUM_CARRIERS-1:0] timebase_bw,
    input logic sched_reader_start,
    // verilator lint_off UNUSEDSIGNAL
    input hoh_job_t sched_reader_job
    // verilator lint_on UNUSEDSIGNAL
);

  default clocking @(posedge clk);
  endclocking

  // The generator reads the cell table a few cycles behind, so a data window may be queued
  // that long after its cell left TRACK, and then waits at most its record budget.
  localparam int unsigned TABLE_LAG = NUM_CELLS + 16;
  localparam int unsigned AWAY_W = CYCLE_W;

  logic [NUM_CELLS-1:0][AWAY_W-1:0] away_q;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      away_q <= '0;
    end else begin
      for (int number = 0; number < NUM_CELLS; number++) begin
        if (cell_cfg[number].state == CELL_TRACK) away_q[number] <= '0;
        else if (away_q[number] != '1) away_q[number] <= away_q[number] + 1'b1;
      end
    end
  end

  // no data window of a serving cell outside TRACK
  a_data_only_in_track :
  assert property (core_rst_n && sched_reader_start && sched_reader_job.job_type == JOB_DATA |->
      away_q[sched_reader_job.carrier*ENTRIES_PER_CARRIER+32'(sched_reader_job.entry)] <=
      hoh_sched_pkg::sched_record_budget(
      timebase_bw[sched_reader_job.carrier]
  ) + TABLE_LAG);

endmodule

bind hoh_core_windows hoh_core_windows_chk #(
    .NUM_CARRIERS       (NUM_CARRIERS),
    .ENTRIES_PER_CARRIER(ENTRIES_PER_CARRIER)
) u_chk (
    .cell_cfg(sched_cell_cfg),
    .*
);
