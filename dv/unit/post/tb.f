rtl/pkg/hoh_pkg.sv
-f rtl/lib/files.f
-f rtl/macros/files.f
-f rtl/post/files.f
-f rtl/lib/chk.f
-f rtl/post/chk.f
dv/unit/post/tb_post_fft.sv
