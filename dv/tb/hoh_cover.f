dv/tb/hoh_cover_pkg.sv
dv/tb/hoh_cover_points.sv
dv/tb/hoh_cover_cell_table.sv
dv/tb/hoh_cover_regs.sv
dv/tb/hoh_cover_regs_carrier.sv
dv/tb/hoh_cover_records.sv
dv/tb/hoh_cover_dma.sv
dv/tb/hoh_cover_cp.sv
dv/tb/hoh_cover_sched.sv
dv/tb/hoh_cover_timebase.sv
