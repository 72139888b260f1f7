rtl/pkg/hoh_pkg.sv
-f rtl/lib/files.f
-f rtl/macros/files.f
rtl/frontend/hoh_timebase.sv
rtl/frontend/hoh_ingress.sv
rtl/frontend/hoh_capture_ram.sv
-f rtl/lib/chk.f
rtl/frontend/hoh_timebase_chk.sv
rtl/frontend/hoh_ingress_chk.sv
rtl/frontend/hoh_capture_ram_chk.sv
+incdir+dv/unit/frontend
dv/unit/frontend/tb_frontend.sv
dv/tb/hoh_cover_pkg.sv
dv/tb/hoh_cover_timebase.sv
