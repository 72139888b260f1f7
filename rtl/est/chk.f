rtl/est/hoh_cp_corr_chk.sv
rtl/est/hoh_track_loop_chk.sv
rtl/est/hoh_meas_path_chk.sv
rtl/est/hoh_sss_detect_chk.sv
rtl/est/hoh_chan_noise_chk.sv
rtl/est/hoh_chan_est_chk.sv
rtl/est/hoh_chan_slot_chk.sv
