// Interrupt sources and the rows of the interface manual's table of meeting requests that the
// register block resolves.
module hoh_cover_regs
  import hoh_pkg::*;
  import hoh_ctrl_pkg::*;
#(
    parameter bit RECEIVER = 1'b0,
    parameter int unsigned NUM_CARRIERS = 2,
    parameter int unsigned NUM_ENTRIES = 8,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES,
    localparam int unsigned ENTRY_BITS = $clog2(NUM_ENTRIES)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          write_ready,
    input logic                          read_ready,
    input logic                          global_write,
    input logic       [            11:0] offset,
    input logic       [            31:0] write_data,
    input logic       [       IRQ_W-1:0] irq_event,
    input logic       [  RING_PTR_W-1:0] ring_wr,
    input logic                          snapshot_cancelled,
    input logic       [NUM_CARRIERS-1:0] soft_reset,
    input logic                          command_valid,
    input logic       [      CELL_W-1:0] command_target,
    input logic                          pilot_access,
    input logic       [      CELL_W-1:0] pilot_cell,
    input hoh_entry_t [   NUM_CELLS-1:0] entries
);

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

  initial begin
    for (int source = 0; source < IRQ_W; source++) begin
      if (RECEIVER ? source != IRQ_PPS1 : source != IRQ_EQ_DROP)
        hoh_cover_pkg::declare({"irq_", IRQ_NAMES[source]});
    end
    hoh_cover_pkg::declare("snapshot_cancel");
    hoh_cover_pkg::declare("meet_axil_read_write");
    hoh_cover_pkg::declare("meet_irq_clear_event");
    hoh_cover_pkg::declare("meet_irq_two_events");
    hoh_cover_pkg::declare("meet_ring_rd_write_wr_advance");
    hoh_cover_pkg::declare("meet_soft_reset_command");
    hoh_cover_pkg::declare("meet_pilot_access_free_to_confirm");
    hoh_cover_pkg::declare("meet_pilot_access_pending_to_free");
  end

  covergroup event_cg with function sample (int source);
    source_cp: coverpoint source {bins source[] = {[0 : IRQ_W - 1]};}
  endgroup

  event_cg event_cover = new();

  logic [RING_PTR_W-1:0] ring_wr_q;
  logic snapshot_cancelled_q;
  logic pilot_access_q;
  int pilot_index_q;
  hoh_cell_state_e pilot_state_q;

  always @(posedge clk) begin
    int pilot_index;
    pilot_index = ((int'(pilot_cell) >> ENTRY_W) << ENTRY_BITS) |
        (int'(pilot_cell) & (NUM_ENTRIES - 1));
    ring_wr_q <= ring_wr;
    snapshot_cancelled_q <= snapshot_cancelled;
    pilot_access_q <= pilot_access && pilot_index < int'(NUM_CELLS);
    pilot_index_q <= pilot_index;
    if (pilot_index < int'(NUM_CELLS)) pilot_state_q <= entries[pilot_index].state;
    if (rst_n) begin
      for (int source = 0; source < IRQ_W; source++) begin
        if (irq_event[source]) begin
          hoh_cover_pkg::hit({"irq_", IRQ_NAMES[source]});
          event_cover.sample(source);
        end
      end
      if (snapshot_cancelled && !snapshot_cancelled_q) hoh_cover_pkg::hit("snapshot_cancel");
      if (write_ready && read_ready) hoh_cover_pkg::hit("meet_axil_read_write");
      if (global_write && offset == 12'h020 && |(write_data[IRQ_W-1:0] & irq_event)) begin
        hoh_cover_pkg::hit("meet_irq_clear_event");
      end
      if ($countones(irq_event) > 1) hoh_cover_pkg::hit("meet_irq_two_events");
      if (global_write && offset == 12'h110 && ring_wr != ring_wr_q) begin
        hoh_cover_pkg::hit("meet_ring_rd_write_wr_advance");
      end

      if (command_valid && soft_reset[command_target[CELL_W-1-:CARRIER_W]]) begin
        hoh_cover_pkg::hit("meet_soft_reset_command");
      end

      // the entry's state after the access cycle against the state the access was checked on
      if (pilot_access_q && pilot_state_q == CELL_FREE &&
          entries[pilot_index_q].state == CELL_CONFIRM) begin
        hoh_cover_pkg::hit("meet_pilot_access_free_to_confirm");
      end
      if (pilot_access_q && pilot_state_q == CELL_PENDING &&
          entries[pilot_index_q].state == CELL_FREE) begin
        hoh_cover_pkg::hit("meet_pilot_access_pending_to_free");
      end
    end
  end

  final hoh_cover_pkg::print_once();

endmodule

bind hoh_regs hoh_cover_regs #(
    .RECEIVER    (RECEIVER),
    .NUM_CARRIERS(NUM_CARRIERS),
    .NUM_ENTRIES (NUM_ENTRIES)
) cover_meetings (
    .clk               (clk),
    .rst_n             (rst_n),
    .write_ready       (acc_state_q == ACC_IDLE && aw_valid_q && w_valid_q && !b_valid_q),
    .read_ready        (ar_valid_q && !r_valid_q),
    .global_write      (regs_global.global_write),
    .offset            (acc_addr[11:0]),
    .write_data        (regs_global.acc_wdata_i),
    .irq_event         (regs_global.irq_event),
    .ring_wr           (regs_global.dma_regs_status_i.wr),
    .snapshot_cancelled(regs_global.snap_cancelled_q),
    .soft_reset        (regs_soft_reset_o),
    .command_valid     (regs_cmd_valid_o),
    .command_target    (regs_cmd_o.target),
    .pilot_access      (table_access && in_pilot),
    .pilot_cell        (cell_sel),
    .entries           (table_entries_i)
);
