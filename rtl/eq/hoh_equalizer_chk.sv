// verilator lint_off UNUSEDSIGNAL
module hoh_equalizer_chk
  import hoh_pkg::*;
  import hoh_eq_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               soft_reset_i,
    input logic               m_axis_eq_tvalid,
    input logic               m_axis_eq_tready,
    input logic [TDATA_W-1:0] m_axis_eq_tdata,
    input logic [        1:0] m_axis_eq_tuser,
    input logic               m_axis_eq_tlast,
    input logic               elem_valid,
    input logic               result_valid,
    input logic               fifo_in_valid,
    input logic               fifo_in_ready
);

  // stream handshake
  a_tvalid_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axis_eq_tvalid);

  a_beat_held :
  assert property (@(posedge clk) rst_n && m_axis_eq_tvalid && !m_axis_eq_tready |=>
      !rst_n || (m_axis_eq_tvalid && $stable(
      {m_axis_eq_tdata, m_axis_eq_tuser, m_axis_eq_tlast}
  )));

  a_control_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(
      {m_axis_eq_tvalid, elem_valid, result_valid}
  ));

  a_beat_known :
  assert property (@(posedge clk) rst_n && m_axis_eq_tvalid |-> !$isunknown(
      {m_axis_eq_tdata, m_axis_eq_tuser, m_axis_eq_tlast}
  ));

  a_reserved_zero :
  assert property (@(posedge clk) rst_n && m_axis_eq_tvalid |->
      m_axis_eq_tdata[TDATA_W-1:118] == '0);

  // a drop beat only ends a symbol cut by a soft reset
  a_drop_beat_last :
  assert property (@(posedge clk) rst_n && m_axis_eq_tvalid && m_axis_eq_tuser[0] |->
      m_axis_eq_tlast && m_axis_eq_tdata[95:0] == '0);

  // an admitted symbol always fits
  a_fifo_room :
  assert property (@(posedge clk) rst_n && fifo_in_valid |-> fifo_in_ready);

endmodule
// verilator lint_on UNUSEDSIGNAL

bind hoh_equalizer hoh_equalizer_chk u_hoh_equalizer_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .soft_reset_i    (soft_reset_i),
    .m_axis_eq_tvalid(m_axis_eq_tvalid),
    .m_axis_eq_tready(m_axis_eq_tready),
    .m_axis_eq_tdata (m_axis_eq_tdata),
    .m_axis_eq_tuser (m_axis_eq_tuser),
    .m_axis_eq_tlast (m_axis_eq_tlast),
    .elem_valid      (elem_valid),
    .result_valid    (result_valid),
    .fifo_in_valid   (u_out.fifo_in_valid),
    .fifo_in_ready   (u_out.fifo_in_ready)
);
