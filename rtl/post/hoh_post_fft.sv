module hoh_post_fft
  import hoh_pkg::*;
  import hoh_post_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         fft_post_valid_i,
    input hoh_fft_out_t fft_post_beat_i,

    output logic           post_elem_valid_o,
    output hoh_elem_beat_t post_elem_beat_o
);

  localparam logic [PHASE_W-1:0] ANGLE_ROUND = 1 << (PHASE_W - 17);

  // input register and bin count
  logic fft_valid_q;
  hoh_fft_out_t fft_beat_q;
  logic [BIN_W-1:0] bin_q;
  logic [BIN_W-1:0] bin_next;
  logic job_sel_q;

  assign bin_next = fft_post_beat_i.first ? '0 : bin_q + BIN_W'(2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_valid_q <= 1'b0;
      bin_q <= '0;
      job_sel_q <= 1'b0;
    end else begin
      fft_valid_q <= fft_post_valid_i;
      if (fft_post_valid_i) begin
        bin_q <= bin_next;
        if (fft_post_beat_i.first) job_sel_q <= !job_sel_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fft_post_valid_i) fft_beat_q <= fft_post_beat_i;
  end

  // cordic tag
  typedef struct packed {
    logic                     valid;
    hoh_elem_kind_e           kind;
    logic                     port;
    logic signed [SUBC_W-1:0] k;
    hoh_cplx_t                value;
  } lane_tag_t;

  typedef struct packed {
    logic first;
    logic last;
    logic job_sel;
    logic inverse;
    lane_tag_t [1:0] lane;
  } rotate_tag_t;

  // tags of the two jobs that can be in flight
  typedef struct packed {
    hoh_tag_t                tag;
    logic signed [EXP_W-1:0] exponent;
  } job_info_t;

  job_info_t [1:0] job_info_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_info_q <= '0;
    end else if (fft_valid_q && fft_beat_q.first) begin
      job_info_q[job_sel_q].tag <= fft_beat_q.tag;
      job_info_q[job_sel_q].exponent <= fft_beat_q.exponent;
    end
  end

  // setup pipeline
  logic setup_valid;
  post_beat_t setup_beat;
  post_phase_t setup_phase;

  hoh_post_setup u_setup (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid_i  (fft_valid_q),
      .in_first_i  (fft_beat_q.first),
      .in_last_i   (fft_beat_q.last),
      .in_job_sel_i(job_sel_q),
      .in_bin_i    (bin_q),
      .in_tag_i    (fft_beat_q.tag),
      .in_value_i  ({fft_beat_q.bin1, fft_beat_q.bin0}),
      .out_valid_o (setup_valid),
      .out_beat_o  (setup_beat),
      .out_phase_o (setup_phase)
  );

  // phase accumulator, lane 0 of each beat
  // The rounding half step of the 16-bit angle is folded into the start value.
  logic phase_valid_q;
  post_beat_t phase_beat_q;
  logic [PHASE_W-1:0] phase_base_q;
  logic [PHASE_W-1:0] phase_step_q;
  logic [PHASE_W-1:0] phase_wrap_back_q;
  logic [PHASE_W-1:0] phase_step_wrap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_valid_q <= 1'b0;
      phase_base_q  <= '0;
    end else begin
      phase_valid_q <= setup_valid;
      if (setup_valid) begin
        phase_base_q <= setup_beat.first ? setup_phase.start + ANGLE_ROUND :
            phase_base_q + (phase_step_q << 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (setup_valid) begin
      phase_beat_q <= setup_beat;
      phase_step_q <= setup_phase.step;
      phase_wrap_back_q <= -setup_phase.wrap_step;
      phase_step_wrap_q <= setup_phase.step - setup_phase.wrap_step;
    end
  end

  // element angles
  logic rotate_valid_q;
  hoh_cplx_t [1:0] rotate_value_q;
  logic signed [1:0][15:0] rotate_angle_q;
  rotate_tag_t rotate_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rotate_valid_q <= 1'b0;
    else rotate_valid_q <= phase_valid_q;
  end

  always_ff @(posedge clk) begin
    if (phase_valid_q) begin
      rotate_angle_q[0] <= 16'((phase_base_q + (phase_beat_q.lane[0].wrap ? phase_wrap_back_q : '0))
          >> 16);
      rotate_angle_q[1] <= 16'((phase_base_q + (phase_beat_q.lane[1].wrap ? phase_step_wrap_q :
          phase_step_q)) >> 16);
      rotate_value_q <= phase_beat_q.value;
      rotate_tag_q.first <= phase_beat_q.first;
      rotate_tag_q.last <= phase_beat_q.last;
      rotate_tag_q.job_sel <= phase_beat_q.job_sel;
      rotate_tag_q.inverse <= phase_beat_q.inverse;
      for (int lane = 0; lane < 2; lane++) begin
        rotate_tag_q.lane[lane].valid <= phase_beat_q.lane[lane].valid;
        rotate_tag_q.lane[lane].kind <= phase_beat_q.lane[lane].kind;
        rotate_tag_q.lane[lane].port <= phase_beat_q.lane[lane].port;
        rotate_tag_q.lane[lane].k <= phase_beat_q.lane[lane].k;
        rotate_tag_q.lane[lane].value <= phase_beat_q.value[lane];
      end
    end
  end

  // rotation, one cordic per lane
  // verilator lint_off UNUSEDSIGNAL
  logic [1:0] rotated_valid;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [1:0][SAMPLE_W:0] rotated_re;
  logic signed [1:0][SAMPLE_W:0] rotated_im;
  rotate_tag_t rotated_tag;

  // The element fields ride in the tag of the lane 0 cordic, so only its angle output and the
  // lane 1 tag go unused.
  // verilator lint_off UNUSEDSIGNAL
  logic signed [1:0][15:0] rotated_angle;
  logic rotated_spare_tag;
  // verilator lint_on UNUSEDSIGNAL

  hoh_cordic #(
      .IN_W   (SAMPLE_W),
      .ANGLE_W(16),
      .TAG_W  ($bits(rotate_tag_t))
  ) u_rotate0 (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (rotate_valid_q),
      .in_vector_i(1'b0),
      .in_x_i     (rotate_value_q[0].re),
      .in_y_i     (rotate_value_q[0].im),
      .in_angle_i (rotate_angle_q[0]),
      .in_tag_i   (rotate_tag_q),
      .out_valid_o(rotated_valid[0]),
      .out_x_o    (rotated_re[0]),
      .out_y_o    (rotated_im[0]),
      .out_angle_o(rotated_angle[0]),
      .out_tag_o  (rotated_tag)
  );

  hoh_cordic #(
      .IN_W   (SAMPLE_W),
      .ANGLE_W(16),
      .TAG_W  (1)
  ) u_rotate1 (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (rotate_valid_q),
      .in_vector_i(1'b0),
      .in_x_i     (rotate_value_q[1].re),
      .in_y_i     (rotate_value_q[1].im),
      .in_angle_i (rotate_angle_q[1]),
      .in_tag_i   (1'b0),
      .out_valid_o(rotated_valid[1]),
      .out_x_o    (rotated_re[1]),
      .out_y_o    (rotated_im[1]),
      .out_angle_o(rotated_angle[1]),
      .out_tag_o  (rotated_spare_tag)
  );

  // output beat
  function automatic logic signed [SAMPLE_W-1:0] halve(logic signed [SAMPLE_W:0] value);
    logic signed [SAMPLE_W+1:0] rounded;
    rounded = ((SAMPLE_W + 2)'(value) + (SAMPLE_W + 2)'(1)) >>> 1;
    if (rounded > (SAMPLE_W + 2)'(32767)) return SAMPLE_W'(32767);
    return SAMPLE_W'(rounded);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_elem_valid_o <= 1'b0;
      post_elem_beat_o  <= '0;
    end else begin
      post_elem_valid_o <= rotated_valid[0];
      if (rotated_valid[0]) begin
        job_info_t info;
        info = job_info_q[rotated_tag.job_sel];
        post_elem_beat_o.first <= rotated_tag.first;
        post_elem_beat_o.last <= rotated_tag.last;
        post_elem_beat_o.tag <= info.tag;
        post_elem_beat_o.exponent <= rotated_tag.inverse ? info.exponent : info.exponent + EXP_W'(1);
        post_elem_beat_o.lane_valid <= {rotated_tag.lane[1].valid, rotated_tag.lane[0].valid};
        for (int lane = 0; lane < 2; lane++) begin
          hoh_elem_t elem;
          elem.kind = rotated_tag.lane[lane].kind;
          elem.port = rotated_tag.lane[lane].port;
          elem.k = rotated_tag.lane[lane].k;
          if (rotated_tag.inverse) begin
            elem.value = rotated_tag.lane[lane].value;
          end else begin
            elem.value.re = halve(rotated_re[lane]);
            elem.value.im = halve(rotated_im[lane]);
          end
          if (lane == 0) post_elem_beat_o.elem0 <= elem;
          else post_elem_beat_o.elem1 <= elem;
        end
      end else begin
        post_elem_beat_o.lane_valid <= '0;
        post_elem_beat_o.first <= 1'b0;
        post_elem_beat_o.last <= 1'b0;
      end
    end
  end

endmodule
