rtl/pkg/hoh_pkg.sv
-f rtl/lib/files.f
-f rtl/macros/files.f
-f rtl/sched/files.f
-f rtl/lib/chk.f
-f rtl/sched/chk.f
+incdir+dv/unit/sched
dv/unit/sched/sched_ref_pkg.sv
dv/unit/sched/tb_sched.sv
dv/unit/sched/tb_rotator.sv
dv/tb/hoh_cover_pkg.sv
dv/tb/hoh_cover_sched.sv
