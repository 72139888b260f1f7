// a checker reads only the parts of the bound module's buses that its properties need
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module hoh_reservations_chk
  import hoh_pkg::*;
  import hoh_sched_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 2
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic       [NUM_CARRIERS-1:0] soft_reset_i,
    input logic                          take_valid_i,
    input logic                          take_pdp_new_i,
    input logic                          pair_free_any_o,
    input logic                          pdp_free_any_o,
    input logic                          chest_grid_release_valid_i,
    input logic       [      GRID_W-1:0] chest_grid_release_grid_i,
    input hoh_owner_t                    chest_grid_release_owner_i,
    input logic                          drop_release_valid_i,
    input logic       [      GRID_W-1:0] drop_release_grid_i,
    input hoh_owner_t                    drop_release_owner_i,
    input logic       [   NUM_GRIDS-1:0] grid_busy_q,
    input hoh_owner_t [   NUM_GRIDS-1:0] grid_owner_q,
    input logic       [     NUM_PDP-1:0] pdp_busy_q,
    input hoh_owner_t [     NUM_PDP-1:0] pdp_owner_q
);

  // a grid is freed only by its own owner or by its carrier's soft reset
  logic [NUM_GRIDS-1:0] owner_release;
  always_comb begin
    for (int grid = 0; grid < NUM_GRIDS; grid++) begin
      owner_release[grid] = soft_reset_i[grid_owner_q[grid].carrier] ||
          (chest_grid_release_valid_i && chest_grid_release_grid_i == GRID_W'(grid) &&
           chest_grid_release_owner_i == grid_owner_q[grid]) ||
          (drop_release_valid_i && drop_release_grid_i == GRID_W'(grid) &&
           drop_release_owner_i == grid_owner_q[grid]);
    end
  end

  // one owner per slot's pdp buffer, one owner per grid pair
  logic pdp_unique;
  logic pair_consistent;
  always_comb begin
    pdp_unique = 1'b1;
    for (int first = 0; first < NUM_PDP; first++) begin
      for (int second = first + 1; second < NUM_PDP; second++) begin
        if (pdp_busy_q[first] && pdp_busy_q[second] && same_slot_owner(
                pdp_owner_q[first], pdp_owner_q[second]
            )) begin
          pdp_unique = 1'b0;
        end
      end
    end
    pair_consistent = 1'b1;
    for (int pair = 0; pair < NUM_GRIDS / 2; pair++) begin
      if (grid_busy_q[2*pair] && grid_busy_q[2*pair+1] &&
          grid_owner_q[2*pair] != grid_owner_q[2*pair+1]) begin
        pair_consistent = 1'b0;
      end
    end
  end

  for (genvar grid = 0; grid < NUM_GRIDS; grid++) begin : g_grid
    release_by_owner_a :
    assert property (@(posedge clk)
        rst_n && grid_busy_q[grid] && !take_valid_i ##1 rst_n && !grid_busy_q[grid] |->
        $past(
        owner_release[grid]
    ));
  end

  pdp_single_owner_a :
  assert property (@(posedge clk) rst_n |-> pdp_unique);

  pair_single_owner_a :
  assert property (@(posedge clk) rst_n |-> pair_consistent);

  take_free_a :
  assert property (@(posedge clk) rst_n && take_valid_i |->
      pair_free_any_o && (!take_pdp_new_i || pdp_free_any_o));

endmodule

bind hoh_reservations hoh_reservations_chk #(.NUM_CARRIERS(NUM_CARRIERS)) u_chk (.*);
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
