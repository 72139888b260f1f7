module hoh_confirm_seq
  import hoh_pkg::*;
  import hoh_sched_pkg::job_span;
  import hoh_ctrl_pkg::*;
  import hoh_confirm_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = NUM_CARRIERS_MAX,
    parameter int unsigned NUM_ENTRIES = ENTRIES_PER_CARRIER_MAX,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES,
    localparam int unsigned CELL_IDX_W = $clog2(NUM_CELLS),
    localparam int unsigned ENTRY_BITS = $clog2(NUM_ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    input logic       [NUM_CARRIERS-1:0]              carrier_active_i,
    input hoh_bw_e    [NUM_CARRIERS-1:0]              carrier_bw_i,
    input logic       [NUM_CARRIERS-1:0][INDEX_W-1:0] timebase_index_i,
    input logic       [NUM_CARRIERS-1:0]              timebase_frame_wrap_i,
    input logic       [NUM_CARRIERS-1:0][        1:0] regs_confirm_max_i,
    input logic       [NUM_CARRIERS-1:0][        3:0] regs_cp_symbols_i,
    input logic       [NUM_CARRIERS-1:0][        1:0] regs_duplex_hint_i,
    input logic       [NUM_CARRIERS-1:0][        1:0] regs_prefix_hint_i,
    input logic       [NUM_CARRIERS-1:0][ CONF_W-1:0] regs_sss_threshold_i,
    input logic       [NUM_CARRIERS-1:0][        9:0] regs_dl_mask_i,
    input hoh_entry_t [   NUM_CELLS-1:0]              table_entries_i,

    // new confirmations
    input logic                       match_start_valid_i,
    input logic      [CELL_IDX_W-1:0] match_start_cell_i,
    input hoh_peak_t                  match_start_peak_i,

    // jobs and rotator settings to the scheduler
    output logic                             ctrl_job_valid_o,
    input  logic                             ctrl_job_ready_i,
    output hoh_job_t                         ctrl_job_o,
    input  logic          [QUEUE_SLOT_W-1:0] ctrl_confirm_room_i,
    output logic                             ctrl_loop_cmd_valid_o,
    input  logic                             ctrl_loop_cmd_ready_i,
    output hoh_loop_cmd_t                    ctrl_loop_cmd_o,

    // detection request, taken before the sss windows are queued
    output logic ctrl_sss_req_valid_o,
    input logic sss_req_ready_i,
    output logic [CARRIER_W-1:0] ctrl_sss_req_carrier_o,
    output logic [ENTRY_W-1:0] ctrl_sss_req_entry_o,
    output logic [GEN_W-1:0] ctrl_sss_req_gen_o,
    output logic [1:0] ctrl_sss_req_root_o,
    output logic signed [IFO_W-1:0] ctrl_sss_req_ifo_o,
    output logic [3:0] ctrl_sss_req_positions_o,

    // results
    input logic            cp_result_valid_i,
    input hoh_cp_result_t  cp_result_i,
    input logic            sss_result_valid_i,
    input hoh_sss_result_t sss_result_i,

    // outcome through the command pipeline
    output logic                     confirm_hw_valid_o,
    input  logic                     table_hw_ready_i,
    output hoh_hw_req_t              confirm_hw_o,
    input  logic                     table_hw_done_i,
    input  logic        [CELL_W-1:0] table_hw_cell_i
);

  localparam int unsigned HALF_W = INDEX_W / 2;
  localparam int unsigned GUARD = 64;
  localparam int unsigned FFO_W = 17;
  // the correlator's averaging contexts, shared by both carriers
  localparam int unsigned CP_AVERAGES = 2;
  localparam int unsigned EXPIRY_FRAMES = 4;
  localparam int unsigned EXPIRY_W = $clog2(EXPIRY_FRAMES + 1);

  typedef enum logic [4:0] {
    ENG_IDLE,
    ENG_START,
    ENG_ADD_LO,
    ENG_ADD_HI,
    ENG_CHECK_LO,
    ENG_CHECK_HI,
    ENG_WORD_PARTS,
    ENG_WORD_SUM,
    ENG_ROT,
    ENG_SSS_REQ,
    ENG_JOB_OFFSET,
    ENG_JOB_ADD_LO,
    ENG_JOB_ADD_HI,
    ENG_JOB_CHECK_LO,
    ENG_JOB_CHECK_HI,
    ENG_JOB_PUSH,
    ENG_REPORT
  } engine_e;

  function automatic int unsigned carrier_of(int unsigned index);
    return index >> ENTRY_BITS;
  endfunction

  // per-entry context
  hoh_confirm_phase_e [NUM_CELLS-1:0] phase_q;
  logic [NUM_CELLS-1:0][GEN_W-1:0] gen_q;
  logic [NUM_CELLS-1:0][1:0] root_q;
  logic [NUM_CELLS-1:0][SEARCH_HYP_W-1:0] hyp_q;
  logic [NUM_CELLS-1:0][INDEX_W-1:0] anchor_q;
  logic [NUM_CELLS-1:0] extended_q;
  logic [NUM_CELLS-1:0][3:0] symbols_q;
  logic [NUM_CELLS-1:0][CP_HYPOTHESES-1:0][SHIFT_W-1:0] shift_q;
  logic [NUM_CELLS-1:0][CP_HYPOTHESES-1:0][15:0] residual_shift_q;
  logic [NUM_CELLS-1:0][FFO_W-1:0] ffo_q;
  logic [NUM_CELLS-1:0][IFO_W-1:0] ifo_q;
  hoh_sss_result_t [NUM_CELLS-1:0] sss_q;
  logic [NUM_CELLS-1:0] pass_q;
  logic [NUM_CELLS-1:0][3:0] issued_q;
  logic [NUM_CELLS-1:0][2:0] next_position_q;
  logic [NUM_CELLS-1:0] requested_q;
  logic [NUM_CELLS-1:0] replan_q;
  logic [NUM_CELLS-1:0][EXPIRY_W-1:0] frames_q;
  logic [CELL_IDX_W-1:0] turn_q;

  // engine
  engine_e engine_q;
  logic [CELL_IDX_W-1:0] cell_q;
  logic [CARRIER_W-1:0] carrier_q;
  hoh_bw_e bw_q;
  logic [INDEX_W-1:0] acc_q;
  logic [HALF_W:0] lo_q;
  logic [1:0] check_late_q;
  logic [HALF_W-1:0] high_q;
  logic [HALF_W-1:0] high_carry_q;
  logic [1:0] job_negative_q;
  logic [1:0] job_zero_q;
  logic signed [OFFSET_W-1:0] offset_q;
  logic [INDEX_W-1:0] job_base_q;
  logic [3:0] job_count_q;
  logic [3:0] job_total_q;
  logic [2:0] fd_slot_q;
  hoh_job_t job_q;
  logic signed [FREQ_W-1:0] word_freq_q;
  logic [31:0] word_low_q;
  logic signed [32:0] word_high_q;
  logic [PHASE_W-1:0] word_q;
  logic [INDEX_W-1:0] effective_q;
  logic [NUM_CARRIERS-1:0][2:0] fd_busy;
  logic [$clog2(NUM_CELLS+1)-1:0] cp_busy;
  logic [NUM_CARRIERS-1:0][1:0] cp_open;

  // detector grant between the carriers
  logic sss_last_valid_q;
  logic [CARRIER_W-1:0] sss_last_carrier_q;
  logic owed_valid_q;
  logic [CELL_IDX_W-1:0] owed_cell_q;
  logic [CARRIER_W-1:0] owed_carrier_q;
  logic owed_near_q;
  logic sss_blocked;

  // cells waiting for the engine, lowest first
  logic [NUM_CELLS-1:0] wants;
  logic wants_any;
  logic [CELL_IDX_W-1:0] wants_cell;
  always_comb begin
    fd_busy = '0;
    cp_busy = '0;
    cp_open = '0;
    for (int index = 0; index < NUM_CELLS; index++) begin
      if (phase_q[index] inside {PH_ROT_FD, PH_FD_JOBS, PH_SSS_WAIT}) begin
        fd_busy[carrier_of(index)] = fd_busy[carrier_of(index)] + 1'b1;
      end
      if (phase_q[index] inside {PH_ROT_CP, PH_CP_JOBS, PH_CP_WAIT}) begin
        cp_busy = cp_busy + 1'b1;
        cp_open[carrier_of(index)] = cp_open[carrier_of(index)] + 1'b1;
      end
    end

    // A third average would find no correlator context and never end, so a plan waits for one.
    // While another carrier is active each carrier holds one context at most, so neither waits
    // for the other's averages.
    for (int index = 0; index < NUM_CELLS; index++) begin
      logic others_active;
      others_active = 1'b0;
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (carrier != int'(carrier_of(index)) && carrier_active_i[carrier]) others_active = 1'b1;
      end
      wants[index] = phase_q[index] inside {PH_ROT_CP, PH_CP_JOBS, PH_ROT_FD, PH_FD_JOBS,
                                            PH_REPORT} ||
          (phase_q[index] == PH_PLAN_CP && 32'(cp_busy) < CP_AVERAGES &&
           (cp_open[carrier_of(index)] == '0 || !others_active)) ||
          (phase_q[index] == PH_PLAN_FD &&
           fd_busy[carrier_of(index)] < 3'(regs_confirm_max_i[carrier_of(index)]));
    end

    // round robin from turn_q, so an entry waiting for its window never holds the others back
    wants_any  = 1'b0;
    wants_cell = '0;
    for (int index = NUM_CELLS - 1; index >= 0; index--) begin
      if (wants[index]) begin
        wants_any  = 1'b1;
        wants_cell = CELL_IDX_W'(index);
      end
    end
    for (int index = NUM_CELLS - 1; index >= 0; index--) begin
      if (wants[index] && CELL_IDX_W'(index) >= turn_q) wants_cell = CELL_IDX_W'(index);
    end
  end

  // fd jobs of a carrier: allowed sss positions on both antennas, then the pss window
  logic [NUM_CARRIERS-1:0][3:0] fd_jobs;
  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      logic [2:0] positions;
      positions = '0;
      for (int position = 0; position < 4; position++) begin
        if (position_allowed(
                2'(position), regs_duplex_hint_i[carrier], regs_prefix_hint_i[carrier]
            )) begin
          positions = positions + 1'b1;
        end
      end
      fd_jobs[carrier] = {positions, 1'b0} + 4'd2;
    end
  end

  // the allowed position at or after fd_slot_q, as the job to issue next
  logic [2:0] next_slot;
  always_comb begin
    next_slot = 3'd4;
    for (int position = 3; position >= 0; position--) begin
      if (position >= int'(fd_slot_q) && position_allowed(
              2'(position), regs_duplex_hint_i[carrier_q], regs_prefix_hint_i[carrier_q]
          )) begin
        next_slot = 3'(position);
      end
    end
  end

  logic [INDEX_W-1:0] now_index;
  assign now_index = timebase_index_i[carrier_q];

  // An entry whose windows moved because the other carrier held the detector is owed the next
  // grant. Requests of the other carrier are held back only from six symbols before the owed
  // entry's earliest possible window, which leaves the detector free when those windows come.
  logic [HALF_W:0] owed_lo_q;
  logic [HALF_W-1:0] owed_anchor_hi_q;
  logic [HALF_W-1:0] owed_index_hi_q;
  logic [HALF_W-1:0] owed_limit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_lo_q <= '0;
      owed_anchor_hi_q <= '0;
      owed_index_hi_q <= '0;
      owed_limit_q <= '0;
      owed_near_q <= 1'b0;
    end else begin
      logic [INDEX_W-1:0] anchor;
      logic [INDEX_W-1:0] index;
      logic [HALF_W-1:0] high;
      anchor = anchor_q[owed_cell_q];
      index = timebase_index_i[owed_carrier_q];
      owed_lo_q <= {1'b0, anchor[HALF_W-1:0]} - {1'b0, index[HALF_W-1:0]};
      owed_anchor_hi_q <= anchor[INDEX_W-1:HALF_W];
      owed_index_hi_q <= index[INDEX_W-1:HALF_W];
      owed_limit_q <= sss_before(carrier_bw_i[owed_carrier_q], 2'd0) +
          OFFSET_W'(6) * spacing(carrier_bw_i[owed_carrier_q]);
      high = owed_anchor_hi_q - owed_index_hi_q - HALF_W'(owed_lo_q[HALF_W]);
      owed_near_q <= high[HALF_W-1] || (high == '0 && owed_lo_q[HALF_W-1:0] < owed_limit_q);
    end
  end

  assign sss_blocked = owed_valid_q && owed_near_q && owed_carrier_q != carrier_q;

  logic signed [FREQ_W-1:0] cp_total;
  logic signed [ IFO_W-1:0] cp_ifo;
  logic signed [FREQ_W-1:0] cp_ffo;
  always_comb begin
    hoh_cp_hyp_e chosen;
    chosen   = cp_result_i.extended_cp ? CP_EXTENDED : CP_NORMAL_TDD;
    cp_total = $signed(hyp_q[index_of_cp()]) * 32'sd32768 +
        FREQ_W'($signed(cp_result_i.residual[chosen]));
    cp_ifo   = freq_ifo(cp_total);
    cp_ffo   = cp_total - (FREQ_W'(cp_ifo) <<< 16);
  end

  function automatic logic [CELL_IDX_W-1:0] index_of_cp();
    return CELL_IDX_W'((int'(cp_result_i.carrier) << ENTRY_BITS) |
                       int'(cp_result_i.entry[ENTRY_BITS-1:0]));
  endfunction

  // pss estimate and residual of every cp hypothesis less those of the prefix the windows are
  // placed with, the residual modulo one subcarrier
  logic [CP_HYPOTHESES-1:0][SHIFT_W-1:0] cp_shift;
  logic [CP_HYPOTHESES-1:0][15:0] cp_residual_shift;
  always_comb begin
    hoh_cp_hyp_e placed;
    hoh_bw_e bw;
    placed = cp_result_i.extended_cp ? CP_EXTENDED : CP_NORMAL_TDD;
    bw = carrier_bw_i[cp_result_i.carrier];
    for (int hypothesis = 0; hypothesis < CP_HYPOTHESES; hypothesis++) begin
      cp_residual_shift[hypothesis] = cp_result_i.residual[hypothesis] -
          cp_result_i.residual[placed];
      cp_shift[hypothesis] = cp_result_i.timing[hypothesis][SHIFT_W-1:0] -
          cp_result_i.timing[placed][SHIFT_W-1:0] + pss_tail(bw, hoh_cp_hyp_e'(hypothesis)) -
          SHIFT_W'(5) * (cp_result_i.extended_cp ? SHIFT_W'(bw_fft_points(bw) / 4) :
                         SHIFT_W'(bw_cp_other(bw)));
    end
  end

  logic [CELL_IDX_W-1:0] sss_cell;
  assign sss_cell = CELL_IDX_W'((int'(sss_result_i.carrier) << ENTRY_BITS) |
                                int'(sss_result_i.entry[ENTRY_BITS-1:0]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '{default: PH_IDLE};
      gen_q <= '0;
      root_q <= '0;
      hyp_q <= '0;
      anchor_q <= '0;
      extended_q <= '0;
      symbols_q <= '0;
      shift_q <= '0;
      residual_shift_q <= '0;
      ffo_q <= '0;
      ifo_q <= '0;
      sss_q <= '0;
      pass_q <= '0;
      issued_q <= '0;
      next_position_q <= '0;
      requested_q <= '0;
      replan_q <= '0;
      frames_q <= '0;
      turn_q <= '0;
      engine_q <= ENG_IDLE;
      cell_q <= '0;
      carrier_q <= '0;
      sss_last_valid_q <= 1'b0;
      sss_last_carrier_q <= '0;
      owed_valid_q <= 1'b0;
      owed_cell_q <= '0;
      owed_carrier_q <= '0;
      bw_q <= BW_1M4;
      acc_q <= '0;
      check_late_q <= '0;
      job_negative_q <= '0;
      job_zero_q <= '0;
      offset_q <= '0;
      job_base_q <= '0;
      job_count_q <= '0;
      job_total_q <= '0;
      fd_slot_q <= '0;
      job_q <= '0;
      word_freq_q <= '0;
      word_low_q <= '0;
      word_high_q <= '0;
      word_q <= '0;
      effective_q <= '0;
    end else begin
      // results
      if (cp_result_valid_i && phase_q[index_of_cp()] == PH_CP_WAIT &&
          gen_q[index_of_cp()] == cp_result_i.gen) begin
        if (cp_result_i.valid) begin
          anchor_q[index_of_cp()] <= cp_result_i.extended_cp ? cp_result_i.timing[CP_EXTENDED] :
              cp_result_i.timing[CP_NORMAL_TDD];
          extended_q[index_of_cp()] <= cp_result_i.extended_cp;
          shift_q[index_of_cp()] <= cp_shift;
          residual_shift_q[index_of_cp()] <= cp_residual_shift;
          ifo_q[index_of_cp()] <= cp_ifo;
          ffo_q[index_of_cp()] <= FFO_W'(cp_ffo);
          phase_q[index_of_cp()] <= PH_PLAN_FD;
        end else begin
          pass_q[index_of_cp()]  <= 1'b0;
          phase_q[index_of_cp()] <= PH_REPORT;
        end
      end
      if (sss_result_valid_i && phase_q[sss_cell] == PH_SSS_WAIT &&
          gen_q[sss_cell] == sss_result_i.gen) begin
        sss_q[sss_cell] <= sss_result_i;
        pass_q[sss_cell] <= sss_result_i.valid &&
            sss_result_i.confidence >= regs_sss_threshold_i[sss_result_i.carrier];
        phase_q[sss_cell] <= PH_REPORT;
      end

      // engine
      case (engine_q)
        // The grant is registered before the entry's phase is decoded, because the arbiter and
        // the anchor add did not fit in one cycle.
        ENG_IDLE: begin
          if (wants_any) begin
            cell_q <= wants_cell;
            turn_q <= wants_cell + 1'b1;
            carrier_q <= CARRIER_W'(carrier_of(int'(wants_cell)));
            bw_q <= carrier_bw_i[carrier_of(int'(wants_cell))];
            engine_q <= ENG_START;
          end
        end

        ENG_START: begin
          acc_q <= anchor_q[cell_q];
          engine_q <= ENG_IDLE;
          case (phase_q[cell_q])
            // first cp window: (4 + K) symbols and 5N/16 before the pss, K kept for the average
            PH_PLAN_CP: begin
              logic [3:0] symbols;
              symbols = (regs_cp_symbols_i[carrier_q] == '0) ? 4'd1 : regs_cp_symbols_i[carrier_q];
              symbols_q[cell_q] <= symbols;
              offset_q <= -(spacing(
                  bw_q
              ) * OFFSET_W'(4 + int'(symbols)) + (points_of(
                  bw_q
              ) >>> 2) + (points_of(
                  bw_q
              ) >>> 4));
              engine_q <= ENG_ADD_LO;
            end
            PH_PLAN_FD: begin
              // pss of the next occurrence, less the earliest sss window
              if (replan_q[cell_q]) offset_q <= half_frame(bw_q) - sss_before(bw_q, 2'd0);
              else offset_q <= OFFSET_W'(5) * (points_of(
                  bw_q
              ) + (extended_q[cell_q] ? (points_of(
                  bw_q
              ) >> 2) : OFFSET_W'(bw_cp_other(
                  bw_q
              )))) + half_frame(
                  bw_q
              ) - sss_before(
                  bw_q, 2'd0
              );
              engine_q <= ENG_ADD_LO;
            end
            // the words remove the offset, so they take the negated frequency
            PH_ROT_CP: begin
              word_freq_q <= $signed(hyp_q[cell_q]) * -32'sd32768;
              effective_q <= anchor_q[cell_q];
              engine_q <= ENG_WORD_PARTS;
            end
            PH_ROT_FD: begin
              word_freq_q <= -FREQ_W'($signed(ffo_q[cell_q]));
              effective_q <= anchor_q[cell_q] - INDEX_W'(sss_before(bw_q, 2'd0));
              engine_q <= ENG_WORD_PARTS;
            end
            // jobs one at a time, each while the queue has room for all that remain
            PH_CP_JOBS: begin
              job_total_q <= symbols_q[cell_q];
              job_count_q <= issued_q[cell_q];
              job_base_q  <= anchor_q[cell_q];
              if (32'(ctrl_confirm_room_i) + 32'(issued_q[cell_q]) >= 32'(symbols_q[cell_q])) begin
                offset_q <= '0;
                engine_q <= ENG_JOB_OFFSET;
              end
            end
            PH_FD_JOBS: begin
              job_total_q <= fd_jobs[carrier_q];
              job_count_q <= issued_q[cell_q];
              fd_slot_q   <= next_position_q[cell_q];
              job_base_q  <= anchor_q[cell_q];
              if (32'(ctrl_confirm_room_i) + 32'(issued_q[cell_q]) >= 32'(fd_jobs[carrier_q]) &&
                  (requested_q[cell_q] || (sss_req_ready_i && !sss_blocked))) begin
                engine_q <= ENG_JOB_OFFSET;
              end
            end
            // frame start and fractional offset of the prefix and duplex the detector found
            PH_REPORT: begin
              word_freq_q <= FREQ_W'($signed(ffo_q[cell_q])) +
                  FREQ_W'($signed(residual_shift_q[cell_q][cp_hypothesis(
                      sss_q[cell_q].tdd, sss_q[cell_q].extended_cp
                  )]));
              offset_q <= OFFSET_W'($signed(shift_q[cell_q][cp_hypothesis(
                  sss_q[cell_q].tdd, sss_q[cell_q].extended_cp
              )])) - pss_in_frame(
                  bw_q, sss_q[cell_q].tdd, sss_q[cell_q].extended_cp
              ) - (sss_q[cell_q].half_frame ? half_frame(
                  bw_q
              ) : '0);
              engine_q <= pass_q[cell_q] ? ENG_ADD_LO : ENG_REPORT;
            end
            default: ;
          endcase
          if (phase_q[cell_q] inside {PH_CP_JOBS, PH_FD_JOBS}) offset_q <= '0;
        end

        // anchor plus offset over two cycles
        ENG_ADD_LO: begin
          engine_q <= ENG_ADD_HI;
        end
        ENG_ADD_HI: begin
          acc_q <= {lo_q[HALF_W] ? high_carry_q : high_q, lo_q[HALF_W-1:0]};
          engine_q <= (phase_q[cell_q] == PH_REPORT) ? ENG_REPORT : ENG_CHECK_LO;
        end

        // plans move by 5 ms until the first window lies ahead of the index
        // The upper half is taken with and without the borrow of the lower half, from the same
        // index, so the next state only selects a sign.
        ENG_CHECK_LO: begin
          logic [HALF_W-1:0] high;
          logic [HALF_W-1:0] high_borrow;
          high = acc_q[INDEX_W-1:HALF_W] - now_index[INDEX_W-1:HALF_W];
          high_borrow = acc_q[INDEX_W-1:HALF_W] - now_index[INDEX_W-1:HALF_W] - HALF_W'(1);
          check_late_q <= {high_borrow[HALF_W-1], high[HALF_W-1]};
          engine_q <= ENG_CHECK_HI;
        end
        ENG_CHECK_HI: begin
          logic late;
          late = check_late_q[lo_q[HALF_W]];
          if (phase_q[cell_q] == PH_FD_JOBS) begin
            // The detector was busy until this occurrence's windows were nearly overwritten, so
            // they move to a later one.
            if (late) begin
              replan_q[cell_q] <= 1'b1;
              phase_q[cell_q]  <= PH_PLAN_FD;
              engine_q <= ENG_IDLE;
              if (!owed_valid_q && sss_last_valid_q && sss_last_carrier_q != carrier_q) begin
                owed_valid_q <= 1'b1;
                owed_cell_q <= cell_q;
                owed_carrier_q <= carrier_q;
              end
            end else begin
              engine_q <= ENG_SSS_REQ;
            end
          end else if (late) begin
            offset_q <= half_frame(bw_q);
            engine_q <= ENG_ADD_LO;
          end else begin
            if (phase_q[cell_q] == PH_PLAN_CP) begin
              anchor_q[cell_q] <= acc_q;
              phase_q[cell_q]  <= PH_ROT_CP;
            end else begin
              anchor_q[cell_q] <= acc_q + INDEX_W'(sss_before(bw_q, 2'd0));
              replan_q[cell_q] <= 1'b0;
              phase_q[cell_q]  <= PH_ROT_FD;
            end
            engine_q <= ENG_IDLE;
          end
        end

        // rotator word of the frequency, 2^16 / N, at 15 MHz from the partial products of the
        // upper and lower half of the frequency
        ENG_WORD_PARTS: begin
          word_low_q <= 32'(word_freq_q[15:0]) * 32'd43691;
          word_high_q <= 33'($signed(word_freq_q[FREQ_W-1:16])) * 33'sd43691;
          engine_q <= ENG_WORD_SUM;
        end
        ENG_WORD_SUM: begin
          case (bw_q)
            BW_1M4:  word_q <= word_freq_q <<< 9;
            BW_3M:   word_q <= word_freq_q <<< 8;
            BW_5M:   word_q <= word_freq_q <<< 7;
            BW_10M:  word_q <= word_freq_q <<< 6;
            BW_15M:  word_q <= PHASE_W'(word_high_q <<< 6) + (word_low_q >> 10);
            default: word_q <= word_freq_q <<< 5;
          endcase
          engine_q <= ENG_ROT;
        end
        ENG_ROT: begin
          if (ctrl_loop_cmd_ready_i) begin
            phase_q[cell_q] <= (phase_q[cell_q] == PH_ROT_CP) ? PH_CP_JOBS : PH_FD_JOBS;
            issued_q[cell_q] <= '0;
            next_position_q[cell_q] <= '0;
            requested_q[cell_q] <= 1'b0;
            engine_q <= ENG_IDLE;
          end
        end

        // The detector takes one request at a time and is held until its result, so the request
        // is made only once the entry's earliest sss window is captured. A refused request lets
        // the engine go instead of waiting for it.
        ENG_SSS_REQ: begin
          if (sss_req_ready_i && !sss_blocked) begin
            requested_q[cell_q] <= 1'b1;
            sss_last_valid_q <= 1'b1;
            sss_last_carrier_q <= carrier_q;
            if (cell_q == owed_cell_q) owed_valid_q <= 1'b0;
            engine_q <= ENG_JOB_OFFSET;
          end else begin
            engine_q <= ENG_IDLE;
          end
        end

        // window start of the next job, with the offset registered before the add
        ENG_JOB_OFFSET: begin
          if (phase_q[cell_q] == PH_CP_JOBS) begin
            offset_q <= spacing(bw_q) * OFFSET_W'(job_count_q);
          end else if (next_slot[2]) begin
            offset_q <= '0;
          end else begin
            offset_q <= -sss_before(bw_q, next_slot[1:0]);
          end
          engine_q <= ENG_JOB_ADD_LO;
        end
        ENG_JOB_ADD_LO: begin
          engine_q <= ENG_JOB_ADD_HI;
        end
        ENG_JOB_ADD_HI: begin
          hoh_job_t job;
          job = '0;
          job.carrier = carrier_q;
          job.entry[ENTRY_BITS-1:0] = cell_q[ENTRY_BITS-1:0];
          job.gen = gen_q[cell_q];
          job.start_index = {lo_q[HALF_W] ? high_carry_q : high_q, lo_q[HALF_W-1:0]};
          job.size = bw_fft_size(bw_q);
          job.ready_time = '0;
          job.deadline = '1;
          if (phase_q[cell_q] == PH_CP_JOBS) begin
            job.job_type = JOB_CP;
            job.symbol   = job_count_q;
            job.slot     = SLOT_W'(job_total_q);
          end else begin
            job.job_type = next_slot[2] ? JOB_PSS : JOB_SSS;
            job.antenna = job_count_q[0];
            job.ifo = ifo_q[cell_q];
            job.position = next_slot[2] ? 2'd0 : sss_kind(next_slot[1:0]);
            job.extended_cp = !next_slot[2] && (next_slot[1:0] == 2'd0 || next_slot[1:0] == 2'd2);
          end
          job_q <= job;
          engine_q <= ENG_JOB_CHECK_LO;
        end

        // The scheduler holds a confirmation job until its window is captured, so a job is
        // pushed only once that is so, and otherwise the engine turns to the next entry. As in the
        // plan check, the upper half is taken with and without the lower half's borrow from the
        // same index.
        ENG_JOB_CHECK_LO: begin
          logic [HALF_W-1:0] high;
          logic [HALF_W-1:0] high_borrow;
          high = now_index[INDEX_W-1:HALF_W] - job_q.start_index[INDEX_W-1:HALF_W];
          high_borrow = now_index[INDEX_W-1:HALF_W] - job_q.start_index[INDEX_W-1:HALF_W] -
              HALF_W'(1);
          job_negative_q <= {high_borrow[HALF_W-1], high[HALF_W-1]};
          job_zero_q <= {high_borrow == '0, high == '0};
          engine_q <= ENG_JOB_CHECK_HI;
        end
        ENG_JOB_CHECK_HI: begin
          if (!job_negative_q[lo_q[HALF_W]] && (!job_zero_q[lo_q[HALF_W]] ||
                                                lo_q[HALF_W-1:0] >= HALF_W'(job_span(
                  job_q.job_type, job_q.size
              )))) begin
            engine_q <= ENG_JOB_PUSH;
            // before the request, the first window must be less than half the store old
            if (phase_q[cell_q] == PH_FD_JOBS && !requested_q[cell_q]) begin
              acc_q <= job_q.start_index;
              offset_q <= OFFSET_W'(CAPTURE_DEPTH / 2);
              engine_q <= ENG_ADD_LO;
            end
          end else begin
            engine_q <= ENG_IDLE;
          end
        end

        ENG_JOB_PUSH: begin
          if (ctrl_job_ready_i) begin
            issued_q[cell_q] <= job_count_q + 1'b1;
            if (phase_q[cell_q] == PH_FD_JOBS && job_count_q[0]) begin
              next_position_q[cell_q] <= next_slot + 1'b1;
            end
            if (job_count_q + 1'b1 == job_total_q) begin
              phase_q[cell_q] <= (phase_q[cell_q] == PH_CP_JOBS) ? PH_CP_WAIT : PH_SSS_WAIT;
            end
            engine_q <= ENG_IDLE;
          end
        end

        ENG_REPORT: begin
          if (table_hw_ready_i) begin
            phase_q[cell_q] <= PH_REPORT_WAIT;
            engine_q <= ENG_IDLE;
          end
        end
        default: engine_q <= ENG_IDLE;
      endcase

      // an owed entry that was served or left the fd phases owes nothing
      if (owed_valid_q && (!(phase_q[owed_cell_q] inside {PH_PLAN_FD, PH_ROT_FD, PH_FD_JOBS}) ||
                           requested_q[owed_cell_q])) begin
        owed_valid_q <= 1'b0;
      end

      for (int index = 0; index < NUM_CELLS; index++) begin
        if (phase_q[index] == PH_REPORT_WAIT && table_hw_done_i &&
            table_hw_cell_i == CELL_W'(((index >> ENTRY_BITS) << ENTRY_W) | (index & (NUM_ENTRIES - 1)))) begin
          phase_q[index] <= PH_IDLE;
        end
        // confirmation expiry, counted in frame wraps of the carrier
        if (phase_q[index] != PH_IDLE && timebase_frame_wrap_i[carrier_of(index)] &&
            frames_q[index] != EXPIRY_W'(EXPIRY_FRAMES)) begin
          frames_q[index] <= frames_q[index] + 1'b1;
        end
        if (phase_q[index] inside {PH_PLAN_CP, PH_ROT_CP, PH_CP_JOBS, PH_CP_WAIT, PH_PLAN_FD,
                                   PH_ROT_FD, PH_FD_JOBS, PH_SSS_WAIT} &&
            frames_q[index] == EXPIRY_W'(EXPIRY_FRAMES) &&
            !(engine_q != ENG_IDLE && cell_q == CELL_IDX_W'(index))) begin
          pass_q[index]  <= 1'b0;
          phase_q[index] <= PH_REPORT;
        end
        if (match_start_valid_i && match_start_cell_i == CELL_IDX_W'(index)) begin
          phase_q[index] <= PH_PLAN_CP;
          frames_q[index] <= '0;
          replan_q[index] <= 1'b0;
          gen_q[index] <= table_entries_i[index].gen;
          root_q[index] <= match_start_peak_i.root;
          hyp_q[index] <= match_start_peak_i.hypothesis;
          anchor_q[index] <= match_start_peak_i.index;
        end else if (phase_q[index] != PH_IDLE &&
                     !(engine_q != ENG_IDLE && cell_q == CELL_IDX_W'(index)) &&
                     (table_entries_i[index].state != CELL_CONFIRM ||
                      table_entries_i[index].gen != gen_q[index] ||
                      !carrier_active_i[carrier_of(
                index
            )])) begin
          phase_q[index] <= PH_IDLE;
        end
      end
    end
  end

  // Lower half of the split adds. The state before each add registers its first operand and the
  // choice of its second, so the carry chain starts from registers with no state decode. A check
  // takes the lower half of the sum just formed (lo_q), which equals acc_q or the job's start.
  // The upper half of an add is formed beside the lower half for both carries.
  logic [HALF_W:0] lo_base_q;
  logic lo_index_q;
  logic lo_index_negate_q;
  logic [HALF_W:0] lo_operand;
  logic [HALF_W-1:0] high_base_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lo_base_q <= '0;
      high_base_q <= '0;
      lo_index_q <= 1'b0;
      lo_index_negate_q <= 1'b0;
    end else begin
      case (engine_q)
        ENG_START: begin
          lo_base_q   <= {1'b0, anchor_q[cell_q][HALF_W-1:0]};
          high_base_q <= anchor_q[cell_q][INDEX_W-1:HALF_W];
        end
        ENG_CHECK_HI: begin
          lo_base_q   <= {1'b0, acc_q[HALF_W-1:0]};
          high_base_q <= acc_q[INDEX_W-1:HALF_W];
        end
        ENG_JOB_OFFSET: begin
          lo_base_q   <= {1'b0, job_base_q[HALF_W-1:0]};
          high_base_q <= job_base_q[INDEX_W-1:HALF_W];
        end
        ENG_JOB_CHECK_HI: begin
          lo_base_q   <= {1'b0, job_q.start_index[HALF_W-1:0]};
          high_base_q <= job_q.start_index[INDEX_W-1:HALF_W];
        end
        ENG_ADD_HI: lo_base_q <= {1'b0, lo_q[HALF_W-1:0]} - (HALF_W + 1)'(GUARD);
        ENG_JOB_ADD_HI: lo_base_q <= ~{1'b0, lo_q[HALF_W-1:0]};
        default: ;
      endcase
      lo_index_q <= engine_q inside {ENG_ADD_HI, ENG_JOB_ADD_HI};
      lo_index_negate_q <= engine_q == ENG_ADD_HI;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_q <= '0;
      high_carry_q <= '0;
    end else if (engine_q inside {ENG_ADD_LO, ENG_JOB_ADD_LO}) begin
      high_q <= high_base_q - HALF_W'(offset_q[OFFSET_W-1]);
      high_carry_q <= high_base_q + HALF_W'(!offset_q[OFFSET_W-1]);
    end
  end

  // the carry completes the negation of the index or of the inverted job start
  assign lo_operand = lo_index_q ?
      {1'b0, now_index[HALF_W-1:0]} ^ {(HALF_W + 1){lo_index_negate_q}} :
      {1'b0, offset_q[HALF_W-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lo_q <= '0;
    end else if (engine_q inside {ENG_ADD_LO, ENG_CHECK_LO, ENG_JOB_ADD_LO, ENG_JOB_CHECK_LO}) begin
      lo_q <= lo_base_q + lo_operand + (HALF_W + 1)'(lo_index_q);
    end
  end

  logic unused;
  assign unused = ^{match_start_peak_i.position, match_start_peak_i.metric, cp_result_i.metric,
                    cp_ffo[FREQ_W-1:FFO_W], sss_q, sss_result_i.confidence};

  // outputs
  always_comb begin
    ctrl_sss_req_valid_o = engine_q == ENG_SSS_REQ && !sss_blocked;
    ctrl_sss_req_carrier_o = carrier_q;
    ctrl_sss_req_entry_o = '0;
    ctrl_sss_req_entry_o[ENTRY_BITS-1:0] = cell_q[ENTRY_BITS-1:0];
    ctrl_sss_req_gen_o = gen_q[cell_q];
    ctrl_sss_req_root_o = root_q[cell_q];
    ctrl_sss_req_ifo_o = ifo_q[cell_q];
    ctrl_sss_req_positions_o = '0;
    for (int position = 0; position < 4; position++) begin
      if (position_allowed(
              2'(position), regs_duplex_hint_i[carrier_q], regs_prefix_hint_i[carrier_q]
          )) begin
        ctrl_sss_req_positions_o[sss_kind(2'(position))] = 1'b1;
      end
    end
  end

  assign ctrl_job_valid_o = engine_q == ENG_JOB_PUSH;
  assign ctrl_job_o = job_q;

  always_comb begin
    ctrl_loop_cmd_valid_o = engine_q == ENG_ROT;
    ctrl_loop_cmd_o = '0;
    ctrl_loop_cmd_o.carrier = carrier_q;
    ctrl_loop_cmd_o.entry[ENTRY_BITS-1:0] = cell_q[ENTRY_BITS-1:0];
    ctrl_loop_cmd_o.gen = gen_q[cell_q];
    ctrl_loop_cmd_o.set_freq = 1'b1;
    ctrl_loop_cmd_o.freq_word = word_q;
    ctrl_loop_cmd_o.effective_index = effective_q;
  end

  // The identity and frequency of a report are registered ahead of the request. A failure
  // reaches the report state straight from the start state, so its frequency is the earlier
  // word for a cycle, which the table ignores on a failure.
  logic [CELL_ID_W-1:0] report_cell_id_q;
  logic signed [FREQ_W-1:0] report_freq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_cell_id_q <= '0;
      report_freq_q <= '0;
    end else if (engine_q != ENG_REPORT) begin
      report_cell_id_q <= {sss_q[cell_q].group, 1'b0} + CELL_ID_W'(sss_q[cell_q].group) +
          CELL_ID_W'(root_q[cell_q]);
      report_freq_q <= (FREQ_W'(sss_q[cell_q].ifo) <<< 16) + word_freq_q;
    end
  end

  always_comb begin
    confirm_hw_valid_o = engine_q == ENG_REPORT;
    confirm_hw_o = '0;
    confirm_hw_o.op = pass_q[cell_q] ? HW_PASS : HW_FAIL;
    confirm_hw_o.target = CELL_W'((int'(carrier_q) << ENTRY_W) | int'(cell_q[ENTRY_BITS-1:0]));
    confirm_hw_o.gen = gen_q[cell_q];
    confirm_hw_o.params.cell_id = report_cell_id_q;
    confirm_hw_o.params.extended_cp = sss_q[cell_q].extended_cp;
    confirm_hw_o.params.tdd = sss_q[cell_q].tdd;
    confirm_hw_o.params.dl_mask = sss_q[cell_q].tdd ? regs_dl_mask_i[carrier_q] : 10'h3ff;
    confirm_hw_o.params.frame_start = acc_q;
    confirm_hw_o.params.frame_frac = '0;
    confirm_hw_o.params.freq = report_freq_q;
  end

endmodule
