module hoh_reservations
  import hoh_pkg::*;
  import hoh_sched_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CARRIERS-1:0] soft_reset_i,

    // taken by a starting grid job
    input  logic                    take_valid_i,
    input  hoh_owner_t              take_owner_i,
    input  logic                    take_pdp_new_i,
    output logic                    pair_free_any_o,
    output logic       [GRID_W-2:0] pair_free_o,
    output logic                    pdp_free_any_o,
    output logic       [ PDP_W-1:0] pdp_free_o,

    // releases from the channel estimator
    input logic                    chest_grid_release_valid_i,
    input logic       [GRID_W-1:0] chest_grid_release_grid_i,
    input hoh_owner_t              chest_grid_release_owner_i,
    input logic                    chest_pdp_release_valid_i,
    input logic       [ PDP_W-1:0] chest_pdp_release_pdp_i,
    input hoh_owner_t              chest_pdp_release_owner_i,

    // releases of dropped or stale cir jobs
    input logic                    drop_release_valid_i,
    input logic       [GRID_W-1:0] drop_release_grid_i,
    input hoh_owner_t              drop_release_owner_i,
    input logic                    drop_release_pdp_i,

    // cir job queued for a grid
    input logic                    mark_cir_valid_i,
    input logic       [GRID_W-1:0] mark_cir_grid_i,
    input hoh_owner_t              mark_cir_owner_i,

    output logic       [NUM_GRIDS-1:0] grid_busy_o,
    output logic       [NUM_GRIDS-1:0] grid_cir_queued_o,
    output hoh_owner_t [NUM_GRIDS-1:0] grid_owner_o,
    output logic       [  NUM_PDP-1:0] pdp_busy_o,
    output hoh_owner_t [  NUM_PDP-1:0] pdp_owner_o,
    output logic       [          3:0] pending_cir_o
);

  logic       [NUM_GRIDS-1:0] grid_busy_q;
  logic       [NUM_GRIDS-1:0] grid_cir_queued_q;
  hoh_owner_t [NUM_GRIDS-1:0] grid_owner_q;
  logic       [  NUM_PDP-1:0] pdp_busy_q;
  hoh_owner_t [  NUM_PDP-1:0] pdp_owner_q;

  // free pair and buffer
  always_comb begin
    pair_free_any_o = 1'b0;
    pair_free_o = '0;
    for (int pair = NUM_PAIRS - 1; pair >= 0; pair--) begin
      if (!grid_busy_q[2*pair] && !grid_busy_q[2*pair+1]) begin
        pair_free_any_o = 1'b1;
        pair_free_o = (GRID_W - 1)'(pair);
      end
    end
    pdp_free_any_o = 1'b0;
    pdp_free_o = '0;
    for (int pdp = NUM_PDP - 1; pdp >= 0; pdp--) begin
      if (!pdp_busy_q[pdp]) begin
        pdp_free_any_o = 1'b1;
        pdp_free_o = PDP_W'(pdp);
      end
    end
  end

  // grids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_busy_q <= '0;
      grid_cir_queued_q <= '0;
      grid_owner_q <= '0;
    end else begin
      for (int grid = 0; grid < NUM_GRIDS; grid++) begin
        logic release_grid;
        release_grid = 1'b0;
        if (chest_grid_release_valid_i && chest_grid_release_grid_i == GRID_W'(grid) &&
            grid_owner_q[grid] == chest_grid_release_owner_i) begin
          release_grid = 1'b1;
        end
        if (drop_release_valid_i && drop_release_grid_i == GRID_W'(grid) &&
            grid_owner_q[grid] == drop_release_owner_i) begin
          release_grid = 1'b1;
        end
        if (soft_reset_i[grid_owner_q[grid].carrier]) begin
          release_grid = 1'b1;
        end

        if (take_valid_i && pair_free_any_o && pair_free_o == (GRID_W - 1)'(grid / 2)) begin
          grid_busy_q[grid] <= 1'b1;
          grid_cir_queued_q[grid] <= 1'b0;
          grid_owner_q[grid] <= take_owner_i;
        end else if (grid_busy_q[grid] && release_grid) begin
          grid_busy_q[grid] <= 1'b0;
          grid_cir_queued_q[grid] <= 1'b0;
        end else if (grid_busy_q[grid] && mark_cir_valid_i && mark_cir_grid_i == GRID_W'(grid) &&
                     grid_owner_q[grid] == mark_cir_owner_i) begin
          grid_cir_queued_q[grid] <= 1'b1;
        end
      end
    end
  end

  // pdp buffers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pdp_busy_q  <= '0;
      pdp_owner_q <= '0;
    end else begin
      for (int pdp = 0; pdp < NUM_PDP; pdp++) begin
        logic release_pdp;
        release_pdp = 1'b0;
        if (chest_pdp_release_valid_i && chest_pdp_release_pdp_i == PDP_W'(pdp) && same_slot_owner(
                pdp_owner_q[pdp], chest_pdp_release_owner_i
            )) begin
          release_pdp = 1'b1;
        end
        if (drop_release_valid_i && drop_release_pdp_i && same_slot_owner(
                pdp_owner_q[pdp], drop_release_owner_i
            )) begin
          release_pdp = 1'b1;
        end
        if (soft_reset_i[pdp_owner_q[pdp].carrier]) begin
          release_pdp = 1'b1;
        end

        if (take_valid_i && take_pdp_new_i && pdp_free_any_o && pdp_free_o == PDP_W'(pdp)) begin
          pdp_busy_q[pdp]  <= 1'b1;
          pdp_owner_q[pdp] <= take_owner_i;
        end else if (pdp_busy_q[pdp] && release_pdp) begin
          pdp_busy_q[pdp] <= 1'b0;
        end
      end
    end
  end

  // grids still owed a queue place
  always_comb begin
    pending_cir_o = '0;
    for (int grid = 0; grid < NUM_GRIDS; grid++) begin
      pending_cir_o = pending_cir_o + 4'(grid_busy_q[grid] && !grid_cir_queued_q[grid]);
    end
  end

  assign grid_busy_o = grid_busy_q;
  assign grid_cir_queued_o = grid_cir_queued_q;
  assign grid_owner_o = grid_owner_q;
  assign pdp_busy_o = pdp_busy_q;
  assign pdp_owner_o = pdp_owner_q;

endmodule
