module hoh_fifo_chk #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       clear_i,
    input logic                       in_valid_i,
    input logic                       in_ready_o,
    input logic [          WIDTH-1:0] in_data_i,
    input logic                       out_valid_o,
    input logic                       out_ready_i,
    input logic [          WIDTH-1:0] out_data_o,
    input logic [$clog2(DEPTH+1)-1:0] level_o
);

  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);

  logic        push;
  logic        pop;
  logic [31:0] push_count_q;
  logic [31:0] pop_count_q;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  // sequence numbers for the order check
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_count_q <= '0;
      pop_count_q  <= '0;
    end else if (clear_i) begin
      push_count_q <= '0;
      pop_count_q  <= '0;
    end else begin
      if (push) begin
        push_count_q <= push_count_q + 1'b1;
      end
      if (pop) begin
        pop_count_q <= pop_count_q + 1'b1;
      end
    end
  end

  // level
  a_level_in_range :
  assert property (@(posedge clk) rst_n |-> 32'(level_o) <= DEPTH);

  a_level_tracks :
  assert property (@(posedge clk) rst_n && !clear_i |=> !rst_n || level_o == $past(
      level_o
  ) + LEVEL_W'($past(
      push
  )) - LEVEL_W'($past(
      pop
  )));

  a_clear_empties :
  assert property (@(posedge clk) rst_n && clear_i |=> !rst_n || level_o == '0);

  // no write when full, no read when empty
  a_full_not_ready :
  assert property (@(posedge clk) rst_n && 32'(level_o) == DEPTH |-> !in_ready_o);

  a_empty_not_valid :
  assert property (@(posedge clk) rst_n && level_o == '0 |-> !out_valid_o);

  a_reset_not_ready :
  assert property (@(posedge clk) !rst_n |-> !in_ready_o && !out_valid_o);

  // output held while stalled
  // The stalled word is kept in a register and compared outside the assertion, which sees one
  // bit. An assertion that reads the whole output word costs the simulator about a tenth of a
  // top-level run, because the word is wide and unknown while the FIFO is empty.
  logic             stall_q;
  logic [WIDTH-1:0] stall_data_q;
  logic             stall_changed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q      <= 1'b0;
      stall_data_q <= '0;
    end else begin
      stall_q <= out_valid_o && !out_ready_i && !clear_i;
      if (out_valid_o && !out_ready_i) begin
        stall_data_q <= out_data_o;
      end
    end
  end

  assign stall_changed = stall_q && !(out_valid_o && out_data_o == stall_data_q);

  a_output_held :
  assert property (@(posedge clk) rst_n && !clear_i |-> !stall_changed);

  // data order
  // One word at a time is followed from push to pop, so the check needs no copy of the storage.
  logic             track_valid_q;
  logic [     31:0] track_number_q;
  logic [WIDTH-1:0] track_data_q;
  logic             track_hit;

  assign track_hit = track_valid_q && pop && pop_count_q == track_number_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_valid_q  <= 1'b0;
      track_number_q <= '0;
      track_data_q   <= '0;
    end else if (clear_i) begin
      track_valid_q <= 1'b0;
    end else if (push && (!track_valid_q || track_hit)) begin
      track_valid_q  <= 1'b1;
      track_number_q <= push_count_q;
      track_data_q   <= in_data_i;
    end else if (track_hit) begin
      track_valid_q <= 1'b0;
    end
  end

  a_order :
  assert property (@(posedge clk) rst_n && !clear_i && track_hit |-> out_data_o == track_data_q);

  c_tracked_pop :
  cover property (@(posedge clk) rst_n && track_hit);

  c_full :
  cover property (@(posedge clk) rst_n && 32'(level_o) == DEPTH);

  c_push_pop_full :
  cover property (@(posedge clk) rst_n && 32'(level_o) == DEPTH && pop ##1 rst_n && push);

endmodule

bind hoh_fifo hoh_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_hoh_fifo_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear_i    (clear_i),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready_o),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data_o),
    .level_o    (level_o)
);
