// verilator lint_off UNUSEDSIGNAL
module hoh_chan_noise_chk
  import hoh_pkg::*;
  import hoh_chan_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    clear_i,
    input logic [        2:0]      closing,
    input logic [        1:0]      wrapped,
    input logic [        1:0][1:0] count,
    input logic [PILOT_W+1:0]      triples,
    input logic [PILOT_W-1:0]      pilots
);

  // every port with pilots wrapped from the band top to its bottom once
  a_wrapped :
  assert property (@(posedge clk) rst_n && closing == 3'd4 |->
      (count[0] != 2'd2 || wrapped[0]) && (count[1] != 2'd2 || wrapped[1]))
  else $error("a port's pilots never wrapped to the lowest subcarrier");

  // a job gives exactly 2 N_RB - 2 triples per port, none across the band edge
  a_triples :
  assert property (@(posedge clk) rst_n && closing == 3'd4 && wrapped == 2'b11 && !clear_i |=>
      !rst_n || triples == (PILOT_W + 2)'(2 * (32'(pilots) - 2)))
  else $error("%0d noise triples in a job of %0d pilots per port", triples, pilots);

endmodule

bind hoh_chan_noise hoh_chan_noise_chk u_hoh_chan_noise_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .clear_i(clear_i),
    .closing(closing_q),
    .wrapped(wrapped_q),
    .count  (count_q),
    .triples(triples_q),
    .pilots (pilots_i)
);
