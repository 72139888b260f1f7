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
    localparam int unsigned CELL_IDX_W = $clog2(NUM_CELLS),
    localparam int unsigned ENTRY_BITS = $clog2(NUM_ENTRIES)
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic    [NUM_CARRIERS-1:0]              timebase_tick_i,
    input hoh_bw_e [NUM_CARRIERS-1:0]              carrier_bw_i,
    input logic    [   NUM_CELLS-1:0]              fire,
    input logic    [   NUM_CELLS-1:0]              fire_exact,
    input logic    [   NUM_CELLS-1:0]              late_start,
    input logic    [   NUM_CELLS-1:0]              armed_q,
    input logic    [   NUM_CELLS-1:0]              cmp2_near_q,
    input logic    [   NUM_CELLS-1:0]              cmd_pending_q,
    input logic    [   NUM_CELLS-1:0]              cmd_stale_q,
    input logic    [   NUM_CELLS-1:0]              cmd_withdraw,
    input logic    [   NUM_CELLS-1:0][INDEX_W-1:0] cmd_index_q,
    input logic                                    first_write,
    input logic    [  CELL_IDX_W-1:0]              first_cell,
    input logic    [      SLOT_W-1:0]              first_slot,
    input logic    [     INDEX_W-1:0]              first_base,
    input logic    [            13:0]              first1_last_q
);

  // last index of the first slot, less the command index
  function automatic logic [INDEX_W-1:0] first_lead(hoh_bw_e bw, logic [SLOT_W-1:0] slot,
                                                    logic [INDEX_W-1:0] base, logic [13:0] last,
                                                    logic [INDEX_W-1:0] command);
    return base + INDEX_W'(slot) * INDEX_W'(bw_slot_samples(bw)) + INDEX_W'(last) - command;
  endfunction

  logic first_taken;
  logic [INDEX_W-1:0] lead;
  assign first_taken = first_write && cmd_pending_q[first_cell] && !cmd_stale_q[first_cell] &&
      !cmd_withdraw[first_cell];
  assign lead = first_lead(
      carrier_bw_i[int'(first_cell)>>ENTRY_BITS],
      first_slot,
      first_base,
      first1_last_q,
      cmd_index_q[first_cell]
  );

  // the first slot ends at or after the command index, and the slot before it ends earlier
  first_follows_command_a :
  assert property (@(posedge clk) disable iff (!rst_n) first_taken |->
                   lead < INDEX_W'(bw_slot_samples(
      carrier_bw_i[int'(first_cell)>>ENTRY_BITS]
  )));

  for (genvar index = 0; index < NUM_CELLS; index++) begin : g_cell
    // an exact slot end is found two cycles after its tick
    fire_after_tick_a :
    assert property (@(posedge clk) rst_n && fire_exact[index] |-> $past(
        timebase_tick_i[index>>ENTRY_BITS], 2
    ));

    // a passed slot end lies within the distance whose release cycle is formed
    late_near_a :
    assert property (@(posedge clk) disable iff (!rst_n) late_start[index] |-> cmp2_near_q[index]);

    fire_armed_a :
    assert property (@(posedge clk) disable iff (!rst_n) fire[index] |-> armed_q[index]);
  end

endmodule

bind hoh_record_slots hoh_record_slots_chk #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .NUM_ENTRIES (NUM_ENTRIES)
) u_chk (.*);
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
