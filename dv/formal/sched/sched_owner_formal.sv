module sched_owner_formal
  import hoh_pkg::*;
  import hoh_sched_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic       [       1:0] soft_reset,
    input logic                    take_valid,
    input hoh_owner_t              take_owner,
    input logic                    take_pdp_new,
    input logic                    chest_grid_valid,
    input logic       [GRID_W-1:0] chest_grid,
    input hoh_owner_t              chest_grid_owner,
    input logic                    chest_pdp_valid,
    input logic       [ PDP_W-1:0] chest_pdp,
    input hoh_owner_t              chest_pdp_owner,
    input logic                    drop_valid,
    input logic       [GRID_W-1:0] drop_grid,
    input hoh_owner_t              drop_owner,
    input logic                    drop_pdp,
    input logic                    mark_valid,
    input logic       [GRID_W-1:0] mark_grid,
    input hoh_owner_t              mark_owner
);

  logic pair_free_any;
  logic [GRID_W-2:0] pair_free;
  logic pdp_free_any;
  logic [PDP_W-1:0] pdp_free;
  logic [NUM_GRIDS-1:0] grid_busy;
  logic [NUM_GRIDS-1:0] grid_cir_queued;
  hoh_owner_t [NUM_GRIDS-1:0] grid_owner;
  logic [NUM_PDP-1:0] pdp_busy;
  hoh_owner_t [NUM_PDP-1:0] pdp_owner;
  logic [3:0] pending_cir;

  hoh_reservations #(
      .NUM_CARRIERS(2)
  ) dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .soft_reset_i              (soft_reset),
      .take_valid_i              (take_valid),
      .take_owner_i              (take_owner),
      .take_pdp_new_i            (take_pdp_new),
      .pair_free_any_o           (pair_free_any),
      .pair_free_o               (pair_free),
      .pdp_free_any_o            (pdp_free_any),
      .pdp_free_o                (pdp_free),
      .chest_grid_release_valid_i(chest_grid_valid),
      .chest_grid_release_grid_i (chest_grid),
      .chest_grid_release_owner_i(chest_grid_owner),
      .chest_pdp_release_valid_i (chest_pdp_valid),
      .chest_pdp_release_pdp_i   (chest_pdp),
      .chest_pdp_release_owner_i (chest_pdp_owner),
      .drop_release_valid_i      (drop_valid),
      .drop_release_grid_i       (drop_grid),
      .drop_release_owner_i      (drop_owner),
      .drop_release_pdp_i        (drop_pdp),
      .mark_cir_valid_i          (mark_valid),
      .mark_cir_grid_i           (mark_grid),
      .mark_cir_owner_i          (mark_owner),
      .grid_busy_o               (grid_busy),
      .grid_cir_queued_o         (grid_cir_queued),
      .grid_owner_o              (grid_owner),
      .pdp_busy_o                (pdp_busy),
      .pdp_owner_o               (pdp_owner),
      .pending_cir_o             (pending_cir)
  );

  // the scheduler asks for a new pdp buffer only when its slot holds none
  logic slot_holds_pdp;
  always_comb begin
    slot_holds_pdp = 1'b0;
    for (int pdp = 0; pdp < NUM_PDP; pdp++) begin
      if (pdp_busy[pdp] && same_slot_owner(pdp_owner[pdp], take_owner)) slot_holds_pdp = 1'b1;
    end
  end

  // one cycle of history, kept by hand for the solver
  logic past_valid_q;
  logic [NUM_GRIDS-1:0] past_busy_q;
  logic [NUM_GRIDS-1:0] past_owner_release_q;
  logic past_take_q;

  logic [NUM_GRIDS-1:0] owner_release;
  always_comb begin
    for (int grid = 0; grid < NUM_GRIDS; grid++) begin
      owner_release[grid] = soft_reset[grid_owner[grid].carrier] ||
          (chest_grid_valid && chest_grid == GRID_W'(grid) && chest_grid_owner == grid_owner[grid]) ||
          (drop_valid && drop_grid == GRID_W'(grid) && drop_owner == grid_owner[grid]);
    end
  end

  // the proof starts in reset
  initial past_valid_q = 1'b0;

  always_ff @(posedge clk) begin
    past_valid_q <= 1'b1;
    past_busy_q <= grid_busy;
    past_owner_release_q <= owner_release;
    past_take_q <= take_valid;
  end

  logic pdp_unique;
  logic pair_consistent;
  always_comb begin
    pdp_unique = 1'b1;
    for (int first = 0; first < NUM_PDP; first++) begin
      for (int second = first + 1; second < NUM_PDP; second++) begin
        if (pdp_busy[first] && pdp_busy[second] && same_slot_owner(
                pdp_owner[first], pdp_owner[second]
            )) begin
          pdp_unique = 1'b0;
        end
      end
    end
    pair_consistent = 1'b1;
    for (int pair = 0; pair < NUM_GRIDS / 2; pair++) begin
      if (grid_busy[2*pair] && grid_busy[2*pair+1] && grid_owner[2*pair] != grid_owner[2*pair+1]) begin
        pair_consistent = 1'b0;
      end
    end
  end

  always_comb begin
    if (!past_valid_q) assume (!rst_n);
    if (rst_n) begin
      assume (!take_valid || pair_free_any);
      assume (!take_valid || !take_pdp_new || (pdp_free_any && !slot_holds_pdp));
      assume (!take_valid || take_pdp_new || slot_holds_pdp);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (pdp_unique);
      assert (pair_consistent);
    end
    if (rst_n && past_valid_q) begin
      for (int grid = 0; grid < NUM_GRIDS; grid++) begin
        if (past_busy_q[grid] && !past_take_q && !past_owner_release_q[grid]) begin
          assert (grid_busy[grid]);
        end
      end
    end
  end

endmodule
