-f rtl/hoh_sim.f
-f dv/tb/hoh_tb.f
dv/tb/tb_scanner.sv
dv/tb/hoh_cover_points.sv
