rtl/sched/hoh_reservations_chk.sv
rtl/sched/hoh_edf_queue_chk.sv
rtl/sched/hoh_window_sched_chk.sv
rtl/sched/hoh_window_reader_chk.sv
rtl/sched/hoh_rotator_chk.sv
rtl/sched/hoh_fft_in_mux_chk.sv
rtl/sched/hoh_loop_params_chk.sv
