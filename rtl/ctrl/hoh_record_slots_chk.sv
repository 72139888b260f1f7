// a checker reads only the parts of the bound module's buses that its properties need
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module hoh_record_slots_chk
  import hoh_pkg::*;
  import hoh_ctrl_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = NUM_CARRIERS_MAX,
    parameter int unsigned NUM_ENTRIES = ENTRIES_PER_CARRIER_MAX,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES,
    localparam int unsigned ENTRY_BITS = $clog2(NUM_ENTRIES)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [NUM_CARRIERS-1:0] timebase_tick_i,
    input logic [   NUM_CELLS-1:0] fire,
    input logic [   NUM_CELLS-1:0] cmp2_exact_q
);

  // an exact slot end is found two cycles after its tick
  for (genvar index = 0; index < NUM_CELLS; index++) begin : g_cell
    fire_after_tick_a :
    assert property (@(posedge clk) rst_n && fire[index] && cmp2_exact_q[index] |-> $past(
        timebase_tick_i[index>>ENTRY_BITS], 2
    ));
  end

endmodule

bind hoh_record_slots hoh_record_slots_chk #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .NUM_ENTRIES (NUM_ENTRIES)
) u_chk (.*);
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
