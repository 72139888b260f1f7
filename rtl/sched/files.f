rtl/sched/hoh_sched_pkg.sv
rtl/sched/hoh_rotator_table_pkg.sv
rtl/sched/hoh_reservations.sv
rtl/sched/hoh_edf_queue.sv
rtl/sched/hoh_job_entries.sv
rtl/sched/hoh_job_gen.sv
rtl/sched/hoh_loop_params.sv
rtl/sched/hoh_window_sched.sv
rtl/sched/hoh_rotator.sv
rtl/sched/hoh_window_reader.sv
rtl/sched/hoh_fft_in_mux.sv
rtl/sched/hoh_cycle_count.sv
