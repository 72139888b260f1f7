// Rows of the interface manual's table of meeting requests at the record release. Records of
// several cells meet when their release cycles are equal, which the assembly then serializes.
module hoh_cover_records
  import hoh_pkg::*;
  import hoh_ctrl_pkg::*;
#(
    parameter  int unsigned NUM_CELLS  = 16,
    localparam int unsigned CELL_IDX_W = $clog2(NUM_CELLS)
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic       [ NUM_CELLS-1:0] due,
    input logic                        release_valid,
    input logic       [CELL_IDX_W-1:0] release_cell,
    input hoh_entry_t [ NUM_CELLS-1:0] entries
);

  initial begin
    hoh_cover_pkg::declare("meet_records_one_cycle");
    hoh_cover_pkg::declare("meet_drop_record_release");
  end

  logic release_valid_q;
  logic [CELL_IDX_W-1:0] release_cell_q;
  logic [GEN_W-1:0] release_gen_q;

  always @(posedge clk) begin
    release_valid_q <= release_valid;
    release_cell_q  <= release_cell;
    release_gen_q   <= entries[release_cell].gen;
    if (rst_n) begin
      if ($countones(due) > 1) hoh_cover_pkg::hit("meet_records_one_cycle");

      // a drop applied in the release cycle shows as FREE with the generation advanced after it
      if (release_valid_q && entries[release_cell_q].state == CELL_FREE &&
          entries[release_cell_q].gen != release_gen_q) begin
        hoh_cover_pkg::hit("meet_drop_record_release");
      end
    end
  end

  final hoh_cover_pkg::print_once();

endmodule

bind hoh_record_asm hoh_cover_records #(
    .NUM_CELLS(NUM_CELLS)
) cover_meetings (
    .clk          (clk),
    .rst_n        (rst_n),
    .due          (due),
    .release_valid(out_valid_q[ASM_LEAD-5]),
    .release_cell (release_cell),
    .entries      (table_entries_i)
);
