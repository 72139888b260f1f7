rtl/pkg/hoh_pkg.sv
-f rtl/lib/files.f
-f rtl/macros/files.f
rtl/sched/hoh_sched_pkg.sv
rtl/est/hoh_chan_pkg.sv
-f rtl/eq/files.f
-f rtl/lib/chk.f
-f rtl/eq/chk.f
dv/unit/eq/tb_equalizer.sv
