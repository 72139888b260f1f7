rtl/pkg/hoh_pkg.sv
-f rtl/lib/files.f
-f rtl/macros/files.f
rtl/est/hoh_cp_pkg.sv
rtl/est/hoh_cp_slide.sv
rtl/est/hoh_cp_accum.sv
rtl/est/hoh_cp_corr.sv
-f rtl/lib/chk.f
rtl/est/hoh_cp_corr_chk.sv
dv/unit/cp/tb_cp_corr.sv
dv/tb/hoh_cover_pkg.sv
dv/tb/hoh_cover_cp.sv
