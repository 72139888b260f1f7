// a checker reads only the parts of the bound module's buses that its properties need
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module hoh_cell_table_chk
  import hoh_pkg::*;
  import hoh_ctrl_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = NUM_CARRIERS_MAX,
    parameter int unsigned NUM_ENTRIES = ENTRIES_PER_CARRIER_MAX,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic       [NUM_CARRIERS-1:0] carrier_active_i,
    input logic       [NUM_CARRIERS-1:0] active_q,
    input hoh_entry_t [   NUM_CELLS-1:0] entry_q,
    input logic                          regs_cmd_valid_i,
    input logic                          table_cmd_ready_o,
    input logic                          confirm_hw_valid_i,
    input logic                          table_hw_ready_o
);

  // entries whose state or generation changed in this cycle
  hoh_entry_t [NUM_CELLS-1:0] entry_prev_q;
  logic stopping_q;
  logic [NUM_CELLS-1:0] changed;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_prev_q <= '0;
      stopping_q   <= 1'b0;
    end else begin
      entry_prev_q <= entry_q;
      stopping_q   <= |(active_q & ~carrier_active_i);
    end
  end
  always_comb begin
    for (int index = 0; index < NUM_CELLS; index++) begin
      changed[index] = entry_q[index].state != entry_prev_q[index].state ||
          entry_q[index].gen != entry_prev_q[index].gen;
    end
  end

  // the pipeline applies one operation per cycle, to one entry
  one_operation_a :
  assert property (@(posedge clk) rst_n && !stopping_q |-> $onehot0(changed));

  // a firmware command waits while a hardware transition is offered
  hardware_first_a :
  assert property (@(posedge clk) rst_n && confirm_hw_valid_i |-> !table_cmd_ready_o);

  // the generation of an entry moves only when it is freed
  for (genvar index = 0; index < NUM_CELLS; index++) begin : g_gen
    gen_on_free_a :
    assert property (@(posedge clk) rst_n && entry_q[index].gen != entry_prev_q[index].gen |->
        entry_q[index].state == CELL_FREE);
  end

endmodule

bind hoh_cell_table hoh_cell_table_chk #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .NUM_ENTRIES (NUM_ENTRIES)
) u_chk (.*);
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
