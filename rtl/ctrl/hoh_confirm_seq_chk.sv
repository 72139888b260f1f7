module hoh_confirm_seq_chk
  import hoh_pkg::*;
  import hoh_confirm_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = NUM_CARRIERS_MAX,
    parameter int unsigned NUM_CELLS = NUM_CARRIERS * ENTRIES_PER_CARRIER_MAX,
    localparam int unsigned CELL_IDX_W = $clog2(NUM_CELLS)
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic               [NUM_CARRIERS-1:0] carrier_active_i,
    input hoh_confirm_phase_e [   NUM_CELLS-1:0] phase_q,
    input logic               [   NUM_CELLS-1:0] requested_q,
    input logic                                  engine_start,
    input logic               [  CELL_IDX_W-1:0] cell_q,
    input logic                                  ctrl_sss_req_valid_o,
    input logic                                  sss_req_ready_i,
    input logic               [   CARRIER_W-1:0] ctrl_sss_req_carrier_o
);

  // one pss occurrence is 5 ms, 1,689,600 cycles, at every bandwidth
  localparam int unsigned CYCLES_PER_MS = 337_920;
  localparam int unsigned CP_WAIT_LIMIT = 7 * CYCLES_PER_MS;
  localparam int unsigned SSS_WAIT_LIMIT = 11 * CYCLES_PER_MS;

  function automatic int unsigned carrier_of(int unsigned index);
    return index / (NUM_CELLS / NUM_CARRIERS);
  endfunction

  // cp averages open and plans waiting, per carrier
  logic [NUM_CARRIERS-1:0][2:0] open;
  logic [NUM_CARRIERS-1:0] waiting;
  logic [NUM_CELLS-1:0] grant_legal;
  logic [NUM_CARRIERS-1:0] detector_wait;

  always_comb begin
    int unsigned total;
    open = '0;
    waiting = '0;
    detector_wait = '0;
    total = 0;
    for (int index = 0; index < NUM_CELLS; index++) begin
      if (phase_q[index] inside {PH_ROT_CP, PH_CP_JOBS, PH_CP_WAIT}) begin
        open[carrier_of(index)] = open[carrier_of(index)] + 3'd1;
        total++;
      end
      if (phase_q[index] == PH_PLAN_CP) waiting[carrier_of(index)] = 1'b1;
      if (phase_q[index] inside {PH_PLAN_FD, PH_ROT_FD} ||
          (phase_q[index] == PH_FD_JOBS && !requested_q[index])) begin
        detector_wait[carrier_of(index)] = 1'b1;
      end
    end
    for (int index = 0; index < NUM_CELLS; index++) begin
      logic others_active;
      others_active = 1'b0;
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (carrier != int'(carrier_of(index)) && carrier_active_i[carrier]) others_active = 1'b1;
      end
      grant_legal[index] = total < 2 && (open[carrier_of(index)] == '0 || !others_active);
    end
  end

  // A plan is served only while a context is free and, when its carrier already holds one, no
  // other carrier is active. The engine takes its entry a cycle before it starts.
  logic [NUM_CELLS-1:0] grant_legal_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) grant_legal_q <= '0;
    else grant_legal_q <= grant_legal;
  end

  a_cp_grant :
  assert property (@(posedge clk) rst_n && engine_start && phase_q[cell_q] == PH_PLAN_CP |->
      grant_legal_q[cell_q]);

  // waits of each carrier for a cp context and for the detector
  int unsigned cp_wait_q [NUM_CARRIERS];
  int unsigned sss_wait_q[NUM_CARRIERS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_wait_q  <= '{default: 0};
      sss_wait_q <= '{default: 0};
    end else begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        cp_wait_q[carrier] <= (waiting[carrier] && open[carrier] == '0) ?
            cp_wait_q[carrier] + 1 : 0;
        sss_wait_q[carrier] <= (detector_wait[carrier] &&
                                !(ctrl_sss_req_valid_o && sss_req_ready_i &&
                                  int'(ctrl_sss_req_carrier_o) == carrier)) ?
            sss_wait_q[carrier] + 1 : 0;
      end
    end
  end

  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_carrier
    a_cp_wait_bound :
    assert property (@(posedge clk) rst_n |-> cp_wait_q[carrier] < CP_WAIT_LIMIT);

    a_sss_wait_bound :
    assert property (@(posedge clk) rst_n |-> sss_wait_q[carrier] < SSS_WAIT_LIMIT);
  end

endmodule

bind hoh_confirm_seq hoh_confirm_seq_chk #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .NUM_CELLS   (NUM_CELLS)
) u_hoh_confirm_seq_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .carrier_active_i      (carrier_active_i),
    .phase_q               (phase_q),
    .requested_q           (requested_q),
    .engine_start          (engine_q == ENG_START),
    .cell_q                (cell_q),
    .ctrl_sss_req_valid_o  (ctrl_sss_req_valid_o),
    .sss_req_ready_i       (sss_req_ready_i),
    .ctrl_sss_req_carrier_o(ctrl_sss_req_carrier_o)
);
