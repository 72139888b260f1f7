module hoh_pss_corr
  import hoh_pkg::*;
#(
    parameter int unsigned REPLICA_W = 10,
    localparam int unsigned ROOTS = 3,
    localparam int unsigned SEGMENTS = 4,
    localparam int unsigned TAP_W = 7,
    localparam int unsigned PARTIAL_W = 32,
    localparam int unsigned ENERGY_W = 40
) (
    input logic clk,
    input logic rst_n,
    input logic clear_i,
    input logic search_sample_valid_i,
    input hoh_capture_word_t [NUM_ANTENNAS-1:0] search_sample_word_i,
    output logic corr_replica_rd_en_o,
    output logic [TAP_W-1:0] corr_replica_rd_addr_o,
    input logic [ROOTS-1:0][2*REPLICA_W-1:0] gen_replica_i,
    output logic corr_busy_o,
    output logic corr_valid_o,
    output logic corr_window_valid_o,
    output logic [ENERGY_W-1:0] corr_energy_o,
    output logic signed       [ROOTS-1:0][SEGMENTS-1:0][NUM_ANTENNAS-1:0][1:0][PARTIAL_W-1:0]
                                                          corr_partial_o
);

  localparam int unsigned WINDOW = 128;
  localparam int unsigned RUN_W = TAP_W + 1;
  localparam int unsigned PRODUCT_W = SAMPLE_W + REPLICA_W;
  localparam int unsigned ENERGY_LOW_W = 24;
  localparam int unsigned SQUARE_W = 2 * SAMPLE_W;
  localparam int unsigned DONE_DELAY = 3;

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [REPLICA_W-1:0] replica_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [PARTIAL_W-1:0] partial_t;

  // history write and window validity
  logic [TAP_W-1:0] write_pointer_q;
  logic [TAP_W-1:0] base_q;
  logic [RUN_W-1:0] run_q;
  logic             window_valid_q;
  logic             sample_invalid;
  logic [RUN_W-1:0] run_next;

  assign sample_invalid = search_sample_word_i[0].invalid || search_sample_word_i[1].invalid;
  assign run_next = sample_invalid ? '0 : ((run_q == RUN_W'(WINDOW)) ? run_q : run_q + 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      base_q          <= '0;
      run_q           <= '0;
      window_valid_q  <= 1'b0;
    end else if (clear_i) begin
      run_q          <= '0;
      window_valid_q <= 1'b0;
    end else if (search_sample_valid_i) begin
      write_pointer_q <= write_pointer_q + 1'b1;
      base_q          <= write_pointer_q + 1'b1;
      run_q           <= run_next;
      window_valid_q  <= (run_next == RUN_W'(WINDOW));
    end
  end

  // sweep over the window, oldest sample first
  logic             sweep_q;
  logic [TAP_W-1:0] tap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q <= 1'b0;
      tap_q   <= '0;
    end else if (clear_i) begin
      sweep_q <= 1'b0;
      tap_q   <= '0;
    end else if (search_sample_valid_i) begin
      sweep_q <= 1'b1;
      tap_q   <= '0;
    end else if (sweep_q) begin
      sweep_q <= (tap_q != TAP_W'(WINDOW - 1));
      tap_q   <= tap_q + 1'b1;
    end
  end

  assign corr_replica_rd_en_o   = sweep_q;
  assign corr_replica_rd_addr_o = tap_q;

  hoh_cplx_t history_data[NUM_ANTENNAS];

  for (genvar antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin : g_history
    hoh_cplx_t write_value;

    // invalid samples are stored as zero so that they add no energy
    assign write_value = search_sample_word_i[antenna].invalid ? '0
        : search_sample_word_i[antenna].value;

    hoh_ram_1r1w #(
        .DEPTH(WINDOW),
        .WIDTH(2 * SAMPLE_W)
    ) u_history (
        .clk      (clk),
        .wr_en_i  (search_sample_valid_i && !clear_i),
        .wr_addr_i(write_pointer_q),
        .wr_data_i(write_value),
        .rd_en_i  (sweep_q),
        .rd_addr_i(base_q + tap_q),
        .rd_data_o(history_data[antenna])
    );
  end

  // read data registered
  logic                  read_valid_q;
  logic      [TAP_W-1:0] read_tap_q;
  logic                  operand_valid_q;
  logic      [TAP_W-1:0] operand_tap_q;
  hoh_cplx_t             operand_sample_q [NUM_ANTENNAS];
  replica_t              operand_replica_q[           2] [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_tap_q   <= '0;
    end else begin
      read_valid_q <= sweep_q && !clear_i;
      read_tap_q   <= tap_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operand_valid_q <= 1'b0;
      operand_tap_q   <= '0;
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        operand_sample_q[a] <= '0;
      end
      for (int r = 0; r < 2; r++) begin
        operand_replica_q[r][0] <= '0;
        operand_replica_q[r][1] <= '0;
      end
    end else begin
      operand_valid_q <= read_valid_q && !clear_i;
      if (read_valid_q) begin
        operand_tap_q <= read_tap_q;
        for (int a = 0; a < NUM_ANTENNAS; a++) begin
          operand_sample_q[a] <= history_data[a];
        end
        for (int r = 0; r < 2; r++) begin
          operand_replica_q[r][0] <= replica_t'(gen_replica_i[r][REPLICA_W-1:0]);
          operand_replica_q[r][1] <= replica_t'(gen_replica_i[r][2*REPLICA_W-1:REPLICA_W]);
        end
      end
    end
  end

  // root 34 is the time-domain conjugate of root 29, so replica 1 serves both
  logic                                           product_valid_q;
  logic     [       TAP_W-1:0]                    product_tap_q;
  product_t                                       product_q       [NUM_ANTENNAS][2][4];
  logic     [NUM_ANTENNAS-1:0][1:0][SQUARE_W-1:0] square_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_valid_q <= 1'b0;
      product_tap_q   <= '0;
      square_q        <= '0;
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        for (int r = 0; r < 2; r++) begin
          for (int p = 0; p < 4; p++) begin
            product_q[a][r][p] <= '0;
          end
        end
      end
    end else begin
      product_valid_q <= operand_valid_q && !clear_i;
      if (operand_valid_q) begin
        product_tap_q <= operand_tap_q;
        for (int a = 0; a < NUM_ANTENNAS; a++) begin
          for (int r = 0; r < 2; r++) begin
            product_q[a][r][0] <= operand_sample_q[a].re * operand_replica_q[r][0];
            product_q[a][r][1] <= operand_sample_q[a].im * operand_replica_q[r][1];
            product_q[a][r][2] <= operand_sample_q[a].im * operand_replica_q[r][0];
            product_q[a][r][3] <= operand_sample_q[a].re * operand_replica_q[r][1];
          end
          square_q[a][0] <= SQUARE_W'(operand_sample_q[a].re * operand_sample_q[a].re);
          square_q[a][1] <= SQUARE_W'(operand_sample_q[a].im * operand_sample_q[a].im);
        end
      end
    end
  end

  // complex terms per root and antenna
  logic                    term_valid_q;
  logic     [   TAP_W-1:0] term_tap_q;
  partial_t                term_q        [ROOTS][NUM_ANTENNAS][2];
  logic     [SQUARE_W-1:0] energy_term_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_valid_q  <= 1'b0;
      term_tap_q    <= '0;
      energy_term_q <= '0;
      for (int r = 0; r < ROOTS; r++) begin
        for (int a = 0; a < NUM_ANTENNAS; a++) begin
          term_q[r][a][0] <= '0;
          term_q[r][a][1] <= '0;
        end
      end
    end else begin
      term_valid_q <= product_valid_q && !clear_i;
      if (product_valid_q) begin
        term_tap_q <= product_tap_q;
        for (int a = 0; a < NUM_ANTENNAS; a++) begin
          for (int r = 0; r < 2; r++) begin
            term_q[r][a][0] <= PARTIAL_W'(product_q[a][r][0]) + PARTIAL_W'(product_q[a][r][1]);
            term_q[r][a][1] <= PARTIAL_W'(product_q[a][r][2]) - PARTIAL_W'(product_q[a][r][3]);
          end
          term_q[2][a][0] <= PARTIAL_W'(product_q[a][1][0]) - PARTIAL_W'(product_q[a][1][1]);
          term_q[2][a][1] <= PARTIAL_W'(product_q[a][1][2]) + PARTIAL_W'(product_q[a][1][3]);
        end
        // four squares of 30 bits each fit 32 bits
        energy_term_q <= (square_q[0][0] + square_q[0][1]) + (square_q[1][0] + square_q[1][1]);
      end
    end
  end

  // segment accumulation
  logic           segment_start;
  logic           segment_end;
  logic     [1:0] segment;
  partial_t       acc_q         [ROOTS][NUM_ANTENNAS][2];
  partial_t       acc_next      [ROOTS][NUM_ANTENNAS][2];

  assign segment_start = (term_tap_q[4:0] == '0);
  assign segment_end   = (term_tap_q[4:0] == '1);
  assign segment       = term_tap_q[TAP_W-1:TAP_W-2];

  always_comb begin
    for (int r = 0; r < ROOTS; r++) begin
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        for (int c = 0; c < 2; c++) begin
          acc_next[r][a][c] = (segment_start ? '0 : acc_q[r][a][c]) + term_q[r][a][c];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_partial_o <= '0;
      for (int r = 0; r < ROOTS; r++) begin
        for (int a = 0; a < NUM_ANTENNAS; a++) begin
          acc_q[r][a][0] <= '0;
          acc_q[r][a][1] <= '0;
        end
      end
    end else if (term_valid_q) begin
      for (int r = 0; r < ROOTS; r++) begin
        for (int a = 0; a < NUM_ANTENNAS; a++) begin
          for (int c = 0; c < 2; c++) begin
            acc_q[r][a][c] <= acc_next[r][a][c];
            if (segment_end) begin
              corr_partial_o[r][segment][a][c] <= acc_next[r][a][c];
            end
          end
        end
      end
    end
  end

  // window energy, carry kept between the two halves
  logic [         ENERGY_LOW_W-1:0] energy_low_q;
  logic                             energy_carry_q;
  logic [ENERGY_W-ENERGY_LOW_W-1:0] energy_high_q;
  logic [           ENERGY_LOW_W:0] energy_low_sum;

  assign energy_low_sum = {1'b0, (segment_start && term_tap_q == '0) ? '0 : energy_low_q}
      + {1'b0, energy_term_q[ENERGY_LOW_W-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_low_q   <= '0;
      energy_carry_q <= 1'b0;
      energy_high_q  <= '0;
    end else if (term_valid_q) begin
      energy_low_q   <= energy_low_sum[ENERGY_LOW_W-1:0];
      energy_carry_q <= energy_low_sum[ENERGY_LOW_W];
      if (term_tap_q == '0) begin
        energy_high_q <= (ENERGY_W - ENERGY_LOW_W)'(energy_term_q[SQUARE_W-1:ENERGY_LOW_W]);
      end else begin
        energy_high_q <= energy_high_q
            + (ENERGY_W - ENERGY_LOW_W)'(energy_term_q[SQUARE_W-1:ENERGY_LOW_W])
            + (ENERGY_W - ENERGY_LOW_W)'(energy_carry_q);
      end
    end else if (energy_carry_q) begin
      energy_high_q  <= energy_high_q + 1'b1;
      energy_carry_q <= 1'b0;
    end
  end

  // done after the last carry has settled
  logic [DONE_DELAY-1:0] done_pipe_q;
  logic                  busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_pipe_q <= '0;
      busy_q      <= 1'b0;
    end else if (clear_i) begin
      done_pipe_q <= '0;
      busy_q      <= 1'b0;
    end else begin
      done_pipe_q <= {
        done_pipe_q[DONE_DELAY-2:0], term_valid_q && term_tap_q == TAP_W'(WINDOW - 1)
      };
      if (search_sample_valid_i) begin
        busy_q <= 1'b1;
      end else if (done_pipe_q[DONE_DELAY-1]) begin
        busy_q <= 1'b0;
      end
    end
  end

  assign corr_busy_o         = busy_q;
  assign corr_valid_o        = done_pipe_q[DONE_DELAY-1];
  assign corr_window_valid_o = window_valid_q;
  assign corr_energy_o       = {energy_high_q, energy_low_q};

endmodule
