// Queue and reservation extremes and capture windows across the index wrap, bound into the
// window scheduler.
module hoh_cover_sched
  import hoh_pkg::*;
  import hoh_sched_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic     [QUEUE_SLOT_W:0] occupancy,
    input logic     [ NUM_GRIDS-1:0] grid_busy,
    input logic     [   NUM_PDP-1:0] pdp_busy,
    input logic                      reader_start,
    input hoh_job_t                  reader_job
);

  initial begin
    hoh_cover_pkg::declare("queue_32_places");
    hoh_cover_pkg::declare("queue_64_places");
    hoh_cover_pkg::declare("all_grids_busy");
    hoh_cover_pkg::declare("all_pdp_busy");
    hoh_cover_pkg::declare("index_wrap_in_window");
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (occupancy >= (QUEUE_SLOT_W + 1)'(32)) hoh_cover_pkg::hit("queue_32_places");
      if (occupancy == (QUEUE_SLOT_W + 1)'(QUEUE_DEPTH)) hoh_cover_pkg::hit("queue_64_places");
      if (grid_busy == '1) hoh_cover_pkg::hit("all_grids_busy");
      if (pdp_busy == '1) hoh_cover_pkg::hit("all_pdp_busy");

      // the window's last sample lies past the largest index
      if (reader_start && is_capture_job(
              reader_job.job_type
          ) && {1'b0, reader_job.start_index} + (INDEX_W + 1)'(job_span(
              reader_job.job_type, reader_job.size
          )) > (INDEX_W + 1)'(1) << INDEX_W) begin
        hoh_cover_pkg::hit("index_wrap_in_window");
      end
    end
  end

  final hoh_cover_pkg::print_once();

endmodule

bind hoh_window_sched hoh_cover_sched cover_queue (
    .clk         (clk),
    .rst_n       (rst_n),
    .occupancy   (occupancy),
    .grid_busy   (grid_busy),
    .pdp_busy    (pdp_busy),
    .reader_start(sched_reader_start_o),
    .reader_job  (sched_reader_job_o)
);
