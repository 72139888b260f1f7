module hoh_window_reader
  import hoh_pkg::*;
  import hoh_sched_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 4,
    localparam int unsigned CAPTURE_RD_LATENCY = 2,
    localparam int unsigned FIRST_READ = FFT_SRC_LATENCY - CAPTURE_RD_LATENCY - ROT_LATENCY - 2
) (
    input logic clk,
    input logic rst_n,

    input logic            start_valid_i,
    input hoh_job_t        start_job_i,
    input hoh_rot_params_t start_params_i,

    // capture store read ports
    output logic              [NUM_STREAMS-1:0][1:0]                     capture_rd_en_o,
    output logic              [NUM_STREAMS-1:0][1:0][CAPTURE_ADDR_W-1:0] capture_rd_addr_o,
    input  hoh_capture_word_t [NUM_STREAMS-1:0][1:0]                     capture_rd_data_i,
    input  logic              [NUM_STREAMS-1:0][1:0]                     capture_rd_valid_i,

    output logic        fft_in_valid_o,
    output hoh_fft_in_t fft_in_o,

    output logic         cp_pair_valid_o,
    output hoh_cp_pair_t cp_pair_o,

    output logic busy_o
);

  localparam int unsigned STREAM_IDX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;

  typedef struct packed {
    logic       job_sel;
    logic       first;
    logic       last;
    logic       late;
    logic [1:0] invalid;
  } beat_side_t;

  // job registers, two deep so a tag outlives the next start
  hoh_job_t [1:0] job_q;
  logic job_sel_q;
  hoh_job_t next_job_q;
  logic next_valid_q;
  logic [2:0] next_wait_q;
  logic active_q;
  hoh_read_mode_e mode_q;
  // the largest size fits the address width, so the top bit is never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SPAN_W-1:0] points_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SPAN_W-1:0] beats_left_q;
  logic [SPAN_W-1:0] rel0_q;
  logic [SPAN_W-1:0] rel_seq_q;
  logic [STRIDE_BEAT_W-1:0] stride_beat_q;
  logic cp_late_q;
  logic first_q;
  logic [STREAM_IDX_W-1:0] stream_q;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic hoh_read_mode_e mode_of(hoh_job_t job);
    if (job.job_type == JOB_CP) return READ_CP;
    if (job.size == FFT_1536) return READ_STRIDE3;
    return READ_LINEAR;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic issue;
  logic issue_last;
  logic load;
  assign issue = active_q;
  assign issue_last = issue && beats_left_q == SPAN_W'(1);
  assign load = next_valid_q && next_wait_q == '0;

  // The set that rotates the job is the new one when the window starts at or after m, by the sign
  // of the start less m modulo 2^48 as in the rotator, so a slot across the index wrap keeps one
  // set. The high half and the choice come a cycle after the start, while the job still waits for
  // its first read.
  localparam int unsigned HALF_W = INDEX_W / 2;

  logic set_check_q;
  logic [HALF_W:0] set_low_q;
  logic [HALF_W-1:0] set_start_high_q;
  logic [HALF_W-1:0] set_switch_high_q;
  logic [PARAM_SET_W-1:0] set_old_q;
  logic [PARAM_SET_W-1:0] set_new_q;
  logic [HALF_W-1:0] set_high;
  logic set_after;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_check_q <= 1'b0;
      set_low_q <= '0;
      set_start_high_q <= '0;
      set_switch_high_q <= '0;
      set_old_q <= '0;
      set_new_q <= '0;
    end else begin
      set_check_q <= start_valid_i;
      if (start_valid_i) begin
        set_low_q <= {1'b0, start_job_i.start_index[HALF_W-1:0]} -
            {1'b0, start_params_i.effective_index[HALF_W-1:0]};
        set_start_high_q <= start_job_i.start_index[INDEX_W-1:HALF_W];
        set_switch_high_q <= start_params_i.effective_index[INDEX_W-1:HALF_W];
        set_old_q <= start_params_i.set_old;
        set_new_q <= start_params_i.set_new;
      end
    end
  end

  assign set_high  = set_start_high_q - set_switch_high_q - HALF_W'(set_low_q[HALF_W]);
  assign set_after = !set_high[HALF_W-1];

  // the next job waits here while the previous one may still be reading
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_job_q   <= '0;
      next_valid_q <= 1'b0;
      next_wait_q  <= '0;
    end else if (start_valid_i) begin
      next_job_q   <= start_job_i;
      next_valid_q <= 1'b1;
      next_wait_q  <= 3'(FIRST_READ - 3);
    end else begin
      if (set_check_q) next_job_q.param_set <= set_after ? set_new_q : set_old_q;
      if (load) begin
        next_valid_q <= 1'b0;
      end else if (next_valid_q) begin
        next_wait_q <= next_wait_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q <= '0;
      job_sel_q <= 1'b0;
      active_q <= 1'b0;
      mode_q <= READ_LINEAR;
      points_q <= '0;
      beats_left_q <= '0;
      rel0_q <= '0;
      rel_seq_q <= '0;
      stride_beat_q <= '0;
      cp_late_q <= 1'b0;
      first_q <= 1'b0;
      stream_q <= '0;
    end else if (load) begin
      job_q[!job_sel_q] <= next_job_q;
      job_sel_q <= !job_sel_q;
      active_q <= 1'b1;
      mode_q <= mode_of(next_job_q);
      points_q <= size_points(next_job_q.size);
      beats_left_q <= job_busy(next_job_q.job_type, next_job_q.size);
      rel0_q <= '0;
      rel_seq_q <= '0;
      stride_beat_q <= '0;
      cp_late_q <= 1'b0;
      first_q <= 1'b1;
      stream_q <= STREAM_IDX_W'(2 * 32'(next_job_q.carrier) + 32'(next_job_q.antenna));
    end else if (active_q) begin
      first_q <= 1'b0;
      beats_left_q <= beats_left_q - 1'b1;
      if (issue_last) active_q <= 1'b0;
      case (mode_q)
        READ_STRIDE3: begin
          if (stride_beat_q == STRIDE_BEAT_W'(STRIDE_BEATS - 1)) begin
            stride_beat_q <= '0;
            rel_seq_q <= rel_seq_q + 1'b1;
            rel0_q <= rel_seq_q + 1'b1;
          end else begin
            stride_beat_q <= stride_beat_q + 1'b1;
            rel0_q <= rel0_q + SPAN_W'(2 * STRIDE);
          end
        end
        READ_CP: begin
          cp_late_q <= !cp_late_q;
          if (cp_late_q) rel0_q <= rel0_q + 1'b1;
        end
        default: rel0_q <= rel0_q + SPAN_W'(2);
      endcase
    end
  end

  // read issue
  beat_side_t issue_side_q;
  logic [1:0] issue_lanes_q;
  logic [STREAM_IDX_W-1:0] issue_stream_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_rd_en_o <= '0;
      capture_rd_addr_o <= '0;
      issue_side_q <= '0;
      issue_lanes_q <= '0;
      issue_stream_q <= '0;
    end else begin
      logic [CAPTURE_ADDR_W-1:0] base;
      logic [CAPTURE_ADDR_W-1:0] lane0;
      logic [CAPTURE_ADDR_W-1:0] lane1;
      base = job_q[job_sel_q].start_index[CAPTURE_ADDR_W-1:0];
      case (mode_q)
        READ_STRIDE3: begin
          lane0 = base + CAPTURE_ADDR_W'(rel0_q);
          lane1 = base + CAPTURE_ADDR_W'(rel0_q) + CAPTURE_ADDR_W'(STRIDE);
        end
        READ_CP: begin
          lane0 = base + CAPTURE_ADDR_W'(rel0_q) + (cp_late_q ? CAPTURE_ADDR_W'(points_q) : '0);
          lane1 = '0;
        end
        default: begin
          lane0 = base + CAPTURE_ADDR_W'(rel0_q);
          lane1 = base + CAPTURE_ADDR_W'(rel0_q) + CAPTURE_ADDR_W'(1);
        end
      endcase
      capture_rd_en_o <= '0;
      issue_lanes_q   <= '0;
      if (issue) begin
        capture_rd_en_o[stream_q] <= (mode_q == READ_CP) ? 2'b01 : 2'b11;
        issue_lanes_q <= (mode_q == READ_CP) ? 2'b01 : 2'b11;
        capture_rd_addr_o[stream_q][0] <= lane0;
        capture_rd_addr_o[stream_q][1] <= lane1;
      end
      issue_stream_q <= stream_q;
      issue_side_q.job_sel <= job_sel_q;
      issue_side_q.first <= first_q;
      issue_side_q.last <= issue_last;
      issue_side_q.late <= cp_late_q;
      issue_side_q.invalid <= '0;
    end
  end

  // wait for the store
  beat_side_t [CAPTURE_RD_LATENCY-1:0] flight_side_q;
  logic [CAPTURE_RD_LATENCY-1:0][1:0] flight_lanes_q;
  logic [CAPTURE_RD_LATENCY-1:0][STREAM_IDX_W-1:0] flight_stream_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_side_q   <= '0;
      flight_lanes_q  <= '0;
      flight_stream_q <= '0;
    end else begin
      flight_side_q[0]   <= issue_side_q;
      flight_lanes_q[0]  <= issue_lanes_q;
      flight_stream_q[0] <= issue_stream_q;
      for (int stage = 1; stage < CAPTURE_RD_LATENCY; stage++) begin
        flight_side_q[stage]   <= flight_side_q[stage-1];
        flight_lanes_q[stage]  <= flight_lanes_q[stage-1];
        flight_stream_q[stage] <= flight_stream_q[stage-1];
      end
    end
  end

  // capture the data
  logic [1:0] data_valid_q;
  hoh_cplx_t [1:0] data_sample_q;
  beat_side_t data_side_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid_q  <= '0;
      data_sample_q <= '0;
      data_side_q   <= '0;
    end else begin
      beat_side_t side;
      logic [STREAM_IDX_W-1:0] stream;
      side   = flight_side_q[CAPTURE_RD_LATENCY-1];
      stream = flight_stream_q[CAPTURE_RD_LATENCY-1];
      data_valid_q <= flight_lanes_q[CAPTURE_RD_LATENCY-1];
      // a lane read without valid data is marked invalid rather than trusted
      for (int lane = 0; lane < 2; lane++) begin
        data_sample_q[lane] <= capture_rd_data_i[stream][lane].value;
        side.invalid[lane] = flight_lanes_q[CAPTURE_RD_LATENCY-1][lane] &&
            (capture_rd_data_i[stream][lane].invalid || !capture_rd_valid_i[stream][lane]);
      end
      data_side_q <= side;
    end
  end

  // rotation
  logic [1:0] rot_valid;
  hoh_cplx_t [1:0] rot_sample;
  // the phase output is for checkers and tests
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0][PHASE_W-1:0] rot_phase;
  /* verilator lint_on UNUSEDSIGNAL */
  beat_side_t rot_side;

  hoh_rotator #(
      .SIDE_W($bits(beat_side_t))
  ) u_rotator (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid_i (start_valid_i),
      .start_index_i (start_job_i.start_index),
      .start_mode_i  (mode_of(start_job_i)),
      .start_points_i(size_points(start_job_i.size)),
      .start_params_i(start_params_i),
      .in_valid_i    (data_valid_q),
      .in_first_i    (data_side_q.first),
      .in_sample_i   (data_sample_q),
      .in_side_i     (data_side_q),
      .out_valid_o   (rot_valid),
      .out_sample_o  (rot_sample),
      .out_phase_o   (rot_phase),
      .out_side_o    (rot_side)
  );

  // fft beats and cp pairs, invalid accumulated over the job
  logic invalid_acc_q;
  hoh_cplx_t early_q;
  logic early_first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_in_valid_o <= 1'b0;
      fft_in_o <= '0;
      cp_pair_valid_o <= 1'b0;
      cp_pair_o <= '0;
      invalid_acc_q <= 1'b0;
      early_q <= '0;
      early_first_q <= 1'b0;
    end else begin
      logic invalid;
      hoh_job_t job;
      job = job_q[rot_side.job_sel];
      invalid = (rot_side.first ? 1'b0 : invalid_acc_q) || (rot_side.invalid != '0);
      fft_in_valid_o  <= 1'b0;
      cp_pair_valid_o <= 1'b0;
      if (rot_valid != '0) begin
        invalid_acc_q <= invalid;
        if (job.job_type == JOB_CP) begin
          if (!rot_side.late) begin
            early_q <= rot_sample[0];
            early_first_q <= rot_side.first;
          end else begin
            cp_pair_valid_o <= 1'b1;
            cp_pair_o.first <= early_first_q;
            cp_pair_o.last  <= rot_side.last;
            cp_pair_o.tag   <= job_to_tag(job, invalid);
            cp_pair_o.early <= early_q;
            cp_pair_o.late  <= rot_sample[0];
          end
        end else begin
          fft_in_valid_o <= 1'b1;
          fft_in_o.first <= rot_side.first;
          fft_in_o.last <= rot_side.last;
          fft_in_o.tag <= job_to_tag(job, invalid);
          fft_in_o.sample0 <= rot_sample[0];
          fft_in_o.sample1 <= rot_sample[1];
        end
      end
    end
  end

  assign busy_o = active_q || next_valid_q;

endmodule
