// The test plan's functional cover points that need the whole core, bound into the core of both
// builds. A configuration bin counts a cell only once the window reader has started a capture
// window of the cell in TRACK, so that the carrier ran at that bandwidth with the cell's prefix
// and duplex.
module hoh_cover_points
  import hoh_pkg::*;
  import hoh_ctrl_pkg::*;
#(
    parameter bit RECEIVER = 1'b0,
    parameter int unsigned NUM_CARRIERS = 2,
    parameter int unsigned NUM_ENTRIES = 8,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES,
    localparam int unsigned NUM_STREAMS = 2 * NUM_CARRIERS
) (
    input logic                          clk,
    input logic                          rst_n,
    input hoh_bw_e    [NUM_CARRIERS-1:0] carrier_bw,
    input logic       [NUM_CARRIERS-1:0] carrier_enable,
    input hoh_entry_t [   NUM_CELLS-1:0] entries,
    input logic                          reader_start,
    input hoh_job_t                      reader_job,
    input logic       [ NUM_STREAMS-1:0] sample_beat,
    input logic                          eq_beat,
    input logic                          eq_mrc,
    input logic                          eq_drop
);

  localparam string BW_NAMES[6] = '{"1m4", "3m", "5m", "10m", "15m", "20m"};

  function automatic string config_name(int carrier, hoh_bw_e bw, bit extended, bit tdd);
    return $sformatf(
        "config_c%0d_%s_%s_%s",
        carrier,
        BW_NAMES[int'(bw)],
        extended ? "extended" : "normal",
        tdd ? "tdd" : "fdd"
    );
  endfunction

  // bins
  initial begin
    for (int carrier = 0; carrier < int'(NUM_CARRIERS); carrier++) begin
      foreach (BW_NAMES[bw]) begin
        for (int extended = 0; extended < 2; extended++) begin
          for (int tdd = 0; tdd < 2; tdd++) begin
            hoh_cover_pkg::declare(config_name(carrier, hoh_bw_e'(bw), extended[0], tdd[0]));
          end
        end
      end
    end
    hoh_cover_pkg::declare("meet_ctrl_stop_beats");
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

  config_cg config_cover = new();

  // configuration of a tracked cell at its first capture window
  logic [NUM_CELLS-1:0] armed_q;
  logic [NUM_CARRIERS-1:0] enable_q;
  logic [NUM_CARRIERS-1:0] stopped_q;
  logic [NUM_CARRIERS-1:0] stopped_qq;

  always @(posedge clk) begin
    if (!rst_n) begin
      armed_q <= '0;
    end else begin
      for (int index = 0; index < int'(NUM_CELLS); index++) begin
        if (entries[index].state != CELL_TRACK) armed_q[index] <= 1'b1;
      end
      if (reader_start && reader_job.job_type inside {JOB_TRACK, JOB_DATA}) begin
        int cell_index;
        hoh_entry_t entry;
        cell_index = int'(reader_job.carrier) * NUM_ENTRIES + int'(reader_job.entry);
        entry = entries[cell_index];
        if (cell_index < int'(NUM_CELLS) && armed_q[cell_index] && entry.state == CELL_TRACK &&
            entry.gen == reader_job.gen) begin
          armed_q[cell_index] <= 1'b0;
          hoh_cover_pkg::hit(config_name(
                             int'(reader_job.carrier),
                             carrier_bw[reader_job.carrier],
                             entry.params.extended_cp,
                             entry.params.tdd
                             ));
          config_cover.sample(int'(reader_job.carrier), carrier_bw[reader_job.carrier],
                              entry.params.extended_cp, entry.params.tdd);
        end
      end
    end
  end

  // beats accepted from the cycle in which a carrier's enable falls to two cycles after it
  logic [NUM_CARRIERS-1:0] stopped_now;
  assign stopped_now = enable_q & ~carrier_enable;

  always @(posedge clk) begin
    enable_q   <= carrier_enable;
    stopped_q  <= stopped_now;
    stopped_qq <= stopped_q;
    if (rst_n) begin
      for (int carrier = 0; carrier < int'(NUM_CARRIERS); carrier++) begin
        if ((stopped_now[carrier] || stopped_q[carrier] || stopped_qq[carrier]) &&
            |sample_beat[2*carrier+:2]) begin
          hoh_cover_pkg::hit("meet_ctrl_stop_beats");
        end
      end
    end
  end

  // equalizer modes
  always @(posedge clk) begin
    if (rst_n) begin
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
    .clk           (clk),
    .rst_n         (core_rst_n),
    .carrier_bw    (regs_bw),
    .carrier_enable(regs_enable),
    .entries       (u_control.u_cell_ctrl.table_entries_o),
    .reader_start  (u_windows.sched_reader_start),
    .reader_job    (u_windows.sched_reader_job),
    .sample_beat   (s_axis_tvalid_i & s_axis_tready_o),
    .eq_beat       (m_axis_eq_tvalid && m_axis_eq_tready),
    .eq_mrc        (regs_shadow[0][hoh_ctrl_pkg::SHADOW_EQ_CTRL][0]),
    .eq_drop       (eq_drop)
);
