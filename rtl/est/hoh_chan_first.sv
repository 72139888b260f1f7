module hoh_chan_first
  import hoh_chan_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic idle_i,
    input logic clear_i,

    input  logic                                          peak_valid_i,
    input  logic        [BANK_ADDR_W-1:0]                 address_i,
    input  logic        [            1:0][PDP_WORD_W-1:0] data_i,
    input  logic        [        TAP_W:0]                 points_i,
    output logic        [ PDP_WORD_W-1:0]                 peak_o,
    output logic signed [        TAP_W:0]                 strongest_o,

    input logic                  search_valid_i,
    input logic [PDP_WORD_W-1:0] path_limit_i,
    input logic [PDP_WORD_W-1:0] spread_limit_i,
    input logic [           4:0] weight_shift_i,

    output logic                         found_o,
    output logic signed [       TAP_W:0] first_tap_o,
    output logic        [PDP_WORD_W-1:0] left_o,
    output logic        [PDP_WORD_W-1:0] centre_o,
    output logic        [PDP_WORD_W-1:0] right_o,

    output logic        [1:0]              m1_valid_o,
    output logic        [1:0][       19:0] m1_weight_o,
    output logic signed [1:0][    TAP_W:0] m1_tap_o,
    output logic        [1:0][2*TAP_W+1:0] m1_square_o
);

  // signed tap of an address lane in window order
  function automatic logic signed [TAP_W:0] signed_tap(logic [TAP_W-1:0] tap,
                                                       logic [TAP_W:0] points);
    logic [TAP_W:0] wide;
    wide = {1'b0, tap};
    if (wide >= (points >> 1)) return $signed(wide - points);
    return $signed(wide);
  endfunction

  // peak of the window
  logic        [PDP_WORD_W-1:0] peak_q;
  logic signed [       TAP_W:0] strongest_q;
  logic                         peak_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_q <= '0;
      strongest_q <= '0;
      peak_seen_q <= 1'b0;
    end else if (idle_i) begin
      peak_q <= '0;
      strongest_q <= '0;
      peak_seen_q <= 1'b0;
    end else if (peak_valid_i) begin
      // the three compares run side by side, and the second lane picks the one against the
      // first lane's choice, so the compares are not chained through that choice
      logic take_first;
      logic take_second;
      take_first  = !peak_seen_q || data_i[0] > peak_q;
      take_second = take_first ? data_i[1] > data_i[0] : data_i[1] > peak_q;
      if (take_second) begin
        peak_q <= data_i[1];
        strongest_q <= signed_tap({address_i, 1'b1}, points_i);
      end else if (take_first) begin
        peak_q <= data_i[0];
        strongest_q <= signed_tap({address_i, 1'b0}, points_i);
      end
      peak_seen_q <= 1'b1;
    end
  end

  assign peak_o = peak_q;
  assign strongest_o = strongest_q;

  // window taps in order: first crossing, then the climb to the local maximum
  typedef enum logic [1:0] {
    FIRST_SEARCH,
    FIRST_CLIMB,
    FIRST_DONE
  } first_state_e;

  first_state_e                               first_state_q;
  logic signed  [       TAP_W:0]              first_tap_q;
  logic         [PDP_WORD_W-1:0]              left_q;
  logic         [PDP_WORD_W-1:0]              centre_q;
  logic         [PDP_WORD_W-1:0]              right_q;
  logic         [PDP_WORD_W-1:0]              previous_q;
  logic signed  [       TAP_W:0]              search_tap_q;

  logic         [           1:0]              m1_valid_q;
  logic         [           1:0][       19:0] m1_weight_q;
  logic signed  [           1:0][    TAP_W:0] m1_tap_q;
  logic         [           1:0][2*TAP_W+1:0] m1_square_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_state_q <= FIRST_SEARCH;
      first_tap_q <= '0;
      left_q <= '0;
      centre_q <= '0;
      right_q <= '0;
      previous_q <= '0;
      search_tap_q <= '0;
      m1_valid_q <= '0;
      m1_weight_q <= '0;
      m1_tap_q <= '0;
      m1_square_q <= '0;
    end else if (clear_i) begin
      first_state_q <= FIRST_SEARCH;
      previous_q <= '0;
      search_tap_q <= -$signed((points_i >> 3) + (TAP_W + 1)'(2));
      m1_valid_q <= '0;
    end else begin
      m1_valid_q <= '0;
      if (search_valid_i) begin
        first_state_e state;
        logic signed [TAP_W:0] tap;
        logic signed [TAP_W:0] candidate;
        logic signed [TAP_W:0] window_low;
        logic signed [TAP_W:0] window_high;
        logic [PDP_WORD_W-1:0] left;
        logic [PDP_WORD_W-1:0] centre;
        logic [PDP_WORD_W-1:0] right;
        logic [PDP_WORD_W-1:0] previous;
        logic [1:0] above_limit;
        logic [1:0] above_centre;
        logic second_above_first;
        logic centre_is_first;
        // every compare of the two lanes is made side by side from the registers, and the
        // lanes only pick their results, because the second lane's compare with the centre
        // would otherwise wait for the first lane's choice
        for (int lane = 0; lane < 2; lane++) begin
          above_limit[lane]  = data_i[lane] > path_limit_i;
          above_centre[lane] = data_i[lane] > centre_q;
        end
        second_above_first = data_i[1] > data_i[0];
        centre_is_first = 1'b0;
        state = first_state_q;
        candidate = first_tap_q;
        left = left_q;
        centre = centre_q;
        right = right_q;
        previous = previous_q;
        window_low = -$signed(points_i >> 3);
        window_high = $signed(points_i >> 1) - (TAP_W + 1)'(1);
        for (int lane = 0; lane < 2; lane++) begin
          logic [PDP_WORD_W-1:0] power;
          logic [PDP_WORD_W:0] excess;
          logic in_window;
          tap = search_tap_q + (TAP_W + 1)'(lane);
          power = data_i[lane];
          in_window = tap >= window_low && tap <= window_high;
          case (state)
            FIRST_SEARCH: begin
              if (in_window && tap <= strongest_q && above_limit[lane]) begin
                state = FIRST_CLIMB;
                candidate = tap;
                left = previous;
                centre = power;
                centre_is_first = lane == 0;
              end
            end
            FIRST_CLIMB: begin
              if (centre_is_first ? second_above_first : above_centre[lane]) begin
                candidate = tap;
                left = centre;
                centre = power;
                centre_is_first = lane == 0;
              end else begin
                right = power;
                state = FIRST_DONE;
              end
            end
            default: ;
          endcase
          previous = power;
          excess   = {1'b0, power} - {1'b0, spread_limit_i};
          m1_valid_q[lane] <= in_window && !excess[PDP_WORD_W] && excess != '0;
          m1_weight_q[lane] <= 20'(excess[PDP_WORD_W-1:0] >> weight_shift_i);
          m1_tap_q[lane] <= tap;
          m1_square_q[lane] <= (2 * TAP_W + 2)'(tap * tap);
        end
        first_state_q <= state;
        first_tap_q <= candidate;
        left_q <= left;
        centre_q <= centre;
        right_q <= right;
        previous_q <= previous;
        search_tap_q <= search_tap_q + (TAP_W + 1)'(2);
      end
    end
  end

  assign found_o = first_state_q != FIRST_SEARCH;
  assign first_tap_o = first_tap_q;
  assign left_o = left_q;
  assign centre_o = centre_q;
  assign right_o = right_q;
  assign m1_valid_o = m1_valid_q;
  assign m1_weight_o = m1_weight_q;
  assign m1_tap_o = m1_tap_q;
  assign m1_square_o = m1_square_q;

endmodule
