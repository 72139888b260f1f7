// The test plan's functional cover points, bound into the core of both builds.
module hoh_cover_points
  import hoh_pkg::*;
  import hoh_sched_pkg::*;
  import hoh_ctrl_pkg::*;
#(
    parameter bit RECEIVER = 1'b0,
    parameter int unsigned NUM_CARRIERS = 2,
    parameter int unsigned NUM_ENTRIES = 8,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES
) (
    input logic                               clk,
    input logic                               rst_n,
    input hoh_bw_e         [NUM_CARRIERS-1:0] carrier_bw,
    input hoh_entry_t      [   NUM_CELLS-1:0] entries,
    input logic                               op_valid,
    input logic                               op_firmware,
    input hoh_cmd_op_e                        op_command,
    input hoh_hw_op_e                         op_hardware,
    input hoh_cell_state_e                    op_state,
    input logic            [       IRQ_W-1:0] irq_event,
    input logic                               ring_full_drop,
    input logic                               dma_error,
    input logic                               snapshot_cancel,
    input logic            [  QUEUE_SLOT_W:0] occupancy,
    input logic            [   NUM_GRIDS-1:0] grid_busy,
    input logic            [     NUM_PDP-1:0] pdp_busy,
    input logic                               reader_start,
    input hoh_job_t                           reader_job,
    input logic                               eq_beat,
    input logic                               eq_mrc,
    input logic                               eq_drop
);

  function automatic string state_name(hoh_cell_state_e state);
    case (state)
      CELL_FREE: return "free";
      CELL_CONFIRM: return "confirm";
      CELL_PENDING: return "pending";
      CELL_TRACK: return "track";
      CELL_LOST: return "lost";
      default: return "other";
    endcase
  endfunction

  function automatic string bw_name(hoh_bw_e bw);
    case (bw)
      BW_1M4:  return "1m4";
      BW_3M:   return "3m";
      BW_5M:   return "5m";
      BW_10M:  return "10m";
      BW_15M:  return "15m";
      default: return "20m";
    endcase
  endfunction

  localparam string IRQ_NAMES[IRQ_W] = '{
      "record",
      "ring_full",
      "dma_error",
      "snapshot",
      "cell_pending",
      "cell_lost",
      "pending_timeout",
      "deadline_drop",
      "pps0",
      "pps1",
      "eq_drop",
      "replica_ready"
  };

  // cell-table transitions of the interface manual
  localparam string TRANSITIONS[10] = '{
      "free_to_confirm",
      "confirm_to_free",
      "confirm_to_pending",
      "pending_to_free",
      "pending_to_track",
      "free_to_pending",
      "track_to_lost",
      "lost_to_track",
      "track_to_free",
      "lost_to_free"
  };
  localparam string COMMANDS[3] = '{"seed", "table_ready", "drop"};
  localparam string BW_NAMES[6] = '{"1m4", "3m", "5m", "10m", "15m", "20m"};
  localparam string STATES[5] = '{"free", "confirm", "pending", "track", "lost"};

  // bins
  initial begin
    for (int carrier = 0; carrier < int'(NUM_CARRIERS); carrier++) begin
      foreach (BW_NAMES[bw]) begin
        for (int extended = 0; extended < 2; extended++) begin
          for (int tdd = 0; tdd < 2; tdd++) begin
            hoh_cover_pkg::declare($sformatf(
                                   "config_c%0d_%s_%s_%s",
                                   carrier,
                                   BW_NAMES[bw],
                                   extended ? "extended" : "normal",
                                   tdd ? "tdd" : "fdd"
                                   ));
          end
        end
      end
    end
    foreach (TRANSITIONS[index]) hoh_cover_pkg::declare({"cell_", TRANSITIONS[index]});
    foreach (COMMANDS[command]) begin
      foreach (STATES[state])
      hoh_cover_pkg::declare({"command_", COMMANDS[command], "_in_", STATES[state]});
    end
    for (int source = 0; source < IRQ_W; source++) begin
      if (RECEIVER ? source != IRQ_PPS1 : source != IRQ_EQ_DROP)
        hoh_cover_pkg::declare({"irq_", IRQ_NAMES[source]});
    end
    hoh_cover_pkg::declare("ring_full_drop");
    hoh_cover_pkg::declare("dma_error");
    hoh_cover_pkg::declare("snapshot_cancel");
    hoh_cover_pkg::declare("queue_32_places");
    hoh_cover_pkg::declare("queue_64_places");
    hoh_cover_pkg::declare("all_grids_busy");
    hoh_cover_pkg::declare("all_pdp_busy");
    hoh_cover_pkg::declare("index_wrap_in_window");
    if (RECEIVER) begin
      hoh_cover_pkg::declare("eq_mmse");
      hoh_cover_pkg::declare("eq_mrc");
      hoh_cover_pkg::declare("eq_drop");
    end
  end

  covergroup config_cg with function sample (int carrier, hoh_bw_e bw, bit extended, bit tdd);
    carrier_cp: coverpoint carrier {bins carrier[] = {[0 : NUM_CARRIERS - 1]};}
    bw_cp: coverpoint bw;
    extended_cp: coverpoint extended;
    tdd_cp: coverpoint tdd;
    config_cross: cross carrier_cp, bw_cp, extended_cp, tdd_cp;
  endgroup

  covergroup command_cg with function sample (hoh_cmd_op_e command, hoh_cell_state_e state);
    command_cp: coverpoint command {bins command[] = {OP_SEED, OP_TABLE_READY, OP_DROP};}
    state_cp: coverpoint state {
      bins state[] = {CELL_FREE, CELL_CONFIRM, CELL_PENDING, CELL_TRACK, CELL_LOST};
    }
    command_cross: cross command_cp, state_cp;
  endgroup

  covergroup event_cg with function sample (int source);
    source_cp: coverpoint source {bins source[] = {[0 : IRQ_W - 1]};}
  endgroup

  config_cg config_cover = new();
  command_cg command_cover = new();
  event_cg event_cover = new();

  // a tracked cell's carrier bandwidth, prefix and duplex, once on entering TRACK
  hoh_cell_state_e [NUM_CELLS-1:0] state_now;
  hoh_cell_state_e [NUM_CELLS-1:0] state_q;

  for (genvar index = 0; index < NUM_CELLS; index++) begin : g_state
    assign state_now[index] = entries[index].state;
  end

  // the entries are walked only in a cycle in which some state changes
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < int'(NUM_CELLS); index++) state_q[index] <= CELL_FREE;
    end else if (state_now != state_q) begin
      for (int index = 0; index < int'(NUM_CELLS); index++) begin
        hoh_cell_state_e state;
        int carrier;
        state   = entries[index].state;
        carrier = index / NUM_ENTRIES;
        state_q[index] <= state;
        if (state != state_q[index]) begin
          string name;
          name = {"cell_", state_name(state_q[index]), "_to_", state_name(state)};
          hoh_cover_pkg::hit(name);
          if (state == CELL_TRACK) begin
            hoh_cover_pkg::hit($sformatf(
                               "config_c%0d_%s_%s_%s",
                               carrier,
                               bw_name(
                                   carrier_bw[carrier]
                               ),
                               entries[index].params.extended_cp ? "extended" : "normal",
                               entries[index].params.tdd ? "tdd" : "fdd"
                               ));
            config_cover.sample(carrier, carrier_bw[carrier], entries[index].params.extended_cp,
                                entries[index].params.tdd);
          end
        end
      end
    end
  end

  // firmware commands in every state
  always @(posedge clk) begin
    if (rst_n && op_valid && op_firmware && op_command != OP_NONE) begin
      hoh_cover_pkg::hit({"command_", COMMANDS[int'(op_command)-1], "_in_", state_name(op_state)});
      command_cover.sample(op_command, op_state);
    end
  end

  // interrupt sources, ring and snapshot events, queue and reservation extremes
  always @(posedge clk) begin
    if (rst_n) begin
      if (irq_event != '0) begin
        for (int source = 0; source < IRQ_W; source++) begin
          if (irq_event[source]) begin
            hoh_cover_pkg::hit({"irq_", IRQ_NAMES[source]});
            event_cover.sample(source);
          end
        end
      end
      if (ring_full_drop) hoh_cover_pkg::hit("ring_full_drop");
      if (dma_error) hoh_cover_pkg::hit("dma_error");
      if (snapshot_cancel) hoh_cover_pkg::hit("snapshot_cancel");
      if (occupancy >= (QUEUE_SLOT_W + 1)'(32)) hoh_cover_pkg::hit("queue_32_places");
      if (occupancy == (QUEUE_SLOT_W + 1)'(QUEUE_DEPTH)) hoh_cover_pkg::hit("queue_64_places");
      if (grid_busy == '1) hoh_cover_pkg::hit("all_grids_busy");
      if (pdp_busy == '1) hoh_cover_pkg::hit("all_pdp_busy");
      if (reader_start && is_capture_job(
              reader_job.job_type
          ) && {1'b0, reader_job.start_index} + (INDEX_W + 1)'(job_span(
              reader_job.job_type, reader_job.size
          )) > (INDEX_W + 1)'(1) << INDEX_W) begin
        hoh_cover_pkg::hit("index_wrap_in_window");
      end
      if (RECEIVER && eq_beat) hoh_cover_pkg::hit(eq_mrc ? "eq_mrc" : "eq_mmse");
      if (RECEIVER && eq_drop) hoh_cover_pkg::hit("eq_drop");
    end
  end

  final hoh_cover_pkg::print_once();

endmodule

bind hoh_ofdmrx_core hoh_cover_points #(
    .RECEIVER    (RECEIVER),
    .NUM_CARRIERS(NUM_CARRIERS),
    .NUM_ENTRIES (ENTRIES_PER_CARRIER)
) cover_points (
    .clk            (clk),
    .rst_n          (core_rst_n),
    .carrier_bw     (regs_bw),
    .entries        (u_control.u_cell_ctrl.table_entries_o),
    .op_valid       (u_control.u_cell_ctrl.cell_table.op_q.valid),
    .op_firmware    (u_control.u_cell_ctrl.cell_table.op_q.firmware),
    .op_command     (u_control.u_cell_ctrl.cell_table.op_q.fw.op),
    .op_state       (u_control.u_cell_ctrl.cell_table.op_entry_now.state),
    .irq_event      (u_control.u_regs.regs_global.irq_event),
    .ring_full_drop (u_control.u_dma.full_drop),
    .dma_error      (u_control.u_dma.dma_irq_error_o),
    .snapshot_cancel(u_control.u_dma.dma_snap_cancel_o),
    .occupancy      (u_windows.u_sched.occupancy),
    .grid_busy      (u_windows.u_sched.grid_busy),
    .pdp_busy       (u_windows.u_sched.pdp_busy),
    .reader_start   (u_windows.sched_reader_start),
    .reader_job     (u_windows.sched_reader_job),
    .eq_beat        (m_axis_eq_tvalid && m_axis_eq_tready),
    .eq_mrc         (regs_shadow[0][hoh_ctrl_pkg::SHADOW_EQ_CTRL][0]),
    .eq_drop        (eq_drop)
);
