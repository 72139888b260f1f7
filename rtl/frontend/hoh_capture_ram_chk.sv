module hoh_capture_ram_chk
  import hoh_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      ingress_sample_valid_i,
    input logic [               1:0] rd_en_i,
    input logic [CAPTURE_ADDR_W-1:0] rd_addr_i             [2],
    input logic [               1:0] rd_valid_o,
    input logic                      buffer_valid_q,
    input logic                      write_go
);

  // the buffered write lands before the next tick brings another
  a_write_in_period :
  assert property (@(posedge clk) rst_n && ingress_sample_valid_i && buffer_valid_q |-> write_go)
  else $error("capture write still waiting when the next sample arrived");

  a_lane_banks :
  assert property (@(posedge clk) rst_n && &rd_en_i |-> rd_addr_i[0][1:0] != rd_addr_i[1][1:0]);

  a_read_known :
  assert property (@(posedge clk) rst_n && rd_en_i[0] |-> !$isunknown(rd_addr_i[0]));

  a_read_known_1 :
  assert property (@(posedge clk) rst_n && rd_en_i[1] |-> !$isunknown(rd_addr_i[1]));

  // the latency check starts two cycles after reset
  logic [1:0] live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else begin
      live_q <= {live_q[0], 1'b1};
    end
  end

  a_read_latency :
  assert property (@(posedge clk) rst_n && live_q[1] |-> rd_valid_o == $past(rd_en_i, 2));

endmodule

bind hoh_capture_ram hoh_capture_ram_chk u_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ingress_sample_valid_i(ingress_sample_valid_i),
    .rd_en_i               (rd_en_i),
    .rd_addr_i             (rd_addr_i),
    .rd_valid_o            (rd_valid_o),
    .buffer_valid_q        (buffer_valid_q),
    .write_go              (write_go)
);
