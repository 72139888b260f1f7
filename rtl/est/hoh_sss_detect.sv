module hoh_sss_detect
  import hoh_pkg::*;
  import hoh_sss_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = NUM_CARRIERS_MAX,
    parameter int unsigned NUM_ENTRIES  = ENTRIES_PER_CARRIER_MAX
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic            [            NUM_CARRIERS-1:0]            soft_reset_i,
    input  logic            [NUM_CARRIERS*NUM_ENTRIES-1:0][GEN_W-1:0] entry_gen_i,
    input  logic                                                      cfg_smooth_i,
    // request from the cell control
    input  logic                                                      req_valid_i,
    output logic                                                      req_ready_o,
    input  logic            [               CARRIER_W-1:0]            req_carrier_i,
    input  logic            [                 ENTRY_W-1:0]            req_entry_i,
    input  logic            [                   GEN_W-1:0]            req_gen_i,
    input  logic            [                         1:0]            req_root_i,
    input  logic signed     [                   IFO_W-1:0]            req_ifo_i,
    input  logic            [               POSITIONS-1:0]            req_positions_i,
    output logic                                                      busy_o,
    // elements from the post-fft unit, whose first flag is not needed
    input  logic                                                      elem_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input  hoh_elem_beat_t                                            elem_i,
    // verilator lint_on UNUSEDSIGNAL
    // result
    output logic                                                      sss_result_valid_o,
    output hoh_sss_result_t                                           sss_result_o,
    // table access from the register block
    input  logic                                                      tbl_valid_i,
    output logic                                                      tbl_ready_o,
    input  logic                                                      tbl_write_i,
    input  logic                                                      tbl_signs_i,
    input  logic            [             CAND_ADDR_W-1:0]            tbl_index_i,
    input  logic                                                      tbl_word_i,
    input  logic            [                        31:0]            tbl_wdata_i,
    output logic                                                      tbl_done_o,
    output logic            [                        31:0]            tbl_rdata_o
);

  localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES;
  localparam int unsigned CELL_IDX_W = $clog2(NUM_CELLS);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_CAPTURE,
    ST_SHIFT,
    ST_RUN,
    ST_CONFIDENCE,
    ST_RESULT
  } state_e;

  state_e state_q;

  // request
  logic [CARRIER_W-1:0] carrier_q;
  logic [ENTRY_W-1:0] entry_q;
  logic [GEN_W-1:0] gen_q;
  logic [1:0] root_q;
  logic signed [IFO_W-1:0] ifo_q;
  logic [POSITIONS-1:0] wanted_q;
  logic joint_q;
  logic [CELL_IDX_W-1:0] cell_index;
  logic stale;

  assign cell_index = CELL_IDX_W'(carrier_q) * CELL_IDX_W'(NUM_ENTRIES) + CELL_IDX_W'(entry_q);
  assign stale = entry_gen_i[cell_index] != gen_q || soft_reset_i[carrier_q];
  assign busy_o = state_q != ST_IDLE;
  assign req_ready_o = rst_n && state_q == ST_IDLE && !tbl_valid_i;

  logic req_take;
  assign req_take = req_valid_i && req_ready_o;

  // capture
  logic beat_ours;
  logic beat_sss;
  logic beat_pss;
  logic [POSITIONS-1:0][1:0] sss_done;
  logic [POSITIONS-1:0] sss_invalid;
  logic [1:0] pss_done;
  logic pss_invalid;
  logic signed [EXP_W-1:0] sss_exponent[POSITIONS][2];
  logic signed [EXP_W-1:0] pss_exponent[2];
  logic [POSITIONS-1:0][1:0][15:0] sss_magnitude;

  logic [1:0][1:0] bank_rd_en;
  logic [1:0][1:0][BANK_ADDR_W-1:0] bank_rd_addr;
  logic [1:0][1:0][31:0] bank_rd_data;

  assign beat_ours = elem_valid_i && state_q == ST_CAPTURE && !elem_i.tag.inverse &&
      elem_i.tag.carrier == carrier_q && elem_i.tag.entry == entry_q && elem_i.tag.gen == gen_q;
  assign beat_sss = beat_ours && elem_i.tag.job_type == JOB_SSS && wanted_q[elem_i.tag.position];
  assign beat_pss = beat_ours && elem_i.tag.job_type == JOB_PSS;

  hoh_sss_capture u_capture (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear_i        (req_take),
      .sss_beat_i     (beat_sss),
      .pss_beat_i     (beat_pss),
      .elem_i         (elem_i),
      .sss_done_o     (sss_done),
      .sss_invalid_o  (sss_invalid),
      .pss_done_o     (pss_done),
      .pss_invalid_o  (pss_invalid),
      .sss_exponent_o (sss_exponent),
      .pss_exponent_o (pss_exponent),
      .sss_magnitude_o(sss_magnitude),
      .bank_rd_en_i   (bank_rd_en),
      .bank_rd_addr_i (bank_rd_addr),
      .bank_rd_data_o (bank_rd_data)
  );

  // positions to sweep, in order
  logic [POSITIONS-1:0] usable;
  logic capture_complete;

  always_comb begin
    capture_complete = pss_done == 2'b11;
    for (int p = 0; p < POSITIONS; p++) begin
      usable[p] = wanted_q[p] && !sss_invalid[p];
      if (wanted_q[p] && sss_done[p] != 2'b11) capture_complete = 1'b0;
    end
  end

  // pss check, shift choice and channel
  logic shift_entry_q;
  logic check_busy;
  logic shift_start;
  logic shift_valid;
  logic signed [1:0] shift_q;
  logic channel_start;
  logic channel_ready;
  logic [1:0][15:0] pss_magnitude_q;
  hoh_cplx_t [HELD-1:0] channel0_q;
  hoh_cplx_t [HELD-1:0] channel1_q;

  assign shift_start   = state_q == ST_SHIFT && !shift_entry_q;
  assign channel_start = state_q == ST_SHIFT && shift_valid && !stale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) shift_entry_q <= 1'b0;
    else shift_entry_q <= state_q == ST_SHIFT;
  end

  hoh_sss_pss u_pss (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear_i        (req_take),
      .abort_i        (state_q != ST_IDLE && stale),
      .root_i         (root_q),
      .joint_i        (joint_q),
      .beat_valid_i   (beat_pss),
      .elem_i         (elem_i),
      .exponent_i     (pss_exponent),
      .check_busy_o   (check_busy),
      .shift_start_i  (shift_start),
      .shift_valid_o  (shift_valid),
      .shift_o        (shift_q),
      .channel_start_i(channel_start),
      .channel_ready_o(channel_ready),
      .channel0_o     (channel0_q),
      .channel1_o     (channel1_q),
      .magnitude_o    (pss_magnitude_q)
  );

  // scale and products of one position
  logic scale_done;
  logic z_issue_q;
  logic [5:0] z_n_q;
  logic [1:0] z_position_q;
  logic z_set_q;
  logic z_busy;
  hoh_sss_z_t [1:0][SSS_LEN-1:0] z_q;

  hoh_sss_products u_products (
      .clk            (clk),
      .rst_n          (rst_n),
      .abort_i        (state_q != ST_IDLE && state_q != ST_RESULT && stale),
      .scale_arm_i    (state_q == ST_CAPTURE),
      .scale_go_i     (capture_complete && !check_busy),
      .scale_done_o   (scale_done),
      .usable_i       (usable),
      .sss_exponent_i (sss_exponent),
      .pss_exponent_i (pss_exponent),
      .sss_magnitude_i(sss_magnitude),
      .pss_magnitude_i(pss_magnitude_q),
      .issue_i        (z_issue_q),
      .n_i            (z_n_q),
      .position_i     (z_position_q),
      .set_i          (z_set_q),
      .shift_i        (shift_q),
      .channel0_i     (channel0_q),
      .channel1_i     (channel1_q),
      .bank_rd_en_o   (bank_rd_en),
      .bank_rd_addr_o (bank_rd_addr),
      .bank_rd_data_i (bank_rd_data),
      .busy_o         (z_busy),
      .z_o            (z_q)
  );

  // candidate table and root signs
  logic sweep_rd_en;
  logic [CAND_ADDR_W-1:0] sweep_rd_addr;
  logic [SSS_LEN-1:0] cand_rd_data;
  logic [SSS_LEN-1:0] root_signs;
  logic tbl_take;

  hoh_sss_tables u_tables (
      .clk            (clk),
      .rst_n          (rst_n),
      .idle_i         (state_q == ST_IDLE),
      .root_i         (root_q),
      .root_signs_o   (root_signs),
      .sweep_rd_en_i  (sweep_rd_en),
      .sweep_rd_addr_i(sweep_rd_addr),
      .cand_rd_data_o (cand_rd_data),
      .tbl_valid_i    (tbl_valid_i),
      .tbl_ready_o    (tbl_ready_o),
      .tbl_write_i    (tbl_write_i),
      .tbl_signs_i    (tbl_signs_i),
      .tbl_index_i    (tbl_index_i),
      .tbl_word_i     (tbl_word_i),
      .tbl_wdata_i    (tbl_wdata_i),
      .tbl_done_o     (tbl_done_o),
      .tbl_rdata_o    (tbl_rdata_o),
      .tbl_take_o     (tbl_take)
  );

  // candidate sweep
  logic [2:0] sweep_count_q;
  logic sweep_clear;
  logic sweep_start;
  logic [1:0] sweep_position;
  logic sweep_issuing;
  logic sweep_drained;
  logic [SSS_METRIC_W-1:0] best_metric;
  logic [SSS_METRIC_W-1:0] second_metric;
  logic [CAND_ADDR_W-1:0] best_candidate;
  logic [1:0] best_position;

  hoh_sss_sweep u_sweep (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear_i         (sweep_clear),
      .start_i         (sweep_start),
      .position_i      (sweep_position),
      .set_i           (sweep_count_q[0]),
      .root_signs_i    (root_signs),
      .z_i             (z_q),
      .cand_rd_en_o    (sweep_rd_en),
      .cand_rd_addr_o  (sweep_rd_addr),
      .cand_rd_data_i  (cand_rd_data),
      .issuing_o       (sweep_issuing),
      .drained_o       (sweep_drained),
      .best_metric_o   (best_metric),
      .second_metric_o (second_metric),
      .best_candidate_o(best_candidate),
      .best_position_o (best_position)
  );

  // confidence, 10 log10(best / second) in 1/256 dB
  logic db_in_valid;
  logic [39:0] db_in_value;
  logic db_out_valid;
  logic signed [15:0] db_out;
  logic [1:0] db_count_q;
  logic signed [15:0] db_best_q;
  logic [1:0] db_sent_q;

  hoh_db_conv #(
      .IN_W(40)
  ) u_db (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid_i   (db_in_valid),
      .in_value_i   (db_in_value),
      .in_exponent_i(8'sd0),
      .out_valid_o  (db_out_valid),
      .out_db_o     (db_out)
  );

  assign db_in_valid = state_q == ST_CONFIDENCE && db_sent_q != 2'd2;
  assign db_in_value = db_sent_q == 2'd0 ? best_metric : second_metric;

  // sequencing of positions: z of position i into set i mod 2 while position i - 1 is swept
  logic [2:0] z_done_count_q;
  logic [2:0] z_started_count_q;
  logic [2:0] usable_count;
  logic [POSITIONS-1:0][1:0] order;

  always_comb begin
    logic [2:0] index;
    index = '0;
    order = '0;
    for (int p = 0; p < POSITIONS; p++) begin
      if (usable[p]) begin
        order[index[1:0]] = 2'(p);
        index = index + 1'b1;
      end
    end
    usable_count = index;
  end

  logic z_pending_q;
  logic sweep_start_q;
  logic z_start;
  assign z_start = state_q == ST_RUN && scale_done &&
      channel_ready &&
      !z_busy && z_started_count_q < usable_count && z_started_count_q <= sweep_count_q &&
      !z_pending_q;
  assign sweep_start = state_q == ST_RUN && !sweep_issuing && !sweep_start_q &&
      sweep_count_q < usable_count && z_done_count_q > sweep_count_q;
  assign sweep_position = order[sweep_count_q[1:0]];
  assign sweep_clear = req_take || (state_q != ST_IDLE && stale);

  // control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      carrier_q <= '0;
      entry_q <= '0;
      gen_q <= '0;
      root_q <= '0;
      ifo_q <= '0;
      wanted_q <= '0;
      joint_q <= 1'b0;
      z_issue_q <= 1'b0;
      z_n_q <= '0;
      z_position_q <= '0;
      z_set_q <= 1'b0;
      z_done_count_q <= '0;
      z_started_count_q <= '0;
      z_pending_q <= 1'b0;
      sweep_count_q <= '0;
      sweep_start_q <= 1'b0;
      db_count_q <= '0;
      db_best_q <= '0;
      db_sent_q <= '0;
      sss_result_valid_o <= 1'b0;
      sss_result_o <= '0;
    end else begin
      sss_result_valid_o <= 1'b0;
      sweep_start_q <= sweep_start;

      case (state_q)
        ST_IDLE: begin
          if (req_take) begin
            state_q <= ST_CAPTURE;
            carrier_q <= req_carrier_i;
            entry_q <= req_entry_i;
            gen_q <= req_gen_i;
            root_q <= req_root_i;
            ifo_q <= req_ifo_i;
            wanted_q <= req_positions_i;
            joint_q <= cfg_smooth_i;
          end
        end

        ST_CAPTURE: begin
          if (capture_complete && !check_busy) begin
            state_q <= pss_invalid || usable == '0 || root_q == 2'd3 ? ST_RESULT : ST_SHIFT;
          end
        end

        ST_SHIFT: begin
          if (shift_valid) begin
            state_q <= ST_RUN;
            z_done_count_q <= '0;
            z_started_count_q <= '0;
            sweep_count_q <= '0;
            z_pending_q <= 1'b0;
          end
        end

        ST_RUN: begin
          if (z_start) begin
            z_issue_q <= 1'b1;
            z_n_q <= '0;
            z_position_q <= order[z_started_count_q[1:0]];
            z_set_q <= z_started_count_q[0];
            z_started_count_q <= z_started_count_q + 1'b1;
            z_pending_q <= 1'b1;
          end
          if (z_issue_q) begin
            z_n_q <= z_n_q + 1'b1;
            if (z_n_q == 6'(SSS_LEN - 1)) z_issue_q <= 1'b0;
          end
          if (z_pending_q && !z_busy && !z_start) begin
            z_pending_q <= 1'b0;
            z_done_count_q <= z_done_count_q + 1'b1;
          end
          if (sweep_start) begin
            sweep_count_q <= sweep_count_q + 1'b1;
          end
          if (sweep_count_q == usable_count && !sweep_start_q && sweep_drained) begin
            state_q <= ST_CONFIDENCE;
            db_count_q <= '0;
            db_sent_q <= '0;
          end
        end

        ST_CONFIDENCE: begin
          if (db_in_valid) db_sent_q <= db_sent_q + 1'b1;
          if (db_out_valid) begin
            db_count_q <= db_count_q + 1'b1;
            if (db_count_q == 2'd0) begin
              db_best_q <= db_out;
            end else begin
              logic signed [17:0] difference;
              difference = 18'(db_best_q) - 18'(db_out);
              state_q <= ST_RESULT;
              sss_result_o.confidence <= best_metric == '0 ? '0 :
                  second_metric == '0 ? '1 : difference < 0 ? '0 : CONF_W'(difference);
            end
          end
        end

        ST_RESULT: begin
          state_q <= ST_IDLE;
          sss_result_valid_o <= 1'b1;
          sss_result_o.carrier <= carrier_q;
          sss_result_o.entry <= entry_q;
          sss_result_o.gen <= gen_q;
          sss_result_o.valid <= !pss_invalid && usable != '0 && root_q != 2'd3;
          sss_result_o.group <= GROUP_ID_W'(best_candidate >> 1);
          sss_result_o.half_frame <= best_candidate[0];
          sss_result_o.extended_cp <= best_position[0];
          sss_result_o.tdd <= best_position[1];
          sss_result_o.ifo <= ifo_q + IFO_W'(shift_q);
          if (pss_invalid || usable == '0 || root_q == 2'd3) sss_result_o.confidence <= '0;
        end

        default: state_q <= ST_IDLE;
      endcase

      // a stale entry or a soft reset ends the detection with no result
      if (state_q != ST_IDLE && state_q != ST_RESULT && stale) begin
        state_q   <= ST_IDLE;
        z_issue_q <= 1'b0;
      end
    end
  end

endmodule
