module hoh_fft_in_mux
  import hoh_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = 3
) (
    input logic clk,
    input logic rst_n,

    input logic        [NUM_SOURCES-1:0] in_valid_i,
    input hoh_fft_in_t [NUM_SOURCES-1:0] in_beat_i,

    output logic        out_valid_o,
    output hoh_fft_in_t out_beat_o
);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_o <= 1'b0;
      out_beat_o  <= '0;
    end else begin
      hoh_fft_in_t merged;
      merged = '0;
      for (int source = 0; source < NUM_SOURCES; source++) begin
        if (in_valid_i[source]) merged = merged | in_beat_i[source];
      end
      out_valid_o <= in_valid_i != '0;
      out_beat_o  <= merged;
    end
  end

endmodule
