// a checker reads only the parts of the bound module's buses that its properties need
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module hoh_record_asm_chk
  import hoh_pkg::*;
  import hoh_ctrl_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = NUM_CARRIERS_MAX,
    parameter int unsigned NUM_ENTRIES = ENTRIES_PER_CARRIER_MAX,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES,
    localparam int unsigned CELL_IDX_W = $clog2(NUM_CELLS),
    localparam int unsigned ENTRY_BITS = $clog2(NUM_ENTRIES)
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input hoh_bw_e [NUM_CARRIERS-1:0]                carrier_bw_i,
    input logic    [     CYCLE_W-1:0]                now_q,
    input logic    [   NUM_CELLS-1:0]                fire,
    input logic    [   NUM_CELLS-1:0][LATENCY_W-1:0] slots_late,
    input logic    [   NUM_CELLS-1:0]                due,
    input logic                                      select_valid,
    input logic    [  CELL_IDX_W-1:0]                select_cell,
    input logic    [   NUM_CELLS-1:0]                rel_pending_q,
    input logic    [   NUM_CELLS-1:0][  CYCLE_W-1:0] rel_cycle_q,
    input logic                                      asm_dma_rec_valid_o,
    input logic    [  CELL_IDX_W-1:0]                release_cell
);

  // every slot end found sets its release D after the cycle of its tick, two cycles before an
  // exact find and the reported cycles before a late one
  for (genvar index = 0; index < NUM_CELLS; index++) begin : g_cell
    release_cycle_a :
    assert property (@(posedge clk) rst_n && fire[index] |=>
        !rst_n || (rel_pending_q[index] && rel_cycle_q[index] == $past(
        now_q
    ) + bw_record_latency(
        $past(carrier_bw_i[index>>ENTRY_BITS])
    ) - (ASM_LEAD + 2) - CYCLE_W'($past(
        slots_late[index]
    ))));
  end

  // the release cycle: a record selected at its due cycle leaves exactly ASM_LEAD later, which
  // makes the record valid exactly D after the tick
  // Due selections are delayed here rather than by ##ASM_LEAD, and the reset clears those in
  // flight. A disable clause costs the simulator far more than the delay line.
  logic [ASM_LEAD-1:0] lead_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_q <= '0;
    end else begin
      lead_q <= ASM_LEAD'({lead_q, select_valid && due[select_cell]});
    end
  end

  release_exact_a :
  assert property (@(posedge clk) rst_n && lead_q[ASM_LEAD-1] |-> release_cell == $past(
      select_cell, ASM_LEAD
  ));

endmodule

bind hoh_record_asm hoh_record_asm_chk #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .NUM_ENTRIES (NUM_ENTRIES)
) u_chk (.*);
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
