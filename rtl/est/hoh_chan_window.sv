module hoh_chan_window
  import hoh_pkg::*;
  import hoh_chan_pkg::*;
  import hoh_chan_tables_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic signed [15:0] noise_db_i,
    input hoh_bw_e            bw_i,
    input hoh_xexp_t          pdp_exponent_i,

    output logic [PDP_WORD_W-1:0] window_noise_o
);

  localparam int unsigned LOG_W = 32;
  localparam int unsigned LOG_FRAC_W = 20;
  // log2(10) / 2,560 in 2^-20, from 1/256 dB to a power of two
  localparam logic signed [11:0] LOG_PER_DB = 12'sd1361;
  localparam logic signed [15:0] DB_ZERO = -16'sd32768;
  // half a step of the 2^f table, so the table index is rounded
  localparam logic signed [LOG_W-1:0] LOG_ROUND = 1 <<< (LOG_FRAC_W - 7);

  // y = k (noise + W) - e_pdp, four cycles from a steady input
  logic signed [     27:0] product_q;
  logic signed [LOG_W-1:0] base_q;
  // the fraction below the 2^f table's step is not used
  // verilator lint_off UNUSEDSIGNAL
  logic signed [LOG_W-1:0] log_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                    zero_q;
  logic                    zero_log_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_q <= '0;
      base_q <= '0;
      log_q <= '0;
      zero_q <= 1'b1;
      zero_log_q <= 1'b1;
      window_noise_o <= '0;
    end else begin
      logic signed [LOG_W-LOG_FRAC_W-1:0] whole;
      logic signed [LOG_W-LOG_FRAC_W-1:0] shift;
      logic [15:0] mantissa;
      product_q <= 28'(noise_db_i * LOG_PER_DB);
      base_q <= chan_window_log(bw_i) - (LOG_W'(pdp_exponent_i) <<< LOG_FRAC_W) + LOG_ROUND;
      zero_q <= noise_db_i == DB_ZERO;
      log_q <= LOG_W'(product_q) + base_q;
      zero_log_q <= zero_q;

      whole = log_q[LOG_W-1:LOG_FRAC_W];
      mantissa = chan_exp2(log_q[LOG_FRAC_W-1-:6]);
      shift = whole - (LOG_W - LOG_FRAC_W)'(15);
      if (zero_log_q) window_noise_o <= '0;
      else if (shift >= 17) window_noise_o <= '1;
      else if (shift >= 0) window_noise_o <= PDP_WORD_W'(mantissa) << shift;
      else if (shift <= -17) window_noise_o <= '0;
      else window_noise_o <= PDP_WORD_W'(mantissa) >> (-shift);
    end
  end

endmodule
