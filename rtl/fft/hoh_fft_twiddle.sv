module hoh_fft_twiddle
  import hoh_fft_twiddle_pkg::*;
#(
    parameter bit THIRDS = 1'b0
) (
    input  logic                clk,
    input  logic         [10:0] in_exponent_i,
    input  logic                in_inverse_i,
    output fft_twiddle_t        out_twiddle_o
);

  // exponent in units of 1/2048 turn, or 1/1536 turn with THIRDS
  localparam logic [10:0] QUARTER = THIRDS ? 11'd384 : 11'd512;

  // quadrant split
  logic [1:0] quadrant;
  logic [8:0] index;
  logic [1:0] quadrant_q;
  logic [8:0] index_q;
  logic       inverse_q;

  always_comb begin
    if (in_exponent_i >= 3 * QUARTER) begin
      quadrant = 2'd3;
      index    = 9'(in_exponent_i - 3 * QUARTER);
    end else if (in_exponent_i >= 2 * QUARTER) begin
      quadrant = 2'd2;
      index    = 9'(in_exponent_i - 2 * QUARTER);
    end else if (in_exponent_i >= QUARTER) begin
      quadrant = 2'd1;
      index    = 9'(in_exponent_i - QUARTER);
    end else begin
      quadrant = 2'd0;
      index    = 9'(in_exponent_i);
    end
  end

  always_ff @(posedge clk) begin
    quadrant_q <= quadrant;
    index_q    <= index;
    inverse_q  <= in_inverse_i;
  end

  // table
  fft_twiddle_t       base_q;
  logic         [1:0] quadrant_table_q;
  logic               inverse_table_q;

  always_ff @(posedge clk) begin
    base_q           <= THIRDS ? twiddle_1536(index_q) : twiddle_2048(index_q);
    quadrant_table_q <= quadrant_q;
    inverse_table_q  <= inverse_q;
  end

  // rotation by the quadrant, conjugate for the inverse
  fft_twiddle_t rotated;
  fft_twiddle_t out_twiddle_q;

  always_comb begin
    case (quadrant_table_q)
      2'd0: rotated = '{cos: base_q.cos, sin: -base_q.sin};
      2'd1: rotated = '{cos: -base_q.sin, sin: -base_q.cos};
      2'd2: rotated = '{cos: -base_q.cos, sin: base_q.sin};
      default: rotated = '{cos: base_q.sin, sin: base_q.cos};
    endcase
    if (inverse_table_q) begin
      rotated.sin = -rotated.sin;
    end
  end

  always_ff @(posedge clk) begin
    out_twiddle_q <= rotated;
  end

  assign out_twiddle_o = out_twiddle_q;

endmodule
