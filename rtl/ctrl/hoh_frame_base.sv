module hoh_frame_base
  import hoh_pkg::*;
  import hoh_ctrl_pkg::*;
#(
    parameter int unsigned TAG_W = 4
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               start_i,
    input  logic [  TAG_W-1:0] tag_i,
    input  logic [INDEX_W-1:0] index_i,
    input  logic [INDEX_W-1:0] frame_start_i,
    input  logic [FRAME_W-1:0] frame_i,
    output logic               busy_o,
    output logic               done_o,
    output logic [  TAG_W-1:0] tag_o,
    output logic [INDEX_W-1:0] base_o
);

  localparam int unsigned HALF_W = INDEX_W / 2;
  localparam int unsigned WIDE_W = 52;
  localparam int unsigned WIDE_HALF_W = WIDE_W / 2;
  localparam int unsigned STEP_W = 6;
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(32);
  localparam int unsigned WRAP_LSB = int'(LAST_STEP);

  typedef enum logic [2:0] {
    NORM_IDLE,
    NORM_DIFF_LO,
    NORM_DIFF_HI,
    NORM_DIFF_WRAP,
    NORM_STEP_LO,
    NORM_STEP_HI,
    NORM_BASE_LO,
    NORM_BASE_HI
  } norm_state_e;

  norm_state_e state_q;
  logic [TAG_W-1:0] tag_q;
  logic [INDEX_W-1:0] index_q;
  logic [INDEX_W-1:0] frame_start_q;
  logic [HALF_W:0] lo_q;
  logic [WIDE_W-1:0] rem_q;
  logic [WIDE_W-1:0] step_q;
  logic [WIDE_HALF_W:0] step_lo_q;
  logic [STEP_W-1:0] count_q;
  logic [FRAME_W-1:0] frame_q;

  // base = index - ((index - frame_start) mod frame), one restoring step every two cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= NORM_IDLE;
      tag_q <= '0;
      index_q <= '0;
      frame_start_q <= '0;
      lo_q <= '0;
      rem_q <= '0;
      step_q <= '0;
      step_lo_q <= '0;
      count_q <= '0;
      frame_q <= '0;
    end else begin
      case (state_q)
        NORM_IDLE: begin
          if (start_i) begin
            tag_q <= tag_i;
            index_q <= index_i;
            frame_start_q <= frame_start_i;
            frame_q <= frame_i;
            state_q <= NORM_DIFF_LO;
          end
        end
        NORM_DIFF_LO: begin
          lo_q <= {1'b0, index_q[HALF_W-1:0]} - {1'b0, frame_start_q[HALF_W-1:0]};
          step_q <= WIDE_W'(frame_q) << LAST_STEP;
          state_q <= NORM_DIFF_HI;
        end
        NORM_DIFF_HI: begin
          logic [HALF_W-1:0] high;
          high = index_q[INDEX_W-1:HALF_W] - frame_start_q[INDEX_W-1:HALF_W] -
              HALF_W'(lo_q[HALF_W]);
          rem_q <= {{(WIDE_W - INDEX_W) {high[HALF_W-1]}}, high, lo_q[HALF_W-1:0]};
          state_q <= NORM_DIFF_WRAP;
        end
        NORM_DIFF_WRAP: begin
          // A negative distance gets the frame multiple 2^32 F added, which leaves the remainder.
          // The low 32 bits of the step are zero, so only the upper bits take part in the add.
          if (rem_q[WIDE_W-1]) begin
            rem_q[WIDE_W-1:WRAP_LSB] <= rem_q[WIDE_W-1:WRAP_LSB] + step_q[WIDE_W-1:WRAP_LSB];
          end
          count_q <= '0;
          state_q <= NORM_STEP_LO;
        end
        NORM_STEP_LO: begin
          step_lo_q <= {1'b0, rem_q[WIDE_HALF_W-1:0]} - {1'b0, step_q[WIDE_HALF_W-1:0]};
          state_q   <= NORM_STEP_HI;
        end
        NORM_STEP_HI: begin
          logic [WIDE_HALF_W:0] high;
          high = {1'b0, rem_q[WIDE_W-1:WIDE_HALF_W]} - {1'b0, step_q[WIDE_W-1:WIDE_HALF_W]} -
              (WIDE_HALF_W + 1)'(step_lo_q[WIDE_HALF_W]);
          if (!high[WIDE_HALF_W]) rem_q <= {high[WIDE_HALF_W-1:0], step_lo_q[WIDE_HALF_W-1:0]};
          step_q  <= step_q >> 1;
          count_q <= count_q + 1'b1;
          state_q <= (count_q == LAST_STEP) ? NORM_BASE_LO : NORM_STEP_LO;
        end
        NORM_BASE_LO: begin
          lo_q <= {1'b0, index_q[HALF_W-1:0]} - {1'b0, rem_q[HALF_W-1:0]};
          state_q <= NORM_BASE_HI;
        end
        NORM_BASE_HI: begin
          state_q <= NORM_IDLE;
        end
        default: state_q <= NORM_IDLE;
      endcase
    end
  end

  assign busy_o = state_q != NORM_IDLE;
  assign done_o = state_q == NORM_BASE_HI;
  assign tag_o  = tag_q;
  assign base_o = {index_q[INDEX_W-1:HALF_W] - HALF_W'(lo_q[HALF_W]), lo_q[HALF_W-1:0]};

endmodule
