rtl/est/hoh_cp_pkg.sv
rtl/est/hoh_cp_slide.sv
rtl/est/hoh_cp_accum.sv
rtl/est/hoh_cp_corr.sv
rtl/est/hoh_track_pkg.sv
rtl/est/hoh_track_loop.sv
rtl/est/hoh_sss_pkg.sv
rtl/est/hoh_sss_rom_pkg.sv
rtl/est/hoh_sss_pss.sv
rtl/est/hoh_sss_sweep.sv
rtl/est/hoh_sss_detect.sv
