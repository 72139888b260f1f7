module rot_phase_formal
  import hoh_pkg::*;
  import hoh_sched_pkg::*;
  import formal_operand_pkg::*;
(
    input logic                          clk,
    input logic                          start_valid,
    input logic            [        7:0] start_bits,
    input hoh_read_mode_e                start_mode,
    input hoh_fft_size_e                 start_size,
    input logic            [        2:0] freq_old_bits,
    input logic            [        3:0] offset_old_bits,
    input logic            [        2:0] freq_new_bits,
    input logic            [        3:0] offset_new_bits,
    input logic            [        7:0] effective_bits,
    input logic                          beat,
    input logic                          first,
    input hoh_cplx_t       [        1:0] sample
);

  logic [INDEX_W-1:0] start_index;
  hoh_rot_params_t start_params;
  always_comb begin
    start_index = spread_index(start_bits);
    start_params.freq_old = spread_word(freq_old_bits);
    start_params.offset_old = spread_offset(offset_old_bits);
    start_params.freq_new = spread_word(freq_new_bits);
    start_params.offset_new = spread_offset(offset_new_bits);
    start_params.effective_index = spread_index(effective_bits);
  end

  // The rotator starts from any state, which stands for whatever windows it served before and in
  // whatever order. One job is started in step 0 and read from its first beat in step 5 on.
  logic rst_n;
  assign rst_n = 1'b1;

  logic [3:0] step_q;
  logic started_q;
  initial step_q = '0;
  initial started_q = 1'b0;
  always_ff @(posedge clk) begin
    if (step_q != '1) step_q <= step_q + 1'b1;
    if (first) started_q <= 1'b1;
  end

  hoh_read_mode_e start_read_mode;
  logic [1:0] in_valid;

  assign start_read_mode = start_mode == READ_CP ? READ_CP :
      start_size == FFT_1536 ? READ_STRIDE3 : READ_LINEAR;

  // reference job: the one being read and the one waiting for its first beat
  hoh_rot_params_t pending_params_q;
  logic [INDEX_W-1:0] pending_index_q;
  hoh_read_mode_e pending_mode_q;
  logic [SPAN_W-1:0] pending_points_q;
  hoh_rot_params_t params_q;
  logic [INDEX_W-1:0] index_q;
  hoh_read_mode_e mode_q;
  logic [SPAN_W-1:0] points_q;
  logic [SPAN_W-1:0] beat_q;

  hoh_read_mode_e mode_now;
  assign mode_now = first ? pending_mode_q : mode_q;
  assign in_valid = !beat ? 2'b00 : mode_now == READ_CP ? 2'b01 : 2'b11;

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
      .start_mode_i  (start_read_mode),
      .start_points_i(size_points(start_size)),
      .start_params_i(start_params),
      .in_valid_i    (in_valid),
      .in_first_i    (first),
      .in_sample_i   (sample),
      .in_side_i     (1'b0),
      .out_valid_o   (out_valid),
      .out_sample_o  (out_sample),
      .out_phase_o   (out_phase),
      .out_side_o    (out_side)
  );

  always_comb begin
    if (step_q == '0) assume (start_valid);
    else if (!started_q) assume (!start_valid);
    assume (!first || (beat && !started_q && step_q >= 4'd5));
    assume (start_size inside {FFT_128, FFT_256, FFT_512, FFT_1024, FFT_1536, FFT_2048});
    assume (start_mode inside {READ_LINEAR, READ_CP});
  end

  // the switch index lies within 2^46 samples of the window, either side
  logic [INDEX_W-1:0] start_distance;
  assign start_distance = start_params.effective_index - start_index;
  always_comb begin
    if (step_q == '0) assume (start_distance[INDEX_W-1] == start_distance[INDEX_W-2]);
  end

  function automatic logic [PHASE_W-1:0] phase_at(hoh_rot_params_t params,
                                                  logic [INDEX_W-1:0] index);
    logic [INDEX_W-1:0] distance;
    distance = index - params.effective_index;
    if (distance[INDEX_W-1]) return params.freq_old * index[PHASE_W-1:0] + params.offset_old;
    return params.freq_new * index[PHASE_W-1:0] + params.offset_new;
  endfunction

  // sample index of each lane of beat k
  function automatic logic [1:0][INDEX_W-1:0] lane_index(logic [INDEX_W-1:0] start,
                                                         hoh_read_mode_e mode,
                                                         logic [SPAN_W-1:0] points,
                                                         logic [SPAN_W-1:0] k);
    logic [1:0][INDEX_W-1:0] index;
    case (mode)
      READ_STRIDE3: begin
        index[0] = start + INDEX_W'(k >> STRIDE_BEAT_W) + INDEX_W'({k[STRIDE_BEAT_W-1:0], 2'b00}) +
            INDEX_W'({k[STRIDE_BEAT_W-1:0], 1'b0});
        index[1] = index[0] + INDEX_W'(STRIDE);
      end
      READ_CP: begin
        index[0] = start + INDEX_W'(k >> 1) + (k[0] ? INDEX_W'(points) : '0);
        index[1] = '0;
      end
      default: begin
        index[0] = start + INDEX_W'({k, 1'b0});
        index[1] = index[0] + 1'b1;
      end
    endcase
    return index;
  endfunction

  logic [1:0] check_q;
  logic [1:0][PHASE_W-1:0] expected_q;

  initial begin
    check_q = '0;
    pending_params_q = '0;
    pending_index_q = '0;
    pending_mode_q = READ_LINEAR;
    pending_points_q = '0;
  end

  always_ff @(posedge clk) begin
    logic [1:0][INDEX_W-1:0] index;
    hoh_rot_params_t params;
    if (step_q == '0) begin
      pending_params_q <= start_params;
      pending_index_q <= start_index;
      pending_mode_q <= start_read_mode;
      pending_points_q <= size_points(start_size);
    end
    params = first ? pending_params_q : params_q;
    index = lane_index(first ? pending_index_q : index_q, mode_now,
                       first ? pending_points_q : points_q, first ? '0 : beat_q);
    check_q <= (first || started_q) ? in_valid : 2'b00;
    if (beat) begin
      params_q <= params;
      index_q <= first ? pending_index_q : index_q;
      mode_q <= mode_now;
      points_q <= first ? pending_points_q : points_q;
      beat_q <= (first ? '0 : beat_q) + 1'b1;
      expected_q[0] <= phase_at(params, index[0]);
      expected_q[1] <= phase_at(params, index[1]);
    end
  end

  // the rotator's phase register is one cycle after its input
  always_ff @(posedge clk) begin
    if (check_q[0]) assert (dut.s0_phase_q[0] == expected_q[0]);
    if (check_q[1]) assert (dut.s0_phase_q[1] == expected_q[1]);
  end

endmodule
