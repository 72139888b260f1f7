rtl/pkg/hoh_pkg.sv
-f dv/tb/hoh_tb.f
+incdir+dv/unit/tb
dv/unit/tb/tb_framework_selftest.sv
