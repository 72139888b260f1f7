module hoh_cordic_chk #(
    parameter int unsigned IN_W    = 24,
    parameter int unsigned ANGLE_W = 16,
    parameter int unsigned TAG_W   = 1,
    parameter int unsigned LATENCY = 1
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      in_valid_i,
    input logic                      in_vector_i,
    input logic signed [   IN_W-1:0] in_x_i,
    input logic signed [   IN_W-1:0] in_y_i,
    input logic signed [ANGLE_W-1:0] in_angle_i,
    input logic        [  TAG_W-1:0] in_tag_i,
    input logic                      out_valid_o,
    input logic signed [     IN_W:0] out_x_o,
    input logic signed [     IN_W:0] out_y_o,
    input logic signed [ANGLE_W-1:0] out_angle_o,
    input logic        [  TAG_W-1:0] out_tag_o
);

  // valid pipeline
  a_valid_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(in_valid_i));

  a_input_known :
  assert property (@(posedge clk) rst_n && in_valid_i |-> !$isunknown(
      {in_vector_i, in_x_i, in_y_i, in_angle_i, in_tag_i}
  ));

  // expected valid and tag, delayed here because a $past this deep is slow in simulation
  logic             expect_valid_q[LATENCY];
  logic [TAG_W-1:0] expect_tag_q  [LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < LATENCY; s++) begin
        expect_valid_q[s] <= 1'b0;
        expect_tag_q[s]   <= '0;
      end
    end else begin
      expect_valid_q[0] <= in_valid_i;
      expect_tag_q[0]   <= in_tag_i;
      for (int s = 1; s < LATENCY; s++) begin
        expect_valid_q[s] <= expect_valid_q[s-1];
        expect_tag_q[s]   <= expect_tag_q[s-1];
      end
    end
  end

  a_valid_follows :
  assert property (@(posedge clk) rst_n |-> out_valid_o == expect_valid_q[LATENCY-1]);

  a_tag_follows :
  assert property (@(posedge clk) rst_n && out_valid_o |-> out_tag_o == expect_tag_q[LATENCY-1]);

  a_output_known :
  assert property (@(posedge clk) rst_n && out_valid_o |-> !$isunknown(
      {out_x_o, out_y_o, out_angle_o, out_tag_o}
  ));

endmodule

bind hoh_cordic hoh_cordic_chk #(
    .IN_W   (IN_W),
    .ANGLE_W(ANGLE_W),
    .TAG_W  (TAG_W),
    .LATENCY(LATENCY)
) u_hoh_cordic_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (in_valid_i),
    .in_vector_i(in_vector_i),
    .in_x_i     (in_x_i),
    .in_y_i     (in_y_i),
    .in_angle_i (in_angle_i),
    .in_tag_i   (in_tag_i),
    .out_valid_o(out_valid_o),
    .out_x_o    (out_x_o),
    .out_y_o    (out_y_o),
    .out_angle_o(out_angle_o),
    .out_tag_o  (out_tag_o)
);
