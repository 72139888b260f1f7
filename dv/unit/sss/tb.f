rtl/pkg/hoh_pkg.sv
-f rtl/lib/files.f
-f rtl/macros/files.f
rtl/sched/hoh_sched_pkg.sv
rtl/est/hoh_chan_pkg.sv
rtl/est/hoh_sss_pkg.sv
rtl/est/hoh_sss_rom_pkg.sv
rtl/est/hoh_chan_angle.sv
rtl/est/hoh_sss_pss.sv
rtl/est/hoh_sss_sweep.sv
rtl/est/hoh_sss_capture.sv
rtl/est/hoh_sss_products.sv
rtl/est/hoh_sss_tables.sv
rtl/est/hoh_sss_detect.sv
-f rtl/lib/chk.f
rtl/est/hoh_sss_detect_chk.sv
dv/unit/sss/tb_sss_detect.sv
