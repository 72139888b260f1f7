module hoh_capture_ram
  import hoh_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   stop_i,
    input  logic                                   ingress_sample_valid_i,
    input  logic              [CAPTURE_ADDR_W-1:0] ingress_sample_index_i,
    input  hoh_capture_word_t                      ingress_sample_word_i,
    input  logic              [               1:0] rd_en_i,
    input  logic              [CAPTURE_ADDR_W-1:0] rd_addr_i             [2],
    output hoh_capture_word_t                      rd_data_o             [2],
    output logic              [               1:0] rd_valid_o
);

  localparam int unsigned LANES = 2;
  localparam int unsigned BANK_W = $clog2(CAPTURE_BANKS);
  localparam int unsigned BANK_DEPTH = CAPTURE_DEPTH / CAPTURE_BANKS;
  localparam int unsigned ROW_W = CAPTURE_ADDR_W - BANK_W;
  localparam int unsigned WORD_W = $bits(hoh_capture_word_t);

  logic                                   buffer_valid_q;
  logic              [CAPTURE_ADDR_W-1:0] buffer_addr_q;
  hoh_capture_word_t                      buffer_word_q;

  logic              [  CAPTURE_ADDR_W:0] filled_q;
  logic              [CAPTURE_ADDR_W-1:0] newest_q;
  logic              [         LANES-1:0] lane_written;

  logic              [         LANES-1:0] lane_valid_q1;
  logic              [         LANES-1:0] lane_written_q1;
  logic              [         LANES-1:0] lane_bypass_q1;
  logic              [        BANK_W-1:0] lane_bank_q1    [        LANES];
  hoh_capture_word_t                      lane_word_q1    [        LANES];
  logic              [         LANES-1:0] lane_valid_q2;
  hoh_capture_word_t                      lane_word_q2    [        LANES];

  logic              [        BANK_W-1:0] lane_bank       [        LANES];
  logic              [         ROW_W-1:0] lane_row        [        LANES];
  logic              [         LANES-1:0] lane_hit_new;
  logic              [         LANES-1:0] lane_hit_buffer;
  logic              [ CAPTURE_BANKS-1:0] bank_read;
  logic              [ CAPTURE_BANKS-1:0] bank_write;
  logic              [         ROW_W-1:0] bank_row        [CAPTURE_BANKS];
  logic              [        WORD_W-1:0] bank_rdata      [CAPTURE_BANKS];
  logic              [        BANK_W-1:0] buffer_bank;
  logic                                   write_go;

  // lane decode
  for (genvar l = 0; l < LANES; l++) begin : g_lane_decode
    assign lane_bank[l] = rd_addr_i[l][BANK_W-1:0];
    assign lane_row[l] = rd_addr_i[l][CAPTURE_ADDR_W-1:BANK_W];
    assign lane_hit_new[l] = ingress_sample_valid_i && (ingress_sample_index_i == rd_addr_i[l]);
    assign lane_hit_buffer[l] = buffer_valid_q && (buffer_addr_q == rd_addr_i[l]);
    assign lane_written[l] = lane_hit_new[l] || filled_q[CAPTURE_ADDR_W] ||
        {1'b0, newest_q - rd_addr_i[l]} < filled_q;
  end

  // Words written since the stream last started. A word read before it is written in this run
  // leaves as an invalid zero sample, because the RAM holds either no defined value or a sample
  // of the run before.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled_q <= '0;
      newest_q <= '0;
    end else if (stop_i) begin
      filled_q <= '0;
    end else if (ingress_sample_valid_i) begin
      newest_q <= ingress_sample_index_i;
      if (!filled_q[CAPTURE_ADDR_W]) filled_q <= filled_q + 1'b1;
    end
  end

  // bank requests, lane 0 first if both lanes name one bank
  always_comb begin
    for (int b = 0; b < CAPTURE_BANKS; b++) begin
      bank_read[b] = 1'b0;
      bank_row[b]  = buffer_addr_q[CAPTURE_ADDR_W-1:BANK_W];
      for (int l = LANES - 1; l >= 0; l--) begin
        if (rd_en_i[l] && lane_bank[l] == BANK_W'(b)) begin
          bank_read[b] = 1'b1;
          bank_row[b]  = lane_row[l];
        end
      end
    end
  end

  // write buffer, drained on a cycle when its bank is not read
  assign buffer_bank = buffer_addr_q[BANK_W-1:0];
  assign write_go = buffer_valid_q && !bank_read[buffer_bank];

  always_comb begin
    for (int b = 0; b < CAPTURE_BANKS; b++) begin
      bank_write[b] = write_go && (buffer_bank == BANK_W'(b));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_valid_q <= 1'b0;
    end else if (ingress_sample_valid_i) begin
      buffer_valid_q <= 1'b1;
    end else if (write_go) begin
      buffer_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ingress_sample_valid_i) begin
      buffer_addr_q <= ingress_sample_index_i;
      buffer_word_q <= ingress_sample_word_i;
    end
  end

  // banks
  for (genvar b = 0; b < CAPTURE_BANKS; b++) begin : g_bank
    hoh_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk    (clk),
        .en_i   (bank_read[b] || bank_write[b]),
        .we_i   (!bank_read[b]),
        .addr_i (bank_row[b]),
        .wdata_i(buffer_word_q),
        .rdata_o(bank_rdata[b])
    );
  end

  // read pipeline
  // a read of the word still in the buffer, or arriving this cycle, takes it from there,
  // so a sample can be read from the cycle it is published
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_q1 <= '0;
      lane_valid_q2 <= '0;
    end else begin
      lane_valid_q1 <= rd_en_i;
      lane_valid_q2 <= lane_valid_q1;
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    always_ff @(posedge clk) begin
      if (rd_en_i[l]) begin
        lane_bank_q1[l] <= lane_bank[l];
        lane_written_q1[l] <= lane_written[l];
        lane_bypass_q1[l] <= lane_hit_new[l] || lane_hit_buffer[l];
        lane_word_q1[l] <= lane_hit_new[l] ? ingress_sample_word_i : buffer_word_q;
      end
    end

    always_ff @(posedge clk) begin
      if (lane_valid_q1[l]) begin
        if (!lane_written_q1[l]) lane_word_q2[l] <= '{invalid: 1'b1, value: '0};
        else if (lane_bypass_q1[l]) lane_word_q2[l] <= lane_word_q1[l];
        else lane_word_q2[l] <= bank_rdata[lane_bank_q1[l]];
      end
    end

    assign rd_data_o[l] = lane_word_q2[l];
  end

  assign rd_valid_o = lane_valid_q2;

endmodule
