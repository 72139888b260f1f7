module hoh_fft_reorder
  import hoh_pkg::*;
  import hoh_fft_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  fft_ctrl_t               in_ctrl_i,
    input  fft_cplx_t   [      1:0] in_data_i,
    output logic                    out_start_o,
    output logic                    out_valid_o,
    output logic                    out_first_o,
    output logic                    out_last_o,
    output logic signed [EXP_W-1:0] out_exponent_o,
    output hoh_cplx_t   [      1:0] out_bins_o
);

  // A main row lives from its write, at most 977 cycles before its row time, to its last read,
  // READ_DELAY + 512 cycles after it for the third pass of a 1536-point job, so rows are reused
  // modulo 2,560 (20 register-file tiles) rather than 4,096. Two part slots suffice, because a
  // 1536-point job two jobs later writes its parts at least 15 cycles after the last read.
  localparam int unsigned TIME_W = 12;
  localparam int unsigned MAIN_ROWS = 2560;
  localparam int unsigned BUFFER_SLOT_W = 1;
  localparam int unsigned PART_ROW_W = 8;
  localparam int unsigned SIDE_ROWS = 2 ** (BUFFER_SLOT_W + PART_ROW_W);
  localparam int unsigned SIDE_ROW_W = BUFFER_SLOT_W + PART_ROW_W;
  localparam int unsigned WORD_W = $bits(fft_cplx_t);
  localparam int unsigned JOB_SLOTS = 32;
  localparam int unsigned JOB_PTR_W = $clog2(JOB_SLOTS);
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned PEAK_W = $clog2(DATA_W + 1);
  localparam int unsigned READ_W = BEAT_W;


  typedef struct packed {
    logic [TIME_W-1:0]         start;
    logic [BUFFER_SLOT_W-1:0]  slot;
    logic                      split;
    logic                      inverse;
    logic [LOG_POINTS_W-1:0]   log_points;
    logic signed [SHIFT_W-1:0] shift;
    logic signed [EXP_W-1:0]   exponent;
  } job_t;

  // cycle time modulo the main rows
  function automatic logic [TIME_W-1:0] wrap_row(logic [TIME_W:0] row);
    return (row >= (TIME_W + 1)'(MAIN_ROWS)) ? TIME_W'(row - (TIME_W + 1)'(MAIN_ROWS)) :
        TIME_W'(row);
  endfunction

  logic [TIME_W-1:0] time_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_q <= '0;
    end else begin
      time_q <= wrap_row((TIME_W + 1)'(time_q) + 1'b1);
    end
  end

  // write beat count
  logic [BEAT_W-1:0] write_beat_q;
  logic [BEAT_W-1:0] write_beat;
  logic              job_first;
  logic              job_last;
  logic [BEAT_W-1:0] beat_last;

  assign write_beat = in_ctrl_i.first ? '0 : write_beat_q;
  assign beat_last = BEAT_W'((1 << (in_ctrl_i.log_points - 1)) - 1);
  assign job_first = in_ctrl_i.valid && in_ctrl_i.first
      && (!in_ctrl_i.split || in_ctrl_i.part == '0);
  assign job_last = in_ctrl_i.valid && write_beat == beat_last
      && (!in_ctrl_i.split || in_ctrl_i.part == PART_W'(2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_beat_q <= '0;
    end else if (in_ctrl_i.valid) begin
      write_beat_q <= write_beat + 1'b1;
    end
  end

  // write addresses, bins of one beat differ in their top bit and go to opposite banks
  logic [       TIME_W-1:0] job_row_base_q;
  logic [BUFFER_SLOT_W-1:0] job_slot_q;
  logic [BUFFER_SLOT_W-1:0] split_count_q;
  logic [       TIME_W-1:0] row_base;
  logic [       BEAT_W-1:0] bin_low;
  logic [       BEAT_W-1:0] row_offset0;
  logic [       BEAT_W-1:0] row_offset1;
  logic [       TIME_W-1:0] main_row       [2];
  logic [   SIDE_ROW_W-1:0] side_row       [2];
  logic                     lane_swap;

  assign row_base = job_first ? time_q : job_row_base_q;
  assign bin_low = reverse_beat(
      write_beat
  ) >> (LOG_POINTS_W'(LOG_POINTS_MAX) - in_ctrl_i.log_points);
  assign lane_swap = bin_low[0];
  assign row_offset0 = bin_low >> 1;
  assign row_offset1 = row_offset0 + BEAT_W'(1 << (in_ctrl_i.log_points - 2));

  always_comb begin
    main_row[0] = wrap_row((TIME_W + 1)'(row_base) + (TIME_W + 1)'(lane_swap ? row_offset1 :
                                                                     row_offset0));
    main_row[1] = wrap_row((TIME_W + 1)'(row_base) + (TIME_W + 1)'(lane_swap ? row_offset0 :
                                                                     row_offset1));
    side_row[0] = {job_slot_q, PART_ROW_W'(lane_swap ? row_offset1 : row_offset0)};
    side_row[1] = {job_slot_q, PART_ROW_W'(lane_swap ? row_offset0 : row_offset1)};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_row_base_q <= '0;
      job_slot_q     <= '0;
      split_count_q  <= '0;
    end else if (job_first) begin
      job_row_base_q <= time_q;
      job_slot_q     <= split_count_q;
      if (in_ctrl_i.split) begin
        split_count_q <= split_count_q + 1'b1;
      end
    end
  end

  // write port registers
  logic                       main_write_q;
  logic                       side1_write_q;
  logic                       side2_write_q;
  logic      [    TIME_W-1:0] main_row_q    [2];
  logic      [SIDE_ROW_W-1:0] side_row_q    [2];
  fft_cplx_t [           1:0] bank_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_write_q  <= 1'b0;
      side1_write_q <= 1'b0;
      side2_write_q <= 1'b0;
    end else begin
      main_write_q  <= in_ctrl_i.valid && (!in_ctrl_i.split || in_ctrl_i.part == '0);
      side1_write_q <= in_ctrl_i.valid && in_ctrl_i.split && in_ctrl_i.part == PART_W'(1);
      side2_write_q <= in_ctrl_i.valid && in_ctrl_i.split && in_ctrl_i.part == PART_W'(2);
    end
  end

  always_ff @(posedge clk) begin
    main_row_q     <= main_row;
    side_row_q     <= side_row;
    bank_data_q[0] <= lane_swap ? in_data_i[1] : in_data_i[0];
    bank_data_q[1] <= lane_swap ? in_data_i[0] : in_data_i[1];
  end

  // block maximum as the leading bit of the or of all magnitudes
  function automatic logic [DATA_W-1:0] magnitude_bits(logic signed [DATA_W-1:0] value);
    return value ^ {DATA_W{value[DATA_W-1]}};
  endfunction

  logic [DATA_W-1:0] beat_mask_q;
  logic [DATA_W-1:0] job_mask_q;
  logic [DATA_W-1:0] job_mask;
  logic              mask_first_q;
  logic              mask_last_q;
  logic              mask_valid_q;

  always_ff @(posedge clk) begin
    beat_mask_q <= magnitude_bits(in_data_i[0].re) | magnitude_bits(in_data_i[0].im) |
        magnitude_bits(in_data_i[1].re) | magnitude_bits(in_data_i[1].im);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_first_q <= 1'b0;
      mask_last_q  <= 1'b0;
      mask_valid_q <= 1'b0;
    end else begin
      mask_first_q <= job_first;
      mask_last_q  <= job_last;
      mask_valid_q <= in_ctrl_i.valid;
    end
  end

  assign job_mask = mask_first_q ? beat_mask_q : job_mask_q | beat_mask_q;

  always_ff @(posedge clk) begin
    if (mask_valid_q) begin
      job_mask_q <= job_mask;
    end
  end

  // leading bit of the finished mask
  logic [DATA_W-1:0] final_mask_q;
  logic              final_q;
  logic [PEAK_W-1:0] peak_bits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_q <= 1'b0;
    end else begin
      final_q <= mask_valid_q && mask_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (mask_valid_q && mask_last_q) begin
      final_mask_q <= job_mask;
    end
  end

  always_comb begin
    peak_bits = '0;
    for (int i = 0; i < DATA_W; i++) begin
      if (final_mask_q[i]) begin
        peak_bits = PEAK_W'(i + 1);
      end
    end
  end

  // job table
  job_t        [   JOB_SLOTS-1:0] jobs_q;
  logic        [   JOB_SLOTS-1:0][TIME_W-1:0] job_due_q;
  logic        [     JOB_PTR_W:0] job_write_ptr_q;
  logic        [     JOB_PTR_W:0] job_read_ptr_q;
  logic        [   JOB_PTR_W-1:0] job_finish_ptr_q;
  logic        [   JOB_PTR_W-1:0] job_last_ptr;
  job_t                           head;
  logic                           head_due;
  logic signed [     SHIFT_W-1:0] finish_shift;
  logic        [LOG_POINTS_W-1:0] finish_scale;

  assign job_last_ptr = job_write_ptr_q[JOB_PTR_W-1:0] - 1'b1;
  assign head = jobs_q[job_read_ptr_q[JOB_PTR_W-1:0]];
  assign head_due = job_write_ptr_q != job_read_ptr_q &&
      time_q == job_due_q[job_read_ptr_q[JOB_PTR_W-1:0]];

  always_comb begin
    finish_scale = jobs_q[job_finish_ptr_q].split ? LOG_POINTS_W'(LOG_POINTS_MAX)
        : jobs_q[job_finish_ptr_q].log_points;
    // the radix-3 sum can exceed its largest part by 3/(2 sqrt 2), so it keeps one more bit
    finish_shift = jobs_q[job_finish_ptr_q].split ? SHIFT_W'(14) - SHIFT_W'(peak_bits)
        : SHIFT_W'(15) - SHIFT_W'(peak_bits);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_write_ptr_q  <= '0;
      job_finish_ptr_q <= '0;
    end else begin
      if (job_first) begin
        job_write_ptr_q <= job_write_ptr_q + 1'b1;
      end
      if (job_last) begin
        job_finish_ptr_q <= job_last_ptr;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_first) begin
      jobs_q[job_write_ptr_q[JOB_PTR_W-1:0]].start      <= time_q;
      job_due_q[job_write_ptr_q[JOB_PTR_W-1:0]] <= wrap_row(
          (TIME_W + 1)'(time_q) + (TIME_W + 1)'(READ_DELAY)
      );
      jobs_q[job_write_ptr_q[JOB_PTR_W-1:0]].slot       <= split_count_q;
      jobs_q[job_write_ptr_q[JOB_PTR_W-1:0]].split      <= in_ctrl_i.split;
      jobs_q[job_write_ptr_q[JOB_PTR_W-1:0]].inverse    <= in_ctrl_i.inverse;
      jobs_q[job_write_ptr_q[JOB_PTR_W-1:0]].log_points <= in_ctrl_i.log_points;
    end
    if (final_q) begin
      jobs_q[job_finish_ptr_q].shift <= finish_shift;
      jobs_q[job_finish_ptr_q].exponent <= EXP_W'(signed'({1'b0, finish_scale}))
          - EXP_W'(DATA_FRAC) - finish_shift;
    end
  end

  // read side
  logic                  read_active_q;
  logic [    READ_W-1:0] read_beat_q;
  logic [    READ_W-1:0] read_beat_last_q;
  job_t                  read_job_q;
  logic                  read_start_last_q;
  logic                  read_last;
  logic [PART_ROW_W-1:0] read_part_row;
  logic [    TIME_W-1:0] read_main_row;
  logic [    TIME_W-1:0] read_row_q;
  logic                  read_row_last_q;
  logic [    TIME_W-1:0] read_row_next;
  logic                  read_row_next_last;
  logic                  head_start_last;
  logic [SIDE_ROW_W-1:0] read_side_row;
  logic                  read_swap;

  assign read_last = read_active_q && read_beat_q == read_beat_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active_q  <= 1'b0;
      read_beat_q    <= '0;
      job_read_ptr_q <= '0;
    end else if (head_due) begin
      read_active_q  <= 1'b1;
      read_beat_q    <= '0;
      job_read_ptr_q <= job_read_ptr_q + 1'b1;
    end else if (read_last) begin
      read_active_q <= 1'b0;
    end else if (read_active_q) begin
      read_beat_q <= read_beat_q + 1'b1;
    end
  end

  // next read row
  // Whether a row is the last one is registered beside it, so the next row is a plain increment
  // or zero, with no compare and subtract after the add.
  assign head_start_last = head.start == TIME_W'(MAIN_ROWS - 1);

  always_comb begin
    if (head_due) begin
      read_row_next      = head.start;
      read_row_next_last = head_start_last;
    end else if (read_job_q.split && read_part_row == '1) begin
      read_row_next      = read_job_q.start;
      read_row_next_last = read_start_last_q;
    end else begin
      read_row_next      = read_row_last_q ? '0 : read_row_q + 1'b1;
      read_row_next_last = read_row_q == TIME_W'(MAIN_ROWS - 2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_row_q      <= '0;
      read_row_last_q <= 1'b0;
    end else if (head_due || read_active_q) begin
      read_row_q      <= read_row_next;
      read_row_last_q <= read_row_next_last;
    end
  end

  // Each main bank takes its read row from a copy of its own, kept apart by the attribute. The
  // 20 tiles of both banks on one register would load it with 40 address pins.
  (* keep *) logic [TIME_W-1:0] bank_row_q[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_row_q[0] <= '0;
      bank_row_q[1] <= '0;
    end else if (head_due || read_active_q) begin
      bank_row_q[0] <= read_row_next;
      bank_row_q[1] <= read_row_next;
    end
  end

  always_ff @(posedge clk) begin
    if (head_due) begin
      read_job_q <= head;
      read_start_last_q <= head_start_last;
      read_beat_last_q <= head.split ? READ_W'(767) : READ_W'((1 << (head.log_points - 1)) - 1);
    end
  end

  assign out_start_o = head_due;

  always_comb begin
    read_part_row = read_beat_q[PART_ROW_W-1:0];
    read_main_row = read_row_q;
    if (read_job_q.split) begin
      read_swap = read_part_row[PART_ROW_W-1];
    end else begin
      case (read_job_q.log_points)
        LOG_POINTS_W'(7): read_swap = read_beat_q[5];
        LOG_POINTS_W'(8): read_swap = read_beat_q[6];
        LOG_POINTS_W'(9): read_swap = read_beat_q[7];
        LOG_POINTS_W'(10): read_swap = read_beat_q[8];
        default: read_swap = read_beat_q[9];
      endcase
    end
    read_side_row = {read_job_q.slot, read_part_row};
  end

  // memories
  fft_cplx_t [1:0] main_data;
  fft_cplx_t [1:0] side1_data;
  fft_cplx_t [1:0] side2_data;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    hoh_ram_1r1w #(
        .DEPTH(MAIN_ROWS),
        .WIDTH(WORD_W)
    ) u_main (
        .clk      (clk),
        .wr_en_i  (main_write_q),
        .wr_addr_i(main_row_q[bank]),
        .wr_data_i(bank_data_q[bank]),
        .rd_en_i  (read_active_q),
        .rd_addr_i(bank_row_q[bank]),
        .rd_data_o(main_data[bank])
    );

    hoh_ram_1r1w #(
        .DEPTH(SIDE_ROWS),
        .WIDTH(WORD_W)
    ) u_side1 (
        .clk      (clk),
        .wr_en_i  (side1_write_q),
        .wr_addr_i(side_row_q[bank]),
        .wr_data_i(bank_data_q[bank]),
        .rd_en_i  (read_active_q && read_job_q.split),
        .rd_addr_i(read_side_row),
        .rd_data_o(side1_data[bank])
    );

    hoh_ram_1r1w #(
        .DEPTH(SIDE_ROWS),
        .WIDTH(WORD_W)
    ) u_side2 (
        .clk      (clk),
        .wr_en_i  (side2_write_q),
        .wr_addr_i(side_row_q[bank]),
        .wr_data_i(bank_data_q[bank]),
        .rd_en_i  (read_active_q && read_job_q.split),
        .rd_addr_i(read_side_row),
        .rd_data_o(side2_data[bank])
    );
  end

  // read control pipeline
  typedef struct packed {
    logic                      valid;
    logic                      first;
    logic                      last;
    logic                      swap;
    logic                      split;
    logic                      inverse;
    logic signed [SHIFT_W-1:0] shift;
    logic signed [EXP_W-1:0]   exponent;
    logic [10:0]               bin;
  } read_ctrl_t;

  read_ctrl_t read_ctrl;
  read_ctrl_t ram_ctrl_q;
  read_ctrl_t bank_ctrl_q;

  always_comb begin
    read_ctrl.valid    = read_active_q;
    read_ctrl.first    = read_beat_q == '0;
    read_ctrl.last     = read_beat_q == read_beat_last_q;
    read_ctrl.swap     = read_swap;
    read_ctrl.split    = read_job_q.split;
    read_ctrl.inverse  = read_job_q.inverse;
    read_ctrl.shift    = read_job_q.shift;
    read_ctrl.exponent = read_job_q.exponent;
    read_ctrl.bin      = {read_beat_q, 1'b0};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_ctrl_q  <= '0;
      bank_ctrl_q <= '0;
    end else begin
      ram_ctrl_q  <= read_ctrl;
      bank_ctrl_q <= ram_ctrl_q;
    end
  end

  // registered memory outputs in bin order
  fft_cplx_t [1:0] part0_q;
  fft_cplx_t [1:0] part1_q;
  fft_cplx_t [1:0] part2_q;

  always_ff @(posedge clk) begin
    part0_q <= ram_ctrl_q.swap ? {main_data[0], main_data[1]} : main_data;
    part1_q <= ram_ctrl_q.swap ? {side1_data[0], side1_data[1]} : side1_data;
    part2_q <= ram_ctrl_q.swap ? {side2_data[0], side2_data[1]} : side2_data;
  end

  // radix-3 combine, a plain delay for power-of-two jobs
  fft_cplx_t [1:0] sum;

  hoh_fft_radix3 u_radix3 (
      .clk         (clk),
      .in_split_i  (bank_ctrl_q.split),
      .in_inverse_i(bank_ctrl_q.inverse),
      .in_bin_i    (bank_ctrl_q.bin),
      .in_part0_i  (part0_q),
      .in_part1_i  (part1_q),
      .in_part2_i  (part2_q),
      .out_sum_o   (sum)
  );

  read_ctrl_t sum_ctrl_q[RADIX3_LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < RADIX3_LATENCY; i++) begin
        sum_ctrl_q[i] <= '0;
      end
    end else begin
      sum_ctrl_q[0] <= bank_ctrl_q;
      for (int i = 1; i < RADIX3_LATENCY; i++) begin
        sum_ctrl_q[i] <= sum_ctrl_q[i-1];
      end
    end
  end

  // normalize to the block exponent
  localparam int unsigned WIDE_W = DATA_W + 1;

  function automatic logic signed [WIDE_W-1:0] scale(logic signed [DATA_W-1:0] value,
                                                     logic signed [SHIFT_W-1:0] shift);
    logic signed [WIDE_W-1:0] wide;
    logic [SHIFT_W-1:0] right;
    wide = WIDE_W'(value);
    if (shift >= 0) begin
      return wide <<< shift;
    end
    right = -shift;
    return (wide + (WIDE_W'(1) <<< (right - 1'b1))) >>> right;
  endfunction

  function automatic logic signed [SAMPLE_W-1:0] saturate(logic signed [WIDE_W-1:0] value);
    if (value > WIDE_W'(2 ** (SAMPLE_W - 1) - 1)) begin
      return SAMPLE_W'(2 ** (SAMPLE_W - 1) - 1);
    end
    if (value < -WIDE_W'(2 ** (SAMPLE_W - 1))) begin
      return SAMPLE_W'(-(2 ** (SAMPLE_W - 1)));
    end
    return SAMPLE_W'(value);
  endfunction

  typedef struct packed {
    logic                    valid;
    logic                    first;
    logic                    last;
    logic signed [EXP_W-1:0] exponent;
  } beat_ctrl_t;

  beat_ctrl_t               scale_ctrl_q;
  beat_ctrl_t               out_ctrl_q;
  logic signed [WIDE_W-1:0] scaled_q     [2][2];
  hoh_cplx_t   [       1:0] out_bins_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_ctrl_q <= '0;
      out_ctrl_q   <= '0;
    end else begin
      scale_ctrl_q.valid    <= sum_ctrl_q[RADIX3_LATENCY-1].valid;
      scale_ctrl_q.first    <= sum_ctrl_q[RADIX3_LATENCY-1].first;
      scale_ctrl_q.last     <= sum_ctrl_q[RADIX3_LATENCY-1].last;
      scale_ctrl_q.exponent <= sum_ctrl_q[RADIX3_LATENCY-1].exponent;
      out_ctrl_q            <= scale_ctrl_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      scaled_q[lane][0]   <= scale(sum[lane].re, sum_ctrl_q[RADIX3_LATENCY-1].shift);
      scaled_q[lane][1]   <= scale(sum[lane].im, sum_ctrl_q[RADIX3_LATENCY-1].shift);
      out_bins_q[lane].re <= saturate(scaled_q[lane][0]);
      out_bins_q[lane].im <= saturate(scaled_q[lane][1]);
    end
  end

  assign out_valid_o = out_ctrl_q.valid;
  assign out_first_o = out_ctrl_q.first;
  assign out_last_o = out_ctrl_q.last;
  assign out_exponent_o = out_ctrl_q.exponent;
  assign out_bins_o = out_bins_q;

endmodule
