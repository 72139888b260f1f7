// the shared tag, job and element structs are read only in part here
/* verilator lint_off UNUSEDSIGNAL */
module hoh_chan_path
  import hoh_pkg::*;
  import hoh_sched_pkg::hoh_owner_t;
  import hoh_chan_pkg::*;
  import hoh_chan_tables_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 2,
    parameter int unsigned NUM_ENTRIES = 8,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CARRIERS-1:0] soft_reset_i,
    input hoh_cell_cfg_t [NUM_CELLS-1:0] cell_cfg_i,
    input hoh_chan_thresholds_t [NUM_CARRIERS-1:0] carrier_thresholds_i,

    input  logic           slot_valid_i,
    output logic           slot_ready_o,
    input  hoh_chan_slot_t slot_i,

    output logic                                        path_read_valid_o,
    output logic      [      PDP_W-1:0]                 path_read_pdp_o,
    output logic      [BANK_ADDR_W-1:0]                 path_read_address_o,
    input  logic      [            1:0][PDP_WORD_W-1:0] pdp_read_data_i,
    input  hoh_xexp_t [    NUM_PDP-1:0]                 pdp_exponent_i,

    output logic                   pdp_clear_valid_o,
    output logic       [PDP_W-1:0] pdp_clear_pdp_o,
    output logic                   chest_pdp_release_valid_o,
    output logic       [PDP_W-1:0] chest_pdp_release_pdp_o,
    output hoh_owner_t             chest_pdp_release_owner_o,

    output logic      chest_meas_valid_o,
    output hoh_meas_t chest_meas_o,

    // first tap of the slot for the snapshot
    output logic                  path_first_valid_o,
    output logic                  path_first_found_o,
    output logic signed [TAP_W:0] path_first_tap_o
);

  typedef enum logic [3:0] {
    PATH_IDLE,
    PATH_LEVELS,
    PATH_PEAK,
    PATH_REGION,
    PATH_NOISE,
    PATH_LIMITS,
    PATH_SEARCH,
    PATH_RATIOS,
    PATH_LEAD,
    PATH_SINR,
    PATH_ANGLE,
    PATH_REPORT
  } path_state_e;

  localparam int unsigned DRAIN = 6;
  localparam logic signed [15:0] DB_ZERO = -16'sd32768;
  localparam logic signed [16:0] LEAD_LAST = 17'sd4096;

  path_state_e                                            state_q;
  hoh_chan_slot_t                                         slot_q;
  hoh_bw_e                                                bw_q;
  logic                 [        TAP_W:0]                 points_q;
  hoh_chan_thresholds_t                                   limits_q;
  logic                 [  BANK_ADDR_W:0]                 address_count_q;
  logic                 [BANK_ADDR_W-1:0]                 address_q;
  logic                 [            3:0]                 drain_q;
  logic                 [            3:0]                 step_q;

  // pdp reads, data registered two cycles after the request
  logic                                                   read_q;
  logic                                                   data_valid_q;
  logic                 [BANK_ADDR_W-1:0]                 read_address_q;
  logic                 [BANK_ADDR_W-1:0]                 data_address_q;
  logic                 [            1:0][PDP_WORD_W-1:0] data_q;
  logic                                                   reading;

  assign reading = (state_q == PATH_PEAK || state_q == PATH_SEARCH) && address_count_q != '0;
  assign path_read_valid_o = reading;
  assign path_read_pdp_o = slot_q.pdp;
  assign path_read_address_o = address_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
      data_valid_q <= 1'b0;
      read_address_q <= '0;
      data_address_q <= '0;
      data_q <= '0;
    end else begin
      read_q <= reading;
      read_address_q <= address_q;
      data_valid_q <= read_q;
      if (read_q) begin
        data_q <= pdp_read_data_i;
        data_address_q <= read_address_q;
      end
    end
  end

  logic [PDP_WORD_W-1:0]       mean_q;

  // thresholds
  logic [PDP_WORD_W-1:0]       path_limit_q;
  logic [PDP_WORD_W-1:0]       spread_limit_q;
  logic [           4:0]       weight_shift_q;
  logic [           1:0][23:0] limit_part_q;
  logic [          23:0]       peak_part_q;
  logic [          23:0]       peak_low_part_q;

  function automatic logic [PDP_WORD_W-1:0] saturate_word(logic [47:0] value);
    return value > 48'(32'hffff_ffff) ? 32'hffff_ffff : value[31:0];
  endfunction

  // first-path search and the moments' inputs
  logic                                      first_found;
  logic signed [       TAP_W:0]              first_tap;
  logic        [PDP_WORD_W-1:0]              left;
  logic        [PDP_WORD_W-1:0]              centre;
  logic        [PDP_WORD_W-1:0]              right;
  logic        [           1:0]              m1_valid;
  logic        [           1:0][       19:0] m1_weight;
  logic signed [           1:0][    TAP_W:0] m1_tap;
  logic        [           1:0][2*TAP_W+1:0] m1_square;

  logic        [PDP_WORD_W-1:0]              peak_q;
  logic signed [       TAP_W:0]              strongest_q;

  // noise region taps M/2 to 7M/8 - 1, whole address pairs
  logic                                      region_pair;
  logic                                      region_add_q;
  logic        [  PDP_WORD_W:0]              region_pair_q;
  logic signed [          47:0]              region_sum;

  always_comb begin
    logic [31:0] points;
    points = bw_cir_points(bw_q);
    region_pair = 32'(data_address_q) >= (points >> 2) && 32'(data_address_q) < ((points * 7) >> 4);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_add_q  <= 1'b0;
      region_pair_q <= '0;
    end else begin
      region_add_q  <= data_valid_q && state_q == PATH_PEAK && region_pair;
      region_pair_q <= (PDP_WORD_W + 1)'(data_q[0]) + (PDP_WORD_W + 1)'(data_q[1]);
    end
  end

  hoh_chan_acc #(
      .WIDTH(48),
      .IN_W (PDP_WORD_W + 2)
  ) u_region (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear_i(state_q == PATH_LEVELS),
      .add_i  (region_add_q),
      .value_i({1'b0, region_pair_q}),
      .sum_o  (region_sum)
  );

  hoh_chan_first u_first (
      .clk           (clk),
      .rst_n         (rst_n),
      .idle_i        (state_q == PATH_IDLE),
      .peak_valid_i  (data_valid_q && state_q == PATH_PEAK && !region_pair),
      .address_i     (data_address_q),
      .peak_o        (peak_q),
      .strongest_o   (strongest_q),
      .clear_i       (state_q == PATH_LIMITS),
      .search_valid_i(data_valid_q && state_q == PATH_SEARCH),
      .data_i        (data_q),
      .points_i      (points_q),
      .path_limit_i  (path_limit_q),
      .spread_limit_i(spread_limit_q),
      .weight_shift_i(weight_shift_q),
      .found_o       (first_found),
      .first_tap_o   (first_tap),
      .left_o        (left),
      .centre_o      (centre),
      .right_o       (right),
      .m1_valid_o    (m1_valid),
      .m1_weight_o   (m1_weight),
      .m1_tap_o      (m1_tap),
      .m1_square_o   (m1_square)
  );

  // delay-spread moments
  logic [29:0] weight_sum;
  logic [39:0] first_magnitude;
  logic [47:0] second_sum;

  hoh_chan_moments u_moments (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear_i          (state_q == PATH_LIMITS),
      .m1_valid_i       (m1_valid),
      .m1_weight_i      (m1_weight),
      .m1_tap_i         (m1_tap),
      .m1_square_i      (m1_square),
      .weight_sum_o     (weight_sum),
      .first_magnitude_o(first_magnitude),
      .second_sum_o     (second_sum)
  );

  // three-tap fraction and the delay spread, by sequential dividers
  logic                     ratio_start;
  logic                     fraction_done;
  logic                     fraction_done_q;
  logic                     spread_done_q;
  logic signed [      15:0] lead_q;
  logic signed [TAP_W+13:0] timing_q;
  logic signed [      15:0] timing_code_q;

  hoh_chan_fraction u_fraction (
      .clk          (clk),
      .rst_n        (rst_n),
      .start_i      (ratio_start),
      .bw_i         (bw_q),
      .left_i       (left),
      .centre_i     (centre),
      .right_i      (right),
      .first_tap_i  (first_tap),
      .lead_i       (lead_q),
      .done_o       (fraction_done),
      .timing_o     (timing_q),
      .timing_code_o(timing_code_q)
  );

  logic [15:0] spread_q;
  logic        spread_done;
  logic [15:0] spread;


  hoh_chan_spread u_spread (
      .clk              (clk),
      .rst_n            (rst_n),
      .start_i          (ratio_start),
      .weight_sum_i     (weight_sum),
      .first_magnitude_i(first_magnitude),
      .second_sum_i     (second_sum),
      .spread_valid_o   (spread_done),
      .spread_o         (spread)
  );

  // power and noise levels
  logic               level_valid;
  logic        [39:0] level_value;
  logic signed [ 7:0] level_exponent;
  logic               db_valid;
  logic signed [15:0] db_value;
  logic signed [15:0] received_db_q;
  logic signed [15:0] noise_db_q;
  logic signed [15:0] power_db_q;
  logic signed [15:0] sinr_q;
  logic               first_db_seen_q;
  logic signed [15:0] centre_db_q;
  logic signed [15:0] left_db_q;

  hoh_db_conv #(
      .IN_W(40)
  ) u_db (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid_i   (level_valid),
      .in_value_i   (level_value),
      .in_exponent_i(level_exponent),
      .out_valid_o  (db_valid),
      .out_db_o     (db_value)
  );

  // frequency statistic angle
  logic               angle_start;
  logic               angle_valid;
  logic signed [15:0] angle;
  logic signed [15:0] angle_q;

  hoh_chan_angle u_angle (
      .clk    (clk),
      .rst_n  (rst_n),
      .start_i(angle_start),
      .re_i   (slot_q.fll_re),
      .im_i   (slot_q.fll_im),
      .valid_o(angle_valid),
      .angle_o(angle)
  );

  // control
  logic stale_now;

  always_comb begin
    int unsigned cell_index;
    cell_index = slot_q.carrier * NUM_ENTRIES + 32'(slot_q.entry);
    stale_now  = cell_cfg_i[cell_index].gen != slot_q.gen || soft_reset_i[slot_q.carrier];
  end

  assign slot_ready_o = state_q == PATH_IDLE;
  assign ratio_start  = state_q == PATH_RATIOS && step_q == '0;
  assign angle_start  = state_q == PATH_ANGLE && step_q == '0 && slot_q.freq_valid;

  // dB conversions: power and difference sums, then the two leading-edge taps
  always_comb begin
    level_valid = 1'b0;
    level_value = '0;
    level_exponent = '0;
    if (state_q == PATH_LEVELS && step_q == '0) begin
      level_valid = slot_q.measured || slot_q.power != '0;
      level_value = 40'(slot_q.power);
      level_exponent = slot_q.power_exponent - chan_power_shift(bw_q);
    end else if (state_q == PATH_LEVELS && step_q == 4'd1) begin
      level_valid = slot_q.measured;
      level_value = 40'(slot_q.difference);
      level_exponent = slot_q.difference_exponent - chan_noise_shift(bw_q);
    end else if (state_q == PATH_REGION && step_q == '0) begin
      level_valid = 1'b1;
      level_value = 40'(region_sum);
      level_exponent = pdp_exponent_i[slot_q.pdp] - chan_region_shift(bw_q);
    end else if (state_q == PATH_RATIOS && step_q == '0) begin
      level_valid = 1'b1;
      level_value = 40'(centre);
    end else if (state_q == PATH_RATIOS && step_q == 4'd1) begin
      level_valid = 1'b1;
      level_value = 40'(left);
    end
  end

  // window noise in pdp words, from the noise in dB
  logic [PDP_WORD_W-1:0] window_noise;

  hoh_chan_window u_window (
      .clk           (clk),
      .rst_n         (rst_n),
      .noise_db_i    (noise_db_q),
      .bw_i          (bw_q),
      .pdp_exponent_i(pdp_exponent_i[slot_q.pdp]),
      .window_noise_o(window_noise)
  );

  // leading-edge and sinr tables
  logic               lerp_start;
  logic signed [16:0] ratio_q;
  logic signed [15:0] lerp_value;

  assign lerp_start = (state_q == PATH_LEAD || state_q == PATH_SINR) && step_q == 4'd1;

  hoh_chan_lerp u_lerp (
      .clk    (clk),
      .rst_n  (rst_n),
      .start_i(lerp_start),
      .sinr_i (state_q == PATH_SINR),
      .bw_i   (bw_q),
      .ratio_i(ratio_q),
      .value_o(lerp_value)
  );

  logic report;

  assign report = state_q == PATH_REPORT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PATH_IDLE;
      slot_q <= '0;
      bw_q <= BW_1M4;
      points_q <= '0;
      limits_q <= '0;
      address_count_q <= '0;
      address_q <= '0;
      drain_q <= '0;
      step_q <= '0;
      mean_q <= '0;
      path_limit_q <= '0;
      spread_limit_q <= '0;
      weight_shift_q <= '0;
      limit_part_q <= '0;
      peak_part_q <= '0;
      peak_low_part_q <= '0;
      fraction_done_q <= 1'b0;
      spread_done_q <= 1'b0;
      spread_q <= '0;
      received_db_q <= '0;
      noise_db_q <= '0;
      power_db_q <= '0;
      sinr_q <= '0;
      first_db_seen_q <= 1'b0;
      centre_db_q <= '0;
      left_db_q <= '0;
      lead_q <= '0;
      ratio_q <= '0;
      angle_q <= '0;
    end else begin
      case (state_q)
        PATH_IDLE: begin
          if (slot_valid_i) begin
            slot_q <= slot_i;
            bw_q <= slot_i.bw;
            points_q <= (TAP_W + 1)'(bw_cir_points(slot_i.bw));
            limits_q <= carrier_thresholds_i[slot_i.carrier];
            step_q <= '0;
            first_db_seen_q <= 1'b0;
            spread_q <= '0;
            angle_q <= '0;
            lead_q <= 16'sd2048;
            if (slot_i.discard) state_q <= PATH_REPORT;
            else state_q <= PATH_LEVELS;
          end
        end
        PATH_LEVELS: begin
          if (step_q != 4'd15) step_q <= step_q + 4'd1;
          if (db_valid && !first_db_seen_q) begin
            received_db_q   <= chan_db_less(db_value, chan_power_offset(bw_q));
            first_db_seen_q <= 1'b1;
          end else if (db_valid) begin
            noise_db_q <= chan_db_less(db_value, chan_noise_offset(bw_q));
          end
          if (step_q == 4'd12) begin
            step_q <= '0;
            first_db_seen_q <= 1'b0;
            address_q <= BANK_ADDR_W'(bw_cir_points(bw_q) / 4);
            address_count_q <= (BANK_ADDR_W + 1)'(bw_cir_points(bw_q) / 2);
            drain_q <= 4'(DRAIN);
            state_q <= slot_q.measured ? PATH_PEAK : PATH_ANGLE;
          end
        end
        PATH_PEAK: begin
          if (address_count_q != '0) begin
            address_q <= (address_q + 1'b1) & BANK_ADDR_W'((points_q >> 1) - 1'b1);
            address_count_q <= address_count_q - 1'b1;
          end else begin
            drain_q <= drain_q - 4'd1;
            if (drain_q == '0) state_q <= PATH_REGION;
          end
        end
        PATH_REGION: begin
          if (step_q != 4'd15) step_q <= step_q + 4'd1;
          if (db_valid) begin
            logic signed [15:0] region_db;
            region_db = chan_db_less(db_value, chan_region_offset(bw_q));
            if (region_db < noise_db_q) noise_db_q <= region_db;
            step_q  <= '0;
            state_q <= PATH_NOISE;
          end
        end
        PATH_NOISE: begin
          step_q <= step_q + 4'd1;
          if (step_q == 4'd4) begin
            mean_q  <= window_noise;
            step_q  <= '0;
            state_q <= PATH_LIMITS;
          end
        end
        PATH_LIMITS: begin
          logic [31:0] largest;
          step_q <= step_q + 4'd1;
          case (step_q)
            4'd0: begin
              limit_part_q[1] <= 24'(mean_q[31:16]) * 24'(limits_q.noise_multiple);
              limit_part_q[0] <= 24'(mean_q[15:0]) * 24'(limits_q.noise_multiple);
              peak_part_q <= 24'(peak_q[31:16]) * 24'(limits_q.peak_fraction);
              peak_low_part_q <= 24'(peak_q[15:0]) * 24'(limits_q.peak_fraction);
            end
            4'd1: begin
              logic [47:0] noise_limit;
              logic [47:0] peak_limit;
              noise_limit = ((48'(limit_part_q[1]) << 16) + 48'(limit_part_q[0])) >> 4;
              peak_limit = (48'(peak_part_q) << 8) + 48'(peak_low_part_q >> 8);
              path_limit_q <= saturate_word(noise_limit > peak_limit ? noise_limit : peak_limit);
              limit_part_q[1] <= 24'(mean_q[31:16]) * 24'(limits_q.spread_multiple);
              limit_part_q[0] <= 24'(mean_q[15:0]) * 24'(limits_q.spread_multiple);
            end
            default: begin
              spread_limit_q <= saturate_word(
                  ((48'(limit_part_q[1]) << 16) + 48'(limit_part_q[0])) >> 4
              );
              largest = peak_q;
              weight_shift_q <= '0;
              for (int bit_index = 20; bit_index < 32; bit_index++) begin
                if (largest[bit_index]) weight_shift_q <= 5'(bit_index - 19);
              end
              address_q <= BANK_ADDR_W'(bw_cir_points(bw_q) * 7 / 16 - 1);
              address_count_q <= (BANK_ADDR_W + 1)'(bw_cir_points(bw_q) * 5 / 16 + 2);
              drain_q <= 4'(DRAIN + 2);
              step_q <= '0;
              state_q <= PATH_SEARCH;
            end
          endcase
        end
        PATH_SEARCH: begin
          if (address_count_q != '0) begin
            address_q <= (address_q + 1'b1) & BANK_ADDR_W'((points_q >> 1) - 1'b1);
            address_count_q <= address_count_q - 1'b1;
          end else begin
            drain_q <= drain_q - 4'd1;
            if (drain_q == '0) begin
              step_q <= '0;
              fraction_done_q <= 1'b0;
              spread_done_q <= 1'b0;
              state_q <= PATH_RATIOS;
            end
          end
        end
        PATH_RATIOS: begin
          if (step_q != 4'd15) step_q <= step_q + 4'd1;
          if (fraction_done) fraction_done_q <= 1'b1;
          if (spread_done) begin
            spread_done_q <= 1'b1;
            spread_q <= spread;
          end
          if (db_valid && !first_db_seen_q) begin
            centre_db_q <= db_value;
            first_db_seen_q <= 1'b1;
          end else if (db_valid) begin
            left_db_q <= db_value;
          end
          if ((fraction_done_q || fraction_done) && (spread_done_q || spread_done) &&
              step_q >= 4'd12) begin
            step_q  <= '0;
            state_q <= PATH_LEAD;
          end
        end
        PATH_LEAD: begin
          step_q <= step_q + 4'd1;
          if (step_q == '0) begin
            ratio_q <= left_db_q == DB_ZERO ? LEAD_LAST : 17'(centre_db_q) - 17'(left_db_q);
          end
          if (step_q == 4'd5) begin
            lead_q  <= lerp_value;
            step_q  <= '0;
            state_q <= PATH_SINR;
          end
        end
        PATH_SINR: begin
          step_q <= step_q + 4'd1;
          if (step_q == '0) ratio_q <= 17'(received_db_q) - 17'(noise_db_q);
          if (step_q == 4'd5) begin
            sinr_q <= noise_db_q == DB_ZERO ? chan_db_less(received_db_q, noise_db_q) : lerp_value;
          end
          if (step_q == 4'd6) begin
            power_db_q <= noise_db_q == DB_ZERO ? received_db_q : chan_db_add(noise_db_q, sinr_q);
            step_q <= '0;
            state_q <= PATH_ANGLE;
          end
        end
        PATH_ANGLE: begin
          step_q <= 4'd1;
          if (!slot_q.freq_valid) begin
            state_q <= PATH_REPORT;
          end else if (angle_valid) begin
            angle_q <= angle;
            state_q <= PATH_REPORT;
          end
        end
        default: begin
          state_q <= PATH_IDLE;
        end
      endcase
    end
  end

  // measurement out, buffer back to the scheduler
  hoh_chan_report u_report (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .report_i                 (report),
      .stale_i                  (stale_now),
      .slot_i                   (slot_q),
      .first_found_i            (first_found),
      .timing_i                 (timing_q),
      .timing_code_i            (timing_code_q),
      .angle_i                  (angle_q),
      .power_db_i               (power_db_q),
      .noise_db_i               (noise_db_q),
      .sinr_i                   (sinr_q),
      .spread_i                 (spread_q),
      .pdp_clear_valid_o        (pdp_clear_valid_o),
      .pdp_clear_pdp_o          (pdp_clear_pdp_o),
      .chest_pdp_release_valid_o(chest_pdp_release_valid_o),
      .chest_pdp_release_pdp_o  (chest_pdp_release_pdp_o),
      .chest_pdp_release_owner_o(chest_pdp_release_owner_o),
      .chest_meas_valid_o       (chest_meas_valid_o),
      .chest_meas_o             (chest_meas_o),
      .path_first_valid_o       (path_first_valid_o),
      .path_first_found_o       (path_first_found_o),
      .path_first_tap_o         (path_first_tap_o)
  );

endmodule
/* verilator lint_on UNUSEDSIGNAL */
