rtl/pkg/hoh_pkg.sv
-f rtl/lib/files.f
-f rtl/frontend/files.f
-f rtl/fft/files.f
-f rtl/sched/files.f
-f rtl/post/files.f
-f rtl/est/files.f
-f rtl/ctrl/files.f
-f rtl/eq/files.f
-f rtl/top/files.f
rtl/top/hoh_receiver_top.sv
