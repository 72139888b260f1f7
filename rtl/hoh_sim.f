-f rtl/hoh_units.f
-f rtl/macros/files.f
-f rtl/lib/chk.f
-f rtl/frontend/chk.f
-f rtl/fft/chk.f
-f rtl/sched/chk.f
-f rtl/post/chk.f
-f rtl/est/chk.f
-f rtl/ctrl/chk.f
-f rtl/top/chk.f
-f rtl/eq/chk.f
