+define+HOH_SCENARIO_ONLY
rtl/pkg/hoh_pkg.sv
-f dv/tb/hoh_tb.f
dv/tb/tb_receiver.sv
