module rot_phase_formal
  import hoh_pkg::*;
  import hoh_sched_pkg::*;
#(
    parameter int unsigned OPERAND_W = 4
) (
    input logic                          clk,
    input logic            [INDEX_W-1:0] start_index,
    input hoh_rot_params_t               params,
    input hoh_cplx_t       [        1:0] sample
);

  // one linear job, started in cycle 1, beats from cycle 8 on
  logic [4:0] cycle_q;
  initial cycle_q = '0;
  always_ff @(posedge clk) if (cycle_q != '1) cycle_q <= cycle_q + 1'b1;

  logic rst_n;
  logic start_valid;
  logic [1:0] in_valid;
  logic in_first;
  assign rst_n = cycle_q != '0;
  assign start_valid = cycle_q == 5'd1;
  assign in_valid = (cycle_q >= 5'd8) ? 2'b11 : 2'b00;
  assign in_first = cycle_q == 5'd8;

  logic [1:0] out_valid;
  hoh_cplx_t [1:0] out_sample;
  logic [1:0][PHASE_W-1:0] out_phase;
  logic out_side;

  hoh_rotator #(
      .SIDE_W(1)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid_i (start_valid),
      .start_index_i (start_index),
      .start_mode_i  (READ_LINEAR),
      .start_points_i(SPAN_W'(2048)),
      .start_params_i(params),
      .in_valid_i    (in_valid),
      .in_first_i    (in_first),
      .in_sample_i   (sample),
      .in_side_i     (1'b0),
      .out_valid_o   (out_valid),
      .out_sample_o  (out_sample),
      .out_phase_o   (out_phase),
      .out_side_o    (out_side)
  );

  // operands held for the whole run and limited to OPERAND_W bits, so the solver's products
  // stay small
  hoh_rot_params_t params_q;
  logic [INDEX_W-1:0] start_q;
  always_ff @(posedge clk) begin
    params_q <= params;
    start_q  <= start_index;
  end

  always_comb begin
    if (cycle_q != '0) begin
      assume (params == params_q);
      assume (start_index == start_q);
    end
    assume (params.freq_old[PHASE_W-1:OPERAND_W] == '0);
    assume (params.freq_new[PHASE_W-1:OPERAND_W] == '0);
    assume (start_index[INDEX_W-1:OPERAND_W] == '0);
    assume (params.effective_index[INDEX_W-1:OPERAND_W+1] == '0);
  end

  function automatic logic [PHASE_W-1:0] phase_at(logic [INDEX_W-1:0] index);
    if (index < params_q.effective_index) begin
      return params_q.freq_old * index[PHASE_W-1:0] + params_q.offset_old;
    end
    return params_q.freq_new * index[PHASE_W-1:0] + params_q.offset_new;
  endfunction

  // beat k enters in cycle 8 + k and leaves the rotator 7 cycles later
  logic [INDEX_W-1:0] lane0_index;
  assign lane0_index = start_q + INDEX_W'(2 * (32'(cycle_q) - 15));

  always_comb begin
    if (cycle_q >= 5'd15 && cycle_q < 5'd18) begin
      assert (out_valid == 2'b11);
      assert (out_phase[0] == phase_at(lane0_index));
      assert (out_phase[1] == phase_at(lane0_index + 1'b1));
    end
  end

endmodule
