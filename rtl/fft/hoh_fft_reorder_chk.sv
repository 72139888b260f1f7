module hoh_fft_reorder_chk #(
    parameter int unsigned MAIN_ROWS = 4096,
    parameter int unsigned SIDE_ROWS = 1024,
    parameter int unsigned READ_W = 10,
    parameter int unsigned JOB_PTR_W = 5
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         main_write_q,
    input logic                         side1_write_q,
    input logic                         side2_write_q,
    input logic [$clog2(MAIN_ROWS)-1:0] main_row_q     [2],
    input logic [$clog2(SIDE_ROWS)-1:0] side_row_q     [2],
    input logic                         read_active_q,
    input logic                         read_split,
    input logic [           READ_W-1:0] read_beat_q,
    input logic [$clog2(MAIN_ROWS)-1:0] read_main_row,
    input logic                         read_row_last_q,
    input logic [$clog2(MAIN_ROWS)-1:0] bank_row_q     [2],
    input logic [$clog2(SIDE_ROWS)-1:0] read_side_row,
    input logic [          JOB_PTR_W:0] job_write_ptr_q,
    input logic [          JOB_PTR_W:0] job_read_ptr_q
);

  // a word is pending from its write until its last read
  logic main_pending [2][MAIN_ROWS];
  logic side1_pending[2][SIDE_ROWS];
  logic side2_pending[2][SIDE_ROWS];
  logic read_final;
  logic overwrite;
  logic early_read;

  assign read_final = !read_split || read_beat_q >= READ_W'(512);

  always_comb begin
    overwrite  = 1'b0;
    early_read = 1'b0;
    for (int bank = 0; bank < 2; bank++) begin
      overwrite |= main_write_q && main_pending[bank][main_row_q[bank]]
          && !(read_active_q && read_final && read_main_row == main_row_q[bank]);
      overwrite |= side1_write_q && side1_pending[bank][side_row_q[bank]];
      overwrite |= side2_write_q && side2_pending[bank][side_row_q[bank]];
      early_read |= read_active_q && !main_pending[bank][read_main_row];
      early_read |= read_active_q && read_split
          && !(side1_pending[bank][read_side_row] && side2_pending[bank][read_side_row]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < 2; bank++) begin
        for (int row = 0; row < MAIN_ROWS; row++) main_pending[bank][row] <= 1'b0;
        for (int row = 0; row < SIDE_ROWS; row++) begin
          side1_pending[bank][row] <= 1'b0;
          side2_pending[bank][row] <= 1'b0;
        end
      end
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        if (read_active_q && read_final) begin
          main_pending[bank][read_main_row] <= 1'b0;
          if (read_split) begin
            side1_pending[bank][read_side_row] <= 1'b0;
            side2_pending[bank][read_side_row] <= 1'b0;
          end
        end
        if (main_write_q) main_pending[bank][main_row_q[bank]] <= 1'b1;
        if (side1_write_q) side1_pending[bank][side_row_q[bank]] <= 1'b1;
        if (side2_write_q) side2_pending[bank][side_row_q[bank]] <= 1'b1;
      end
    end
  end

  a_no_overwrite :
  assert property (@(posedge clk) rst_n |-> !overwrite);

  a_no_early_read :
  assert property (@(posedge clk) rst_n |-> !early_read);

  // read row and its copies
  a_read_row_range :
  assert property (@(posedge clk) rst_n |-> 32'(read_main_row) < MAIN_ROWS);

  a_read_row_last :
  assert property (@(posedge clk) rst_n |->
      read_row_last_q == (32'(read_main_row) == MAIN_ROWS - 1));

  a_bank_rows :
  assert property (@(posedge clk) rst_n |->
      bank_row_q[0] == read_main_row && bank_row_q[1] == read_main_row);

  // job table
  localparam int unsigned JOB_SLOTS = 2 ** JOB_PTR_W;

  logic [JOB_PTR_W:0] job_count;

  assign job_count = job_write_ptr_q - job_read_ptr_q;

  a_jobs_in_table :
  assert property (@(posedge clk) rst_n |-> 32'(job_count) <= JOB_SLOTS);

  // split jobs
  c_split_read :
  cover property (@(posedge clk) rst_n && read_active_q && read_split);

endmodule

bind hoh_fft_reorder hoh_fft_reorder_chk #(
    .MAIN_ROWS(MAIN_ROWS),
    .SIDE_ROWS(SIDE_ROWS),
    .READ_W   (READ_W),
    .JOB_PTR_W(JOB_PTR_W)
) u_hoh_fft_reorder_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .main_write_q   (main_write_q),
    .side1_write_q  (side1_write_q),
    .side2_write_q  (side2_write_q),
    .main_row_q     (main_row_q),
    .side_row_q     (side_row_q),
    .read_active_q  (read_active_q),
    .read_split     (read_job_q.split),
    .read_beat_q    (read_beat_q),
    .read_main_row  (read_main_row),
    .read_row_last_q(read_row_last_q),
    .bank_row_q     (bank_row_q),
    .read_side_row  (read_side_row),
    .job_write_ptr_q(job_write_ptr_q),
    .job_read_ptr_q (job_read_ptr_q)
);
