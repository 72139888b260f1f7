dv/tb/hoh_cover_pkg.sv
dv/tb/hoh_cover_points.sv
dv/tb/hoh_cover_cell_table.sv
dv/tb/hoh_cover_regs.sv
dv/tb/hoh_cover_timebase.sv
