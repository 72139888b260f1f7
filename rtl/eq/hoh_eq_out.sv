module hoh_eq_out
  import hoh_pkg::*;
  import hoh_eq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic soft_reset_i,

    input hoh_bw_e bw_i,

    input logic           result_valid_i,
    input hoh_eq_result_t result_i,

    output logic               m_axis_eq_tvalid,
    input  logic               m_axis_eq_tready,
    output logic [TDATA_W-1:0] m_axis_eq_tdata,
    output logic [        1:0] m_axis_eq_tuser,
    output logic               m_axis_eq_tlast,

    output logic drop_o
);

  localparam int unsigned WORD_W = TDATA_W + 2;

  typedef struct packed {
    logic               last;
    logic               invalid;
    logic [TDATA_W-1:0] data;
  } word_t;

  function automatic logic [TDATA_W-1:0] pack(hoh_eq_result_t result);
    logic [TDATA_W-1:0] data;
    data = '0;
    data[15:0] = result.x[0].re;
    data[31:16] = result.x[0].im;
    data[47:32] = result.x[1].re;
    data[63:48] = result.x[1].im;
    data[79:64] = result.sinr0;
    data[95:80] = result.sinr1;
    data[107:96] = result.meta.k;
    data[111:108] = result.meta.symbol;
    data[116:112] = result.meta.slot;
    data[117] = result.meta.mrc;
    return data;
  endfunction

  // whole-symbol admission
  logic fifo_in_valid;
  // room is checked for the whole symbol at its first element, and the checker asserts it
  // verilator lint_off UNUSEDSIGNAL
  logic fifo_in_ready;
  // verilator lint_on UNUSEDSIGNAL
  word_t fifo_in;
  logic fifo_out_valid;
  logic fifo_out_ready;
  word_t fifo_out;
  logic [FIFO_LEVEL_W-1:0] fifo_level;
  logic admit_q;
  logic skip_q;
  logic symbol_start;
  logic room;

  assign symbol_start = result_valid_i && result_i.meta.count == '0;
  assign room = FIFO_LEVEL_W'(FIFO_DEPTH) - fifo_level >= bw_elements(bw_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_q <= 1'b0;
      skip_q <= 1'b0;
      drop_o <= 1'b0;
    end else begin
      drop_o <= 1'b0;
      if (soft_reset_i) begin
        skip_q <= 1'b1;
        admit_q <= 1'b0;
      end else if (symbol_start) begin
        skip_q <= 1'b0;
        admit_q <= room;
        drop_o <= !room;
      end
    end
  end

  assign fifo_in_valid = result_valid_i && !soft_reset_i &&
      (symbol_start ? room : admit_q && !skip_q);
  assign fifo_in.last = result_i.meta.last;
  assign fifo_in.invalid = result_i.meta.invalid;
  assign fifo_in.data = pack(result_i);

  hoh_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_i    (soft_reset_i),
      .in_valid_i (fifo_in_valid),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (fifo_in),
      .out_valid_o(fifo_out_valid),
      .out_ready_i(fifo_out_ready),
      .out_data_o (fifo_out),
      .level_o    (fifo_level)
  );

  // output register, and the beat that ends a symbol cut by a soft reset
  logic load;
  logic mid_symbol_q;
  logic end_beat_q;
  logic [SLOT_W+SYMBOL_W-1:0] position_q;

  assign load = !m_axis_eq_tvalid || m_axis_eq_tready;
  assign fifo_out_ready = load && !soft_reset_i && !end_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_eq_tvalid <= 1'b0;
      m_axis_eq_tdata <= '0;
      m_axis_eq_tuser <= '0;
      m_axis_eq_tlast <= 1'b0;
      mid_symbol_q <= 1'b0;
      end_beat_q <= 1'b0;
      position_q <= '0;
    end else begin
      if (soft_reset_i && mid_symbol_q) end_beat_q <= 1'b1;
      if (load) begin
        if (end_beat_q) begin
          m_axis_eq_tvalid <= 1'b1;
          m_axis_eq_tdata <= '0;
          m_axis_eq_tdata[116:108] <= {position_q[SYMBOL_W+:SLOT_W], position_q[SYMBOL_W-1:0]};
          m_axis_eq_tuser <= 2'b01;
          m_axis_eq_tlast <= 1'b1;
          end_beat_q <= 1'b0;
          mid_symbol_q <= 1'b0;
        end else if (fifo_out_valid && fifo_out_ready) begin
          m_axis_eq_tvalid <= 1'b1;
          m_axis_eq_tdata <= fifo_out.data;
          m_axis_eq_tuser <= {fifo_out.invalid, 1'b0};
          m_axis_eq_tlast <= fifo_out.last;
          mid_symbol_q <= !fifo_out.last;
          position_q <= {fifo_out.data[116:112], fifo_out.data[111:108]};
        end else begin
          m_axis_eq_tvalid <= 1'b0;
        end
      end
    end
  end

endmodule
