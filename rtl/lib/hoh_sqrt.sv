module hoh_sqrt #(
    parameter int unsigned IN_W = 32
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              start_i,
    input  logic [  IN_W-1:0] radicand_i,
    output logic              busy_o,
    output logic              done_o,
    output logic [IN_W/2-1:0] root_o
);

  localparam int unsigned ROOT_W = IN_W / 2;
  localparam int unsigned REM_W = ROOT_W + 3;
  localparam int unsigned KEEP_W = ROOT_W + 1;
  localparam int unsigned STEPS = ROOT_W;
  localparam int unsigned COUNT_W = $clog2(STEPS + 1);
  // cycles from the start cycle to the done cycle
  // verilator lint_off UNUSEDPARAM
  localparam int unsigned LATENCY = STEPS + 1;
  // verilator lint_on UNUSEDPARAM

  if (IN_W % 2 != 0 || IN_W < 4) begin : g_bad_width
    $error("hoh_sqrt: IN_W must be even");
  end

  logic               busy_q;
  logic               done_q;
  logic [COUNT_W-1:0] count_q;
  logic [   IN_W-1:0] radicand_q;
  logic [ KEEP_W-1:0] remainder_q;
  logic [ ROOT_W-1:0] partial_q;
  logic [ ROOT_W-1:0] root_q;

  // the remainder never exceeds twice the root, so its top bits are known zero
  // verilator lint_off UNUSEDSIGNAL
  logic [  REM_W-1:0] shifted;
  logic [  REM_W-1:0] trial;
  logic [  REM_W-1:0] difference;
  // verilator lint_on UNUSEDSIGNAL
  logic               root_bit;
  logic [ ROOT_W-1:0] partial_next;
  logic               last_step;

  // digit step, two radicand bits per root bit
  assign shifted = {remainder_q, radicand_q[IN_W-1-:2]};
  assign trial = REM_W'({partial_q, 2'b01});
  assign difference = shifted - trial;
  assign root_bit = !difference[REM_W-1];
  assign partial_next = {partial_q[ROOT_W-2:0], root_bit};
  assign last_step = count_q == COUNT_W'(1);

  // control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
      count_q <= '0;
    end else begin
      done_q <= busy_q && last_step;
      if (!busy_q && start_i) begin
        busy_q  <= 1'b1;
        count_q <= COUNT_W'(STEPS);
      end else if (busy_q) begin
        busy_q  <= !last_step;
        count_q <= count_q - 1'b1;
      end
    end
  end

  // datapath
  always_ff @(posedge clk) begin
    if (!busy_q && start_i) begin
      radicand_q  <= radicand_i;
      remainder_q <= '0;
      partial_q   <= '0;
    end else if (busy_q) begin
      radicand_q  <= radicand_q << 2;
      remainder_q <= root_bit ? difference[KEEP_W-1:0] : shifted[KEEP_W-1:0];
      partial_q   <= partial_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_q <= '0;
    end else if (busy_q && last_step) begin
      root_q <= partial_next;
    end
  end

  assign busy_o = busy_q;
  assign done_o = done_q;
  assign root_o = root_q;

endmodule
