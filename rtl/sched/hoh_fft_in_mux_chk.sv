// a checker reads only the parts of the bound module's buses that its properties need
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module hoh_fft_in_mux_chk
  import hoh_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = 3
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [NUM_SOURCES-1:0] in_valid_i
);

  // the scheduler keeps executor beats apart, so the or never merges two beats
  one_source_a :
  assert property (@(posedge clk) rst_n |-> $onehot0(in_valid_i));

endmodule

bind hoh_fft_in_mux hoh_fft_in_mux_chk #(.NUM_SOURCES(NUM_SOURCES)) u_chk (.*);
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
