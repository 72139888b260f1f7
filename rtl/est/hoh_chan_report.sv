// the slot descriptor is read only in part here
/* verilator lint_off UNUSEDSIGNAL */
module hoh_chan_report
  import hoh_pkg::*;
  import hoh_sched_pkg::hoh_owner_t;
  import hoh_chan_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        report_i,
    input logic                        stale_i,
    input hoh_chan_slot_t              slot_i,
    input logic                        first_found_i,
    input logic signed    [TAP_W+13:0] timing_i,
    input logic signed    [      15:0] timing_code_i,
    input logic signed    [      15:0] angle_i,
    input logic signed    [      15:0] power_db_i,
    input logic signed    [      15:0] noise_db_i,
    input logic signed    [      15:0] sinr_i,
    input logic           [      15:0] spread_i,

    output logic                   pdp_clear_valid_o,
    output logic       [PDP_W-1:0] pdp_clear_pdp_o,
    output logic                   chest_pdp_release_valid_o,
    output logic       [PDP_W-1:0] chest_pdp_release_pdp_o,
    output hoh_owner_t             chest_pdp_release_owner_o,

    output logic      chest_meas_valid_o,
    output hoh_meas_t chest_meas_o,

    output logic                  path_first_valid_o,
    output logic                  path_first_found_o,
    output logic signed [TAP_W:0] path_first_tap_o
);

  logic release_pdp;
  assign release_pdp = report_i && slot_i.pdp_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chest_meas_valid_o <= 1'b0;
      chest_meas_o <= '0;
      chest_pdp_release_valid_o <= 1'b0;
      chest_pdp_release_pdp_o <= '0;
      chest_pdp_release_owner_o <= '0;
      pdp_clear_valid_o <= 1'b0;
      pdp_clear_pdp_o <= '0;
      path_first_valid_o <= 1'b0;
      path_first_found_o <= 1'b0;
      path_first_tap_o <= '0;
    end else begin
      logic found;
      found = slot_i.measured && first_found_i;
      chest_meas_valid_o <= report_i && !slot_i.discard && !stale_i;
      path_first_valid_o <= report_i && !slot_i.discard && !stale_i;
      chest_pdp_release_valid_o <= release_pdp;
      pdp_clear_valid_o <= release_pdp;
      if (report_i) begin
        chest_meas_o.carrier <= slot_i.carrier;
        chest_meas_o.entry <= slot_i.entry;
        chest_meas_o.gen <= slot_i.gen;
        chest_meas_o.slot <= slot_i.slot;
        chest_meas_o.param_set <= slot_i.param_set;
        chest_meas_o.invalid <= slot_i.invalid;
        chest_meas_o.dropped <= slot_i.dropped;
        chest_meas_o.timing_valid <= found;
        chest_meas_o.timing_error <= found ? timing_code_i : '0;
        chest_meas_o.freq_valid <= slot_i.freq_valid;
        chest_meas_o.freq_angle <= slot_i.freq_valid ? angle_i : '0;
        chest_meas_o.freq_span <= slot_i.freq_valid ? slot_i.span : '0;
        chest_meas_o.rs_power <= slot_i.measured ? power_db_i : -16'sd32768;
        chest_meas_o.noise <= slot_i.measured ? noise_db_i : -16'sd32768;
        chest_meas_o.sinr <= slot_i.measured ? sinr_i : '0;
        chest_meas_o.delay_spread <= slot_i.measured ? spread_i : '0;
        chest_pdp_release_pdp_o <= slot_i.pdp;
        chest_pdp_release_owner_o.carrier <= slot_i.carrier;
        chest_pdp_release_owner_o.entry <= slot_i.entry;
        chest_pdp_release_owner_o.gen <= slot_i.gen;
        chest_pdp_release_owner_o.slot <= slot_i.slot;
        chest_pdp_release_owner_o.antenna <= 1'b0;
        pdp_clear_pdp_o <= slot_i.pdp;
        path_first_found_o <= found;
        path_first_tap_o <= (TAP_W + 1)'(timing_i >>> 12);
      end
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
