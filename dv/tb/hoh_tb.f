+incdir+dv/tb
dv/tb/hoh_tb_regs_pkg.sv
dv/tb/hoh_pins_if.sv
dv/tb/hoh_sample_if.sv
dv/tb/hoh_axil_if.sv
dv/tb/hoh_axi_wr_if.sv
dv/tb/hoh_eq_if.sv
dv/tb/hoh_tb_pkg.sv
dv/tb/hoh_quiet_checker.sv
dv/tb/hoh_deadline_checker.sv
