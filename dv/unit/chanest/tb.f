rtl/pkg/hoh_pkg.sv
-f rtl/lib/files.f
-f rtl/macros/files.f
rtl/sched/hoh_sched_pkg.sv
rtl/est/hoh_chan_pkg.sv
rtl/est/hoh_chan_tables_pkg.sv
rtl/est/hoh_chan_acc.sv
rtl/est/hoh_chan_ls.sv
rtl/est/hoh_chan_stat.sv
rtl/est/hoh_chan_noise.sv
rtl/est/hoh_chan_store.sv
rtl/est/hoh_chan_expand.sv
rtl/est/hoh_chan_grid.sv
rtl/est/hoh_chan_pdp.sv
rtl/est/hoh_chan_slot.sv
rtl/est/hoh_chan_first.sv
rtl/est/hoh_chan_moments.sv
rtl/est/hoh_chan_spread.sv
rtl/est/hoh_chan_fraction.sv
rtl/est/hoh_chan_window.sv
rtl/est/hoh_chan_lerp.sv
rtl/est/hoh_chan_angle.sv
rtl/est/hoh_chan_report.sv
rtl/est/hoh_chan_path.sv
rtl/est/hoh_chan_snap.sv
rtl/est/hoh_chan_est.sv
-f rtl/lib/chk.f
rtl/est/hoh_chan_noise_chk.sv
rtl/est/hoh_chan_est_chk.sv
rtl/est/hoh_chan_slot_chk.sv
dv/unit/chanest/tb_chan_est.sv
