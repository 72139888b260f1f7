// a checker reads only the parts of the bound module's buses that its properties need
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module hoh_rotator_chk
  import hoh_pkg::*;
  import hoh_sched_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       start_valid_i,
    input logic            [INDEX_W-1:0]              start_index_i,
    input hoh_read_mode_e                             start_mode_i,
    input logic            [ SPAN_W-1:0]              start_points_i,
    input hoh_rot_params_t                            start_params_i,
    input logic                                       r3_valid_q,
    input logic            [        1:0]              in_valid_i,
    input logic                                       in_first_i,
    input logic            [        1:0][PHASE_W-1:0] s0_phase_q
);

  function automatic logic [PHASE_W-1:0] phase_at(hoh_rot_params_t params,
                                                  logic [INDEX_W-1:0] index);
    logic [  INDEX_W-1:0] distance;
    logic [2*PHASE_W-1:0] product;
    distance = index - params.effective_index;
    if (distance[INDEX_W-1]) begin
      product = params.freq_old * index[PHASE_W-1:0];
      return product[PHASE_W-1:0] + params.offset_old;
    end
    product = params.freq_new * index[PHASE_W-1:0];
    return product[PHASE_W-1:0] + params.offset_new;
  endfunction

  // sample index of each lane of beat k
  function automatic logic [1:0][INDEX_W-1:0] lane_index(
      logic [INDEX_W-1:0] start, hoh_read_mode_e mode, logic [SPAN_W-1:0] points,
      logic [SPAN_W-1:0] beat);
    logic [1:0][INDEX_W-1:0] index;
    case (mode)
      READ_STRIDE3: begin
        index[0] = start + INDEX_W'(beat >> STRIDE_BEAT_W) +
            INDEX_W'(2 * STRIDE) * INDEX_W'(beat[STRIDE_BEAT_W-1:0]);
        index[1] = index[0] + INDEX_W'(STRIDE);
      end
      READ_CP: begin
        index[0] = start + INDEX_W'(beat >> 1) + (beat[0] ? INDEX_W'(points) : '0);
        index[1] = '0;
      end
      default: begin
        index[0] = start + INDEX_W'({beat, 1'b0});
        index[1] = index[0] + 1'b1;
      end
    endcase
    return index;
  endfunction

  // a job's parameters wait for its first beat, as in the rotator
  hoh_rot_params_t pending_params_q;
  logic [INDEX_W-1:0] pending_index_q;
  hoh_read_mode_e pending_mode_q;
  logic [SPAN_W-1:0] pending_points_q;
  hoh_rot_params_t params_q;
  logic [INDEX_W-1:0] index_q;
  hoh_read_mode_e mode_q;
  logic [SPAN_W-1:0] points_q;
  logic [SPAN_W-1:0] beat_q;
  logic armed_q;
  logic [1:0] check_q;
  logic [1:0][PHASE_W-1:0] expected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_params_q <= '0;
      pending_index_q <= '0;
      pending_mode_q <= READ_LINEAR;
      pending_points_q <= '0;
      params_q <= '0;
      index_q <= '0;
      mode_q <= READ_LINEAR;
      points_q <= '0;
      beat_q <= '0;
      armed_q <= 1'b0;
      check_q <= '0;
      expected_q <= '0;
    end else begin
      hoh_rot_params_t params;
      logic [INDEX_W-1:0] index;
      hoh_read_mode_e mode;
      logic [SPAN_W-1:0] points;
      logic [SPAN_W-1:0] beat;
      logic [1:0][INDEX_W-1:0] lanes;
      if (start_valid_i) begin
        pending_params_q <= start_params_i;
        pending_index_q  <= start_index_i;
        pending_mode_q   <= start_mode_i;
        pending_points_q <= start_points_i;
      end
      if (r3_valid_q) armed_q <= 1'b1;
      else if (in_valid_i != '0 && in_first_i) armed_q <= 1'b0;
      params = in_first_i ? pending_params_q : params_q;
      index  = in_first_i ? pending_index_q : index_q;
      mode   = in_first_i ? pending_mode_q : mode_q;
      points = in_first_i ? pending_points_q : points_q;
      beat   = in_first_i ? '0 : beat_q;
      lanes  = lane_index(index, mode, points, beat);
      check_q <= in_valid_i;
      if (in_valid_i != '0) begin
        params_q <= params;
        index_q <= index;
        mode_q <= mode;
        points_q <= points;
        beat_q <= beat + 1'b1;
        expected_q[0] <= phase_at(params, lanes[0]);
        expected_q[1] <= phase_at(params, lanes[1]);
      end
    end
  end

  // a job's first beat finds its start phase ready
  first_after_setup_a :
  assert property (@(posedge clk) rst_n && in_valid_i != '0 && in_first_i |-> armed_q ||
      r3_valid_q);

  // old set before m, new set from m on, exact phase on every lane of every beat, in every read
  // order
  lane0_phase_a :
  assert property (@(posedge clk) rst_n && check_q[0] |-> s0_phase_q[0] == expected_q[0]);

  lane1_phase_a :
  assert property (@(posedge clk) rst_n && check_q[1] |-> s0_phase_q[1] == expected_q[1]);

endmodule

bind hoh_rotator hoh_rotator_chk u_chk (.*);
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
