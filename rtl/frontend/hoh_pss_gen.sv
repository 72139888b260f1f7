module hoh_pss_gen
  import hoh_pkg::*;
#(
    parameter int unsigned READERS = NUM_CARRIERS_MAX,
    parameter int unsigned REPLICA_W = 10,
    // stored replica = time-domain value * 2^(exponent - EXP_BIAS) for a unit-amplitude definition
    parameter int EXP_BIAS = 9,
    parameter int unsigned DEADLINE_CYCLES = 1 << 20,
    localparam int unsigned ROOTS = 3,
    localparam int unsigned TAP_W = 7
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic           [CYCLE_W-1:0]                             sched_now_i,
    output logic                                                     gen_sched_job_valid_o,
    input  logic                                                     gen_sched_job_ready_i,
    output hoh_job_t                                                 gen_sched_job_o,
    input  logic                                                     sched_gen_start_i,
    input  hoh_job_t                                                 sched_gen_job_i,
    output logic                                                     gen_fft_valid_o,
    output hoh_fft_in_t                                              gen_fft_in_o,
    input  logic                                                     post_elem_valid_i,
    input  hoh_elem_beat_t                                           post_elem_beat_i,
    input  logic           [READERS-1:0]                             search_replica_rd_en_i,
    input  logic           [READERS-1:0][TAP_W-1:0]                  search_replica_rd_addr_i,
    output logic           [READERS-1:0][ROOTS-1:0][2*REPLICA_W-1:0] gen_search_replica_o,
    output logic                                                     gen_search_replica_ready_o
);

  localparam int unsigned FFT_SRC_LATENCY = 16;
  localparam int unsigned BEATS = 64;
  localparam int unsigned BEAT_W = 6;
  localparam int unsigned ISSUE_DELAY = FFT_SRC_LATENCY - 3;
  localparam int unsigned Q_W = 6;
  localparam int unsigned ROOT_W = 2;
  localparam int unsigned BANK_DEPTH = 64;
  localparam int unsigned COUNT_W = TAP_W + 1;
  localparam int unsigned ROOT_U[ROOTS] = '{25, 29, 34};

  typedef logic [Q_W-1:0] phase_t;
  typedef logic signed [REPLICA_W-1:0] replica_t;

  localparam logic signed [31:0] REPLICA_MAX = 2 ** (REPLICA_W - 1) - 1;

  function automatic phase_t mod63_add(phase_t a, phase_t b);
    logic [Q_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum >= (Q_W + 1)'(63)) ? phase_t'(sum - (Q_W + 1)'(63)) : phase_t'(sum);
  endfunction

  // phase index at m = 31 and its first increment, per root
  function automatic phase_t start_phase(int unsigned u);
    return phase_t'((u * 31 * 32 / 2) % 63);
  endfunction

  function automatic phase_t start_step(int unsigned u);
    return phase_t'((u * 32) % 63);
  endfunction

  // job submission at reset
  logic [ROOT_W-1:0] submit_root_q;
  logic              submit_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      submit_root_q <= '0;
      submit_done_q <= 1'b0;
    end else if (gen_sched_job_valid_o && gen_sched_job_ready_i) begin
      submit_root_q <= submit_root_q + 1'b1;
      submit_done_q <= (submit_root_q == ROOT_W'(ROOTS - 1));
    end
  end

  assign gen_sched_job_valid_o = !submit_done_q;

  always_comb begin
    gen_sched_job_o            = '0;
    gen_sched_job_o.job_type   = JOB_REPLICA;
    gen_sched_job_o.entry      = ENTRY_W'(submit_root_q);
    gen_sched_job_o.size       = FFT_128;
    gen_sched_job_o.inverse    = 1'b1;
    gen_sched_job_o.ready_time = sched_now_i;
    gen_sched_job_o.deadline   = sched_now_i + DEADLINE_CYCLES;
  end

  // start delay line
  // starts are at least one job apart, so one held descriptor is enough
  logic     [ISSUE_DELAY-1:0] start_pipe_q;
  hoh_job_t                   pending_job_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_pipe_q  <= '0;
      pending_job_q <= '0;
    end else begin
      start_pipe_q <= {start_pipe_q[ISSUE_DELAY-2:0], sched_gen_start_i};
      if (sched_gen_start_i) begin
        pending_job_q <= sched_gen_job_i;
      end
    end
  end

  // element sequencer, two bins per beat
  logic                  issue_q;
  logic     [BEAT_W-1:0] beat_q;
  logic     [ROOT_W-1:0] root_q;
  hoh_job_t              job_q;
  phase_t                phase_q;
  phase_t                step_q;
  phase_t                root_step;
  phase_t                phase_odd;
  logic                  issue_start;

  assign issue_start = start_pipe_q[ISSUE_DELAY-1];

  always_comb begin
    root_step = '0;
    for (int r = 0; r < ROOTS; r++) begin
      if (root_q == ROOT_W'(r)) begin
        root_step = phase_t'(ROOT_U[r] % 63);
      end
    end
  end

  assign phase_odd = mod63_add(phase_q, step_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= 1'b0;
      beat_q  <= '0;
      root_q  <= '0;
      job_q   <= '0;
      phase_q <= '0;
      step_q  <= '0;
    end else if (issue_start) begin
      issue_q <= 1'b1;
      beat_q  <= '0;
      job_q   <= pending_job_q;
      root_q  <= pending_job_q.entry[ROOT_W-1:0];
      phase_q <= '0;
      step_q  <= '0;
      for (int r = 0; r < ROOTS; r++) begin
        if (pending_job_q.entry[ROOT_W-1:0] == ROOT_W'(r)) begin
          phase_q <= start_phase(ROOT_U[r]);
          step_q  <= start_step(ROOT_U[r]);
        end
      end
    end else if (issue_q) begin
      issue_q <= (beat_q != BEAT_W'(BEATS - 1));
      beat_q  <= beat_q + 1'b1;
      if (beat_q == BEAT_W'(BEATS / 4 * 3 - 1)) begin
        // the negative half starts again at m = 0
        phase_q <= '0;
        step_q  <= '0;
      end else begin
        phase_q <= mod63_add(phase_odd, mod63_add(step_q, root_step));
        step_q  <= mod63_add(step_q, mod63_add(root_step, root_step));
      end
    end
  end

  // bins 0 and 96 are empty, as are 32 to 95
  logic lookup_valid_q;
  logic lookup_first_q;
  logic lookup_last_q;
  logic lookup_even_zero_q;
  logic lookup_odd_zero_q;
  phase_t lookup_even_q;
  phase_t lookup_odd_q;
  hoh_job_t lookup_job_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q     <= 1'b0;
      lookup_first_q     <= 1'b0;
      lookup_last_q      <= 1'b0;
      lookup_even_zero_q <= 1'b0;
      lookup_odd_zero_q  <= 1'b0;
      lookup_even_q      <= '0;
      lookup_odd_q       <= '0;
      lookup_job_q       <= '0;
    end else begin
      lookup_valid_q <= issue_q;
      if (issue_q) begin
        lookup_first_q <= (beat_q == '0);
        lookup_last_q <= (beat_q == BEAT_W'(BEATS - 1));
        lookup_even_zero_q <= (beat_q == '0) || (beat_q >= BEAT_W'(BEATS / 4) && beat_q <= BEAT_W'(BEATS / 4 * 3));
        lookup_odd_zero_q <= (beat_q >= BEAT_W'(BEATS / 4) && beat_q < BEAT_W'(BEATS / 4 * 3));
        lookup_even_q <= phase_q;
        lookup_odd_q <= phase_odd;
        lookup_job_q <= job_q;
      end
    end
  end

  // table lookup with the upper half mirrored: exp(-j 2 pi q / 63) = conj of entry 63 - q
  localparam int unsigned TABLE_ENTRIES = 32;

  hoh_cplx_t lane_value[2];

  for (genvar lane = 0; lane < 2; lane++) begin : g_lookup
    phase_t                     phase;
    logic                       zero;
    logic                       upper;
    logic        [         4:0] entry;
    logic signed [SAMPLE_W-1:0] cosine;
    logic signed [SAMPLE_W-1:0] sine;

    assign phase = (lane == 0) ? lookup_even_q : lookup_odd_q;
    assign zero  = (lane == 0) ? lookup_even_zero_q : lookup_odd_zero_q;
    assign upper = phase >= phase_t'(TABLE_ENTRIES);
    assign entry = upper ? 5'(phase_t'(63) - phase) : 5'(phase);

    hoh_pss_gen_rom u_rom (
        .index_i(entry),
        .cos_o  (cosine),
        .sin_o  (sine)
    );

    always_comb begin
      lane_value[lane] = '0;
      if (!zero) begin
        lane_value[lane].re = cosine;
        lane_value[lane].im = upper ? sine : -sine;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_fft_valid_o <= 1'b0;
      gen_fft_in_o    <= '0;
    end else begin
      gen_fft_valid_o <= lookup_valid_q;
      if (lookup_valid_q) begin
        gen_fft_in_o.first   <= lookup_first_q;
        gen_fft_in_o.last    <= lookup_last_q;
        gen_fft_in_o.tag     <= job_to_tag(lookup_job_q, 1'b0);
        gen_fft_in_o.sample0 <= lane_value[0];
        gen_fft_in_o.sample1 <= lane_value[1];
      end else begin
        gen_fft_in_o <= '0;
      end
    end
  end

  // result capture and scaling, with rounding half up and saturation
  typedef struct packed {
    logic               round;
    logic signed [31:0] value;
  } shifted_t;

  // A right shift by s is taken as a shift by s - 1 and a rounding step, so that the rounding
  // add stays out of the shift stage.
  function automatic shifted_t shift_tap(logic signed [SAMPLE_W-1:0] mantissa,
                                         logic signed [EXP_W-1:0] exponent);
    shifted_t result;
    logic signed [7:0] shift;
    shift = 8'(exponent) - 8'(EXP_BIAS);
    result.round = shift < 0;
    if (shift < 0) result.value = 32'(mantissa) >>> (-shift - 8'sd1);
    else result.value = 32'(mantissa) <<< shift;
    return result;
  endfunction

  function automatic replica_t scale_tap(shifted_t shifted);
    logic signed [31:0] value;
    value = shifted.round ? (shifted.value + 32'sd1) >>> 1 : shifted.value;
    if (value > REPLICA_MAX) begin
      return replica_t'(REPLICA_MAX);
    end else if (value < -REPLICA_MAX - 1) begin
      return replica_t'(-REPLICA_MAX - 1);
    end
    return replica_t'(value);
  endfunction

  logic                                capture_beat;
  logic                                write_valid_q     [2];
  logic [     ROOT_W-1:0]              write_root_q      [2];
  logic [      TAP_W-1:0]              write_tap_q       [2];
  logic [2*REPLICA_W-1:0]              write_data_q      [2];
  logic [      ROOTS-1:0][COUNT_W-1:0] written_q;
  logic                                ready_q;

  // job boundaries come from the tap count, not the beat flags
  logic                                unused_beat_flags;
  assign unused_beat_flags = post_elem_beat_i.first ^ post_elem_beat_i.last;

  assign capture_beat = post_elem_valid_i && post_elem_beat_i.tag.job_type == JOB_REPLICA;

  // The element beat fans out to every consumer, so it is registered here before the scaling.
  logic                                beat_valid_q;
  logic        [       1:0]            beat_tap_valid_q;
  logic        [ROOT_W-1:0]            beat_root_q;
  logic        [       1:0][TAP_W-1:0] beat_tap_q;
  hoh_cplx_t   [       1:0]            beat_value_q;
  logic signed [ EXP_W-1:0]            beat_exponent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_tap_valid_q <= '0;
      beat_root_q <= '0;
      beat_tap_q <= '0;
      beat_value_q <= '0;
      beat_exponent_q <= '0;
    end else begin
      beat_valid_q <= capture_beat;
      beat_tap_valid_q[0] <= capture_beat && post_elem_beat_i.lane_valid[0]
          && post_elem_beat_i.elem0.kind == ELEM_TAP;
      beat_tap_valid_q[1] <= capture_beat && post_elem_beat_i.lane_valid[1]
          && post_elem_beat_i.elem1.kind == ELEM_TAP;
      if (capture_beat) begin
        beat_root_q <= post_elem_beat_i.tag.entry[ROOT_W-1:0];
        beat_tap_q[0] <= post_elem_beat_i.elem0.k[TAP_W-1:0];
        beat_tap_q[1] <= post_elem_beat_i.elem1.k[TAP_W-1:0];
        beat_value_q[0] <= post_elem_beat_i.elem0.value;
        beat_value_q[1] <= post_elem_beat_i.elem1.value;
        beat_exponent_q <= post_elem_beat_i.exponent;
      end
    end
  end

  // exponent shift, then rounding and saturation
  logic                              shift_valid_q;
  logic     [       1:0]             shift_tap_valid_q;
  logic     [ROOT_W-1:0]             shift_root_q;
  logic     [       1:0][ TAP_W-1:0] shift_tap_q;
  shifted_t [       1:0][       1:0] shift_value_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_valid_q <= 1'b0;
      shift_tap_valid_q <= '0;
      shift_root_q <= '0;
      shift_tap_q <= '0;
      shift_value_q <= '0;
    end else begin
      shift_valid_q <= beat_valid_q;
      shift_tap_valid_q <= beat_tap_valid_q;
      if (beat_valid_q) begin
        shift_root_q <= beat_root_q;
        shift_tap_q  <= beat_tap_q;
        for (int lane = 0; lane < 2; lane++) begin
          shift_value_q[lane][1] <= shift_tap(beat_value_q[lane].im, beat_exponent_q);
          shift_value_q[lane][0] <= shift_tap(beat_value_q[lane].re, beat_exponent_q);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int lane = 0; lane < 2; lane++) begin
        write_valid_q[lane] <= 1'b0;
        write_root_q[lane]  <= '0;
        write_tap_q[lane]   <= '0;
        write_data_q[lane]  <= '0;
      end
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        write_valid_q[lane] <= shift_tap_valid_q[lane];
        if (shift_valid_q) begin
          write_root_q[lane] <= shift_root_q;
          write_tap_q[lane] <= shift_tap_q[lane];
          write_data_q[lane] <= {
            scale_tap(shift_value_q[lane][1]), scale_tap(shift_value_q[lane][0])
          };
        end
      end
    end
  end

  // written taps per root
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
      ready_q   <= 1'b0;
    end else begin
      for (int r = 0; r < ROOTS; r++) begin
        written_q[r] <= written_q[r]
            + COUNT_W'(write_valid_q[0] && write_root_q[0] == ROOT_W'(r)
                       && written_q[r] != COUNT_W'(1 << TAP_W))
            + COUNT_W'(write_valid_q[1] && write_root_q[1] == ROOT_W'(r)
                       && written_q[r] != COUNT_W'(1 << TAP_W));
      end
      ready_q <= (written_q[0] == COUNT_W'(1 << TAP_W)) && (written_q[1] == COUNT_W'(1 << TAP_W))
          && (written_q[2] == COUNT_W'(1 << TAP_W));
    end
  end

  assign gen_search_replica_ready_o = ready_q;

  // replica banks by tap parity, one copy per reader
  for (genvar reader = 0; reader < READERS; reader++) begin : g_reader
    logic                                   read_bank_q;
    logic [ROOTS-1:0][1:0][2*REPLICA_W-1:0] bank_data;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_bank_q <= 1'b0;
      end else if (search_replica_rd_en_i[reader]) begin
        read_bank_q <= search_replica_rd_addr_i[reader][0];
      end
    end

    for (genvar root = 0; root < ROOTS; root++) begin : g_root
      for (genvar bank = 0; bank < 2; bank++) begin : g_bank
        logic                          write_enable;
        logic [$clog2(BANK_DEPTH)-1:0] write_address;
        logic [       2*REPLICA_W-1:0] write_data;

        always_comb begin
          write_enable  = 1'b0;
          write_address = '0;
          write_data    = '0;
          for (int lane = 0; lane < 2; lane++) begin
            if (write_valid_q[lane] && write_root_q[lane] == ROOT_W'(root)
                && write_tap_q[lane][0] == 1'(bank)) begin
              write_enable  = 1'b1;
              write_address = write_tap_q[lane][TAP_W-1:1];
              write_data    = write_data_q[lane];
            end
          end
        end

        hoh_ram_1r1w #(
            .DEPTH(BANK_DEPTH),
            .WIDTH(2 * REPLICA_W)
        ) u_bank (
            .clk(clk),
            .wr_en_i(write_enable),
            .wr_addr_i(write_address),
            .wr_data_i(write_data),
            .rd_en_i  (search_replica_rd_en_i[reader]
                       && search_replica_rd_addr_i[reader][0] == 1'(bank)),
            .rd_addr_i(search_replica_rd_addr_i[reader][TAP_W-1:1]),
            .rd_data_o(bank_data[root][bank])
        );
      end

      assign gen_search_replica_o[reader][root] = bank_data[root][read_bank_q];
    end
  end

endmodule
