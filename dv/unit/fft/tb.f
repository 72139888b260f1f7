rtl/pkg/hoh_pkg.sv
-f rtl/lib/files.f
-f rtl/macros/files.f
-f rtl/fft/files.f
-f rtl/lib/chk.f
-f rtl/fft/chk.f
dv/unit/fft/tb_fft.sv
