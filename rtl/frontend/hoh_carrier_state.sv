module hoh_carrier_state
  import hoh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic regs_active_i,
    input logic regs_soft_reset_i,
    input logic timebase_running_i,
    input logic ingress_sample_valid_i,
    input logic [INDEX_W-1:0] ingress_sample_index_i,

    output logic carrier_stop_o,
    output logic frontend_stop_o,
    output logic [INDEX_W-1:0] carrier_index_o,
    output logic [WRAPS_W-1:0] carrier_wraps_o
);

  // Units behind the front end treat a disabled carrier like one in soft reset, because both
  // free its entries, jobs, reservations and results.
  assign carrier_stop_o  = !regs_active_i;

  // the decimators and the searcher restart with every carrier start
  assign frontend_stop_o = regs_soft_reset_i || !timebase_running_i;

  // last published index, the scheduler's view of the capture store
  logic [INDEX_W-1:0] index_q;
  logic [WRAPS_W-1:0] wraps_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) index_q <= '0;
    else if (carrier_stop_o) index_q <= '0;
    else if (ingress_sample_valid_i) index_q <= ingress_sample_index_i;
  end

  // index wraps modulo 3, counted beside the index so that both change together
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wraps_q <= '0;
    else if (carrier_stop_o) wraps_q <= '0;
    else if (ingress_sample_valid_i && index_q[INDEX_W-1] && !ingress_sample_index_i[INDEX_W-1]) begin
      wraps_q <= (wraps_q == WRAPS_W'(2)) ? '0 : wraps_q + WRAPS_W'(1);
    end
  end

  assign carrier_index_o = index_q;
  assign carrier_wraps_o = wraps_q;

endmodule
