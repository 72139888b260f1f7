// verilator lint_off UNUSEDSIGNAL
module hoh_track_loop_chk
  import hoh_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       load_valid_i,
    input logic                       load_ready_o,
    input logic                       meas_accept,
    input logic                       sequence_idle,
    input logic                       sequence_push,
    input logic                       loop_cmd_valid_o,
    input logic                       loop_cmd_ready_i,
    input hoh_loop_cmd_t              loop_cmd_o,
    input logic                       track_valid_o,
    input hoh_lock_e                  track_lock_o,
    input logic                       track_timing_valid_o,
    input logic                       track_freq_valid_o,
    input logic          [       4:0] step,
    input logic                       step_done,
    input logic          [SLOT_W-1:0] step_slot
);

  localparam logic [4:0] STEP_LAST = 5'd30;

  // measurements in the sequencer
  logic armed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else if (meas_accept) begin
      armed_q <= 1'b1;
    end else if (track_valid_o || (sequence_idle && !sequence_push)) begin
      armed_q <= 1'b0;
    end
  end

  // one result per accepted measurement
  a_result_follows_measurement :
  assert property (@(posedge clk) rst_n && track_valid_o |-> armed_q);

  a_one_measurement_at_a_time :
  assert property (@(posedge clk) rst_n && meas_accept |-> sequence_idle);

  a_result_once :
  assert property (@(posedge clk) rst_n && track_valid_o |=> !rst_n || !track_valid_o);

  // command hold-over until accepted
  a_command_held :
  assert property (@(posedge clk) rst_n && loop_cmd_valid_o && !loop_cmd_ready_i |=>
      !rst_n || (loop_cmd_valid_o && $stable(
      loop_cmd_o
  )));

  a_command_sets :
  assert property (@(posedge clk) rst_n && loop_cmd_valid_o |->
      loop_cmd_o.set_timing && loop_cmd_o.set_freq);

  // loads only between measurements
  a_load_idle :
  assert property (@(posedge clk) rst_n && load_valid_i && load_ready_o |-> sequence_idle);

  // ranges
  a_step_range :
  assert property (@(posedge clk) rst_n |-> step <= STEP_LAST);

  // the masked-slot walk reads subframes 0 to 9 only
  a_step_slot_range :
  assert property (@(posedge clk) rst_n && step_done |-> step_slot <= SLOT_W'(19));

  a_frequency_needs_timing :
  assert property (@(posedge clk) rst_n && track_valid_o && track_freq_valid_o |->
      track_timing_valid_o);

  a_holdover_unmeasured :
  assert property (@(posedge clk) rst_n && track_valid_o && track_lock_o == LOCK_HOLDOVER |->
      !track_timing_valid_o);

  a_locked_measured :
  assert property (@(posedge clk) rst_n && track_valid_o && track_lock_o == LOCK_LOCKED |->
      track_timing_valid_o);

endmodule
// verilator lint_on UNUSEDSIGNAL

bind hoh_track_loop hoh_track_loop_chk u_hoh_track_loop_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .load_valid_i        (load_valid_i),
    .load_ready_o        (load_ready_o),
    .meas_accept         (state_rd_en),
    .sequence_idle       (step_q == ST_IDLE),
    .sequence_push       (step_q == ST_PUSH),
    .loop_cmd_valid_o    (loop_cmd_valid_o),
    .loop_cmd_ready_i    (loop_cmd_ready_i),
    .loop_cmd_o          (loop_cmd_o),
    .track_valid_o       (track_valid_o),
    .track_lock_o        (track_lock_o),
    .track_timing_valid_o(track_timing_valid_o),
    .track_freq_valid_o  (track_freq_valid_o),
    .step                (step_q),
    .step_done           (step_done),
    .step_slot           (meas_q.slot)
);
