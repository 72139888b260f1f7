module hoh_scheduler_link_chk
  import hoh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic          ctrl_cmd_valid_i,
    input logic          ctrl_cmd_ready_o,
    input hoh_loop_cmd_t ctrl_cmd_i,
    input logic          track_cmd_valid_i,
    input logic          track_cmd_ready_o,
    input hoh_loop_cmd_t track_cmd_i,
    input logic          loop_cmd_valid_o,
    input logic          loop_cmd_ready_i,
    input hoh_loop_cmd_t loop_cmd_o,
    input logic          cmd_from_track
);

  default clocking @(posedge clk);
  endclocking

  // one source takes each accepted command, and it is the command offered
  ctrl_take_a :
  assert property (rst_n && ctrl_cmd_ready_o |->
      ctrl_cmd_valid_i && loop_cmd_valid_o && loop_cmd_ready_i && loop_cmd_o == ctrl_cmd_i);

  track_take_a :
  assert property (rst_n && track_cmd_ready_o |->
      track_cmd_valid_i && loop_cmd_valid_o && loop_cmd_ready_i && loop_cmd_o == track_cmd_i);

  one_take_a :
  assert property (rst_n |-> !(ctrl_cmd_ready_o && track_cmd_ready_o));

  no_loss_a :
  assert property (rst_n && loop_cmd_valid_o && loop_cmd_ready_i |->
      ctrl_cmd_ready_o || track_cmd_ready_o);

  // after a refused offer with both sources waiting, the other source is offered next
  turn_a :
  assert property (rst_n && ctrl_cmd_valid_i && track_cmd_valid_i && !loop_cmd_ready_i ##1
      rst_n && ctrl_cmd_valid_i && track_cmd_valid_i |-> cmd_from_track != $past(
      cmd_from_track
  ));

endmodule

bind hoh_scheduler_link hoh_scheduler_link_chk u_chk (.*);
