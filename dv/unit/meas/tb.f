rtl/pkg/hoh_pkg.sv
-f rtl/lib/files.f
-f rtl/macros/files.f
rtl/est/hoh_track_pkg.sv
rtl/est/hoh_track_lock.sv
rtl/est/hoh_track_result.sv
rtl/est/hoh_track_queue.sv
rtl/est/hoh_track_coast.sv
rtl/est/hoh_track_divide.sv
rtl/est/hoh_track_loop.sv
-f rtl/lib/chk.f
rtl/est/hoh_track_loop_chk.sv
rtl/est/hoh_meas_path_chk.sv
dv/unit/meas/tb_meas_path.sv
