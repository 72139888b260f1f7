module hoh_chan_angle
  import hoh_chan_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    start_i,
    input  logic signed [ACC_W-1:0] re_i,
    input  logic signed [ACC_W-1:0] im_i,
    output logic                    valid_o,
    output logic signed [     15:0] angle_o
);

  logic signed [23:0] angle_x;
  logic signed [23:0] angle_y;
  // the vectoring cordic's magnitude and tag are not needed
  // verilator lint_off UNUSEDSIGNAL
  logic [49:0] unused_out;
  logic unused_tag;
  // verilator lint_on UNUSEDSIGNAL

  // both parts shifted alike into the cordic's 24 bits, by the leading one of the larger
  // magnitude, which is the leading one of the two ORed
  always_comb begin
    logic [ACC_W-1:0] magnitude_re;
    logic [ACC_W-1:0] magnitude_im;
    logic [ACC_W-1:0] either;
    logic [3:0] shift;
    magnitude_re = re_i[ACC_W-1] ? -re_i : re_i;
    magnitude_im = im_i[ACC_W-1] ? -im_i : im_i;
    either = magnitude_re | magnitude_im;
    shift = '0;
    for (int bit_index = 22; bit_index < ACC_W; bit_index++) begin
      if (either[bit_index]) shift = 4'(bit_index - 21);
    end
    angle_x = 24'(re_i >>> shift);
    angle_y = 24'(im_i >>> shift);
  end

  // micro-rotations over two stages, because a 33-bit add missed the clock in the whole design
  hoh_cordic #(
      .IN_W   (24),
      .ANGLE_W(16),
      .TAG_W  (1),
      .SPLIT  (1'b1)
  ) u_cordic (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (start_i),
      .in_vector_i(1'b1),
      .in_x_i     (angle_x),
      .in_y_i     (angle_y),
      .in_angle_i ('0),
      .in_tag_i   ('0),
      .out_valid_o(valid_o),
      .out_x_o    (unused_out[24:0]),
      .out_y_o    (unused_out[49:25]),
      .out_angle_o(angle_o),
      .out_tag_o  (unused_tag)
  );

endmodule
