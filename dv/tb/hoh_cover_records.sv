// Rows of the interface manual's table of meeting requests at the record release.
module hoh_cover_records
  import hoh_pkg::*;
  import hoh_ctrl_pkg::*;
#(
    parameter int unsigned NUM_CELLS = 16
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic       [NUM_CELLS-1:0] due,
    input hoh_entry_t [NUM_CELLS-1:0] entries
);

  initial begin
    hoh_cover_pkg::declare("meet_records_one_cycle");
    hoh_cover_pkg::declare("meet_drop_record_release");
  end

  logic [NUM_CELLS-1:0] due_q;
  logic [NUM_CELLS-1:0][GEN_W-1:0] gen_q;

  always @(posedge clk) begin
    due_q <= due;
    for (int index = 0; index < int'(NUM_CELLS); index++) gen_q[index] <= entries[index].gen;
    if (rst_n) begin
      if ($countones(due) > 1) hoh_cover_pkg::hit("meet_records_one_cycle");

      // a drop applied in the release cycle shows as FREE with the generation advanced after it
      for (int index = 0; index < int'(NUM_CELLS); index++) begin
        if (due_q[index] && entries[index].state == CELL_FREE && entries[index].gen != gen_q[index]) begin
          hoh_cover_pkg::hit("meet_drop_record_release");
        end
      end
    end
  end

  final hoh_cover_pkg::print_once();

endmodule

bind hoh_record_asm hoh_cover_records #(
    .NUM_CELLS(NUM_CELLS)
) cover_meetings (
    .clk    (clk),
    .rst_n  (rst_n),
    .due    (due),
    .entries(table_entries_i)
);
