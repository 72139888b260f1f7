-f rtl/hoh_units.f
-f rtl/macros/files.f
-f dv/tb/hoh_tb.f
dv/tb/tb_scanner.sv
-f dv/tb/hoh_cover.f
