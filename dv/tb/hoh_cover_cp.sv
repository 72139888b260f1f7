// A CP_CFG change while a JOB_CP job runs, seen at the correlator's configuration inputs.
module hoh_cover_cp
  import hoh_cp_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             job_active,
    input logic [RHO_W-1:0] rho,
    input logic [     15:0] prefix_bias
);

  initial hoh_cover_pkg::declare("meet_cp_cfg_write_cp_job");

  logic [RHO_W-1:0] rho_q;
  logic [15:0] prefix_bias_q;

  always @(posedge clk) begin
    rho_q <= rho;
    prefix_bias_q <= prefix_bias;
    if (rst_n && job_active && (rho != rho_q || prefix_bias != prefix_bias_q)) begin
      hoh_cover_pkg::hit("meet_cp_cfg_write_cp_job");
    end
  end

  final hoh_cover_pkg::print_once();

endmodule

bind hoh_cp_corr hoh_cover_cp cover_config (
    .clk        (clk),
    .rst_n      (rst_n),
    .job_active (job_active_q),
    .rho        (cfg_rho_i),
    .prefix_bias(cfg_prefix_bias_i)
);
