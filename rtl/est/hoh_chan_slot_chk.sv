// verilator lint_off UNUSEDSIGNAL
module hoh_chan_slot_chk
  import hoh_pkg::*;
  import hoh_chan_pkg::*;
#(
    parameter int unsigned NUM_CONTEXTS = 32,
    localparam int unsigned CONTEXT_W = $clog2(NUM_CONTEXTS)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   apply,
    input logic                   fresh,
    input logic                   summary,
    input logic [  CONTEXT_W-1:0] context_index,
    input logic [PARAM_SET_W-1:0] param_set
);

  // the set of the first window of each slot, as the windows arrive
  logic [NUM_CONTEXTS-1:0] known_q;
  logic [NUM_CONTEXTS-1:0][PARAM_SET_W-1:0] set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_q <= '0;
      set_q   <= '0;
    end else if (apply) begin
      if (fresh) known_q[context_index] <= 1'b0;
      if (summary && (fresh || !known_q[context_index])) begin
        known_q[context_index] <= 1'b1;
        set_q[context_index]   <= param_set;
      end
    end
  end

  // every window of a slot was rotated with one parameter set
  a_one_set :
  assert property (@(posedge clk) rst_n && apply && summary && !fresh && known_q[context_index] |->
      param_set == set_q[context_index])
  else $error("a window of set %0d in a slot begun on set %0d", param_set, set_q[context_index]);

endmodule

bind hoh_chan_slot hoh_chan_slot_chk #(
    .NUM_CONTEXTS(NUM_CONTEXTS)
) u_hoh_chan_slot_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .apply        (event_apply),
    .fresh        (event_fresh),
    .summary      (event_now.kind == EVENT_SUMMARY),
    .context_index(event_context),
    .param_set    (event_now.summary.job.param_set)
);
