module hoh_fft
  import hoh_pkg::*;
  import hoh_fft_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       fft_in_valid_i,
    input  hoh_fft_in_t                fft_in_i,
    output logic                       fft_out_valid_o,
    output hoh_fft_out_t               fft_out_o,
    output logic                       fft_busy_o,
    input  logic                       fft_busy_clear_i,
    output logic         [CYCLE_W-1:0] fft_busy_cycles_o
);

  function automatic int unsigned pipeline_latency();
    int unsigned total = 0;
    for (int unsigned stage = 1; stage <= LANE_STAGES; stage++) begin
      total += 2 ** (LANE_STAGES - stage) + 1;
      total += stage % 2 == 0 ? TWIDDLE_LATENCY + CMUL_LATENCY : 1;
    end
    return total;
  endfunction

  localparam int unsigned INPUT_LATENCY = 2;
  localparam int unsigned CROSS_LATENCY = 1;
  localparam int unsigned OUTPUT_LATENCY = 1;
  localparam int unsigned LATENCY = INPUT_LATENCY + pipeline_latency() + CROSS_LATENCY
      + REORDER_LATENCY + OUTPUT_LATENCY;
  localparam int unsigned TAG_SLOTS = 64;
  localparam int unsigned TAG_PTR_W = $clog2(TAG_SLOTS);

  // input register
  logic        in_valid_q;
  hoh_fft_in_t in_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= fft_in_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (fft_in_valid_i) begin
      in_q <= fft_in_i;
    end
  end

  // the last marker follows from the size
  logic unused_in_last;

  assign unused_in_last = in_q.last;

  // job fields held from the first beat
  logic [      BEAT_W-1:0] in_beat_q;
  logic [      BEAT_W-1:0] in_beat;
  logic                    job_split_q;
  logic                    job_inverse_q;
  logic [LOG_POINTS_W-1:0] job_log_points_q;
  logic                    job_split;
  logic                    job_inverse;
  logic [LOG_POINTS_W-1:0] job_log_points;

  always_comb begin
    case (in_q.tag.size)
      FFT_128: job_log_points = LOG_POINTS_W'(7);
      FFT_256: job_log_points = LOG_POINTS_W'(8);
      FFT_512, FFT_1536: job_log_points = LOG_POINTS_W'(9);
      FFT_1024: job_log_points = LOG_POINTS_W'(10);
      default: job_log_points = LOG_POINTS_W'(11);
    endcase
    job_split   = in_q.tag.size == FFT_1536;
    job_inverse = in_q.tag.inverse;
    if (!in_q.first) begin
      job_log_points = job_log_points_q;
      job_split      = job_split_q;
      job_inverse    = job_inverse_q;
    end
  end

  assign in_beat = in_q.first ? '0 : in_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_beat_q        <= '0;
      job_split_q      <= 1'b0;
      job_inverse_q    <= 1'b0;
      job_log_points_q <= LOG_POINTS_W'(LOG_POINTS_MAX);
    end else if (in_valid_q) begin
      in_beat_q        <= in_beat + 1'b1;
      job_split_q      <= job_split;
      job_inverse_q    <= job_inverse;
      job_log_points_q <= job_log_points;
    end
  end

  // pipeline entry, a 1536-point job runs as three 512-point parts
  fft_ctrl_t       entry_ctrl_q;
  fft_cplx_t [1:0] entry_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_ctrl_q <= '0;
    end else if (!in_valid_q) begin
      entry_ctrl_q <= '0;
    end else begin
      entry_ctrl_q.valid      <= 1'b1;
      entry_ctrl_q.first      <= in_q.first || job_split && in_beat[7:0] == '0;
      entry_ctrl_q.split      <= job_split;
      entry_ctrl_q.part       <= job_split ? in_beat[9:8] : '0;
      entry_ctrl_q.inverse    <= job_inverse;
      entry_ctrl_q.log_points <= job_log_points;
    end
  end

  always_ff @(posedge clk) begin
    entry_data_q[0].re <= DATA_W'(in_q.sample0.re) <<< DATA_FRAC;
    entry_data_q[0].im <= DATA_W'(in_q.sample0.im) <<< DATA_FRAC;
    entry_data_q[1].re <= DATA_W'(in_q.sample1.re) <<< DATA_FRAC;
    entry_data_q[1].im <= DATA_W'(in_q.sample1.im) <<< DATA_FRAC;
  end

  // lane stages
  fft_ctrl_t       stage_ctrl[LANE_STAGES+1];
  fft_cplx_t [1:0] stage_data[LANE_STAGES+1];

  assign stage_ctrl[0] = entry_ctrl_q;
  assign stage_data[0] = entry_data_q;

  for (genvar stage = 1; stage <= LANE_STAGES; stage++) begin : g_stage
    hoh_fft_stage #(
        .STAGE(stage)
    ) u_stage (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_ctrl_i (stage_ctrl[stage-1]),
        .in_data_i (stage_data[stage-1]),
        .out_ctrl_o(stage_ctrl[stage]),
        .out_data_o(stage_data[stage])
    );
  end

  // last butterfly across the two lanes
  fft_ctrl_t       cross_ctrl_q;
  fft_cplx_t [1:0] cross_data_q;
  fft_cplx_t [1:0] lane_data;

  function automatic logic signed [DATA_W-1:0] half(logic signed [DATA_W:0] value);
    return DATA_W'((value + (DATA_W + 1)'(1)) >>> 1);
  endfunction

  assign lane_data = stage_data[LANE_STAGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cross_ctrl_q <= '0;
    end else begin
      cross_ctrl_q <= stage_ctrl[LANE_STAGES];
    end
  end

  always_ff @(posedge clk) begin
    cross_data_q[0].re <= half((DATA_W + 1)'(lane_data[0].re) + (DATA_W + 1)'(lane_data[1].re));
    cross_data_q[0].im <= half((DATA_W + 1)'(lane_data[0].im) + (DATA_W + 1)'(lane_data[1].im));
    cross_data_q[1].re <= half((DATA_W + 1)'(lane_data[0].re) - (DATA_W + 1)'(lane_data[1].re));
    cross_data_q[1].im <= half((DATA_W + 1)'(lane_data[0].im) - (DATA_W + 1)'(lane_data[1].im));
  end

  // natural order, radix-3 combine and block exponent
  logic                    reorder_start;
  logic                    reorder_valid;
  logic                    reorder_first;
  logic                    reorder_last;
  logic signed [EXP_W-1:0] reorder_exponent;
  hoh_cplx_t   [      1:0] reorder_bins;

  hoh_fft_reorder u_reorder (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_ctrl_i     (cross_ctrl_q),
      .in_data_i     (cross_data_q),
      .out_start_o   (reorder_start),
      .out_valid_o   (reorder_valid),
      .out_first_o   (reorder_first),
      .out_last_o    (reorder_last),
      .out_exponent_o(reorder_exponent),
      .out_bins_o    (reorder_bins)
  );

  // tags wait in order from the first input beat to the start of readout
  logic     [TAG_PTR_W-1:0] tag_write_ptr_q;
  logic     [TAG_PTR_W-1:0] tag_read_ptr_q;
  logic                     tag_start_q;
  hoh_tag_t                 tag_read;
  hoh_tag_t                 tag_next_q;
  hoh_tag_t                 tag_hold_q;
  hoh_tag_t                 out_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_write_ptr_q <= '0;
      tag_read_ptr_q  <= '0;
      tag_start_q     <= 1'b0;
    end else begin
      tag_start_q <= reorder_start;
      if (in_valid_q && in_q.last) begin
        tag_write_ptr_q <= tag_write_ptr_q + 1'b1;
      end
      if (reorder_start) begin
        tag_read_ptr_q <= tag_read_ptr_q + 1'b1;
      end
    end
  end

  // the reader's invalid flag is final only on a job's last beat, so the tag is stored then with
  // the flag ored over every beat
  hoh_tag_t tag_first_q;
  logic     tag_invalid_q;
  hoh_tag_t tag_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_invalid_q <= 1'b0;
    end else if (in_valid_q) begin
      tag_invalid_q <= in_q.tag.invalid || (tag_invalid_q && !in_q.first);
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_q && in_q.first) begin
      tag_first_q <= in_q.tag;
    end
  end

  always_comb begin
    tag_write = tag_first_q;
    tag_write.invalid = tag_invalid_q || in_q.tag.invalid;
  end

  hoh_ram_1r1w #(
      .DEPTH(TAG_SLOTS),
      .WIDTH($bits(hoh_tag_t))
  ) u_tags (
      .clk      (clk),
      .wr_en_i  (in_valid_q && in_q.last),
      .wr_addr_i(tag_write_ptr_q),
      .wr_data_i(tag_write),
      .rd_en_i  (reorder_start),
      .rd_addr_i(tag_read_ptr_q),
      .rd_data_o(tag_read)
  );

  always_ff @(posedge clk) begin
    if (tag_start_q) begin
      tag_next_q <= tag_read;
    end
    if (reorder_valid && reorder_first) begin
      tag_hold_q <= tag_next_q;
    end
  end

  assign out_tag = reorder_first ? tag_next_q : tag_hold_q;

  // output register
  logic         out_valid_q;
  hoh_fft_out_t out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= reorder_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (reorder_valid) begin
      out_q.first    <= reorder_first;
      out_q.last     <= reorder_last;
      out_q.tag      <= out_tag;
      out_q.exponent <= reorder_exponent;
      out_q.bin1     <= reorder_bins[1];
      out_q.bin0     <= reorder_bins[0];
    end
  end

  assign fft_out_valid_o = out_valid_q;
  assign fft_out_o = out_q;

  // occupancy counts input beats, the cycles the budget charges to a job
  logic               busy_q;
  logic [CYCLE_W-1:0] busy_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q        <= 1'b0;
      busy_cycles_q <= '0;
    end else begin
      busy_q <= fft_in_valid_i;
      if (fft_busy_clear_i) begin
        busy_cycles_q <= '0;
      end else if (busy_q && busy_cycles_q != '1) begin
        busy_cycles_q <= busy_cycles_q + 1'b1;
      end
    end
  end

  assign fft_busy_o = busy_q;
  assign fft_busy_cycles_o = busy_cycles_q;

endmodule
