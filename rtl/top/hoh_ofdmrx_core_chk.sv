module hoh_ofdmrx_core_chk
  import hoh_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = NUM_CARRIERS_MAX,
    localparam int unsigned NUM_STREAMS = NUM_ANTENNAS * NUM_CARRIERS,
    localparam int unsigned FFT_SOURCES = 3,
    localparam int unsigned COUNT_W = 32,
    localparam int unsigned OUTSTANDING_MAX = hoh_ctrl_pkg::RECORD_QUEUE_DEPTH + 1,
    localparam int unsigned SNAP_BEATS = 136
) (
    input logic clk,
    input logic core_rst_n,

    input logic [NUM_CARRIERS-1:0] regs_soft_reset,
    input logic [NUM_CARRIERS-1:0] regs_enable,
    input logic [ NUM_STREAMS-1:0] s_axis_tready_o,

    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_arready,
    input logic s_axil_bvalid,
    input logic s_axil_rvalid,
    input logic m_axi_awvalid,
    input logic m_axi_wvalid,
    input logic m_axi_bready,

    input logic [NUM_CARRIERS-1:0] timebase_running,
    input logic [NUM_CARRIERS-1:0] timebase_tick,
    input logic [NUM_CARRIERS-1:0][INDEX_W-1:0] timebase_index,
    input logic [NUM_STREAMS-1:0] ingress_sample_valid,
    input logic [NUM_STREAMS-1:0][INDEX_W-1:0] ingress_sample_index,

    input logic [FFT_SOURCES-1:0] fft_src_valid,

    input logic chest_dma_snap_valid,
    input logic chest_dma_snap_ready,
    input logic chest_snap_last,

    input logic [CYCLE_W-1:0] now_q,
    input logic [CYCLE_W-1:0] sched_now,
    input logic [CYCLE_W-1:0] chest_now,
    input logic [CYCLE_W-1:0] asm_now,

    input logic asm_dma_rec_valid,
    input logic dma_irq_record,
    input logic [COUNT_W-1:0] dma_regs_full_drops,
    input logic [COUNT_W-1:0] dma_regs_stop_drops,
    input logic [COUNT_W-1:0] dma_regs_queue_drops
);

  default clocking @(posedge clk);
  endclocking

  // quiet ports in reset
  a_quiet_in_reset :
  assert property (!core_rst_n |-> !(|s_axis_tready_o) && !s_axil_awready && !s_axil_wready &&
                   !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid && !m_axi_awvalid &&
                   !m_axi_wvalid && !m_axi_bready);

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_stream
    localparam int unsigned CARRIER = stream / NUM_ANTENNAS;

    a_ready_stopped :
    assert property (core_rst_n && (regs_soft_reset[CARRIER] || !regs_enable[CARRIER]) ##1
        core_rst_n && (regs_soft_reset[CARRIER] || !regs_enable[CARRIER]) |->
        !s_axis_tready_o[stream]);

    // one index per tick period, published in the cycle after the tick that closes it
    a_publish_after_tick :
    assert property (core_rst_n && !regs_soft_reset[CARRIER] && timebase_tick[CARRIER] &&
        timebase_running[CARRIER] |=>
        !core_rst_n || regs_soft_reset[CARRIER] || ingress_sample_valid[stream]);

    a_publish_only_after_tick :
    assert property (core_rst_n && !regs_soft_reset[CARRIER] && ingress_sample_valid[stream] |->
        $past(
        timebase_tick[CARRIER]
    ));

    a_publish_closed_index :
    assert property (core_rst_n && !regs_soft_reset[CARRIER] && ingress_sample_valid[stream] |->
        ingress_sample_index[stream] == $past(
        timebase_index[CARRIER]
    ) - 1'b1);
  end

  // the fft input is never driven by two executors at once
  a_one_fft_source :
  assert property (core_rst_n |-> $onehot0(fft_src_valid));

  // The dma counts the 136 snapshot beats itself, so the estimator's last flag must fall on the
  // beat that the count ends with.
  localparam int unsigned SNAP_BEAT_W = $clog2(SNAP_BEATS);
  localparam logic [SNAP_BEAT_W-1:0] SNAP_LAST = SNAP_BEAT_W'(SNAP_BEATS - 1);

  logic [SNAP_BEAT_W-1:0] snap_beat_q;
  logic snap_take;

  assign snap_take = chest_dma_snap_valid && chest_dma_snap_ready;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) snap_beat_q <= '0;
    else if (snap_take) snap_beat_q <= (snap_beat_q == SNAP_LAST) ? '0 : snap_beat_q + 1'b1;
  end

  a_snap_last :
  assert property (core_rst_n && snap_take |-> chest_snap_last == (snap_beat_q == SNAP_LAST));

  // Deadlines are formed and compared in different units, each with its own cycle counter. The
  // counters agree only because they leave the same reset in the same cycle.
  a_cycle_counters :
  assert property (core_rst_n |-> sched_now == now_q && chest_now == now_q && asm_now == now_q);

  // released records are either written, dropped or still held by the dma
  logic [COUNT_W-1:0] released_q;
  logic [COUNT_W-1:0] settled_q;
  logic [COUNT_W-1:0] full_drops_q;
  logic [COUNT_W-1:0] stop_drops_q;
  logic [COUNT_W-1:0] queue_drops_q;
  logic [1:0] drop_steps;

  assign drop_steps = 2'(dma_regs_full_drops != full_drops_q) +
      2'(dma_regs_stop_drops != stop_drops_q) + 2'(dma_regs_queue_drops != queue_drops_q);

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      released_q <= '0;
      settled_q <= '0;
      full_drops_q <= '0;
      stop_drops_q <= '0;
      queue_drops_q <= '0;
    end else begin
      released_q <= released_q + COUNT_W'(asm_dma_rec_valid);
      settled_q <= settled_q + COUNT_W'(dma_irq_record) + COUNT_W'(drop_steps);
      full_drops_q <= dma_regs_full_drops;
      stop_drops_q <= dma_regs_stop_drops;
      queue_drops_q <= dma_regs_queue_drops;
    end
  end

  // A drop counter is a register and steps one cycle after the release it drops, as specified,
  // so the step is taken off in the cycle it shows rather than a cycle later. A record released
  // into the full queue then never counts as outstanding, and the bound stays exact.
  a_records_balance :
  assert property (core_rst_n |->
      (released_q - settled_q - COUNT_W'(drop_steps)) <= OUTSTANDING_MAX);

  a_records_settled_released :
  assert property (core_rst_n |-> settled_q <= released_q);

endmodule

bind hoh_ofdmrx_core hoh_ofdmrx_core_chk #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_chk (
    .sched_now           (u_windows.u_sched.now_q),
    .fft_src_valid       (u_windows.fft_src_valid),
    .chest_now           (u_measure.u_chan_est.now_q),
    .asm_now             (u_control.u_cell_ctrl.record_asm.now_q),
    .asm_dma_rec_valid   (u_control.asm_dma_rec_valid),
    .dma_irq_record      (u_control.dma_irq_record),
    .dma_regs_full_drops (u_control.dma_regs_full_drops),
    .dma_regs_stop_drops (u_control.dma_regs_stop_drops),
    .dma_regs_queue_drops(u_control.dma_regs_queue_drops),
    .*
);
