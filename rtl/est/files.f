rtl/est/hoh_cp_pkg.sv
rtl/est/hoh_cp_slide.sv
rtl/est/hoh_cp_accum.sv
rtl/est/hoh_cp_corr.sv
