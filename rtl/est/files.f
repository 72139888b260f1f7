rtl/est/hoh_cp_pkg.sv
rtl/est/hoh_cp_slide.sv
rtl/est/hoh_cp_accum.sv
rtl/est/hoh_cp_corr.sv
rtl/est/hoh_track_pkg.sv
rtl/est/hoh_track_lock.sv
rtl/est/hoh_track_result.sv
rtl/est/hoh_track_queue.sv
rtl/est/hoh_track_coast.sv
rtl/est/hoh_track_divide.sv
rtl/est/hoh_track_loop.sv
rtl/est/hoh_sss_pkg.sv
rtl/est/hoh_sss_rom_pkg.sv
rtl/est/hoh_sss_pss.sv
rtl/est/hoh_sss_sweep.sv
rtl/est/hoh_sss_capture.sv
rtl/est/hoh_sss_products.sv
rtl/est/hoh_sss_tables.sv
rtl/est/hoh_sss_detect.sv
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
