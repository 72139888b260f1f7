rtl/pkg/hoh_pkg.sv
-f rtl/lib/files.f
-f rtl/macros/files.f
rtl/sched/hoh_sched_pkg.sv
-f rtl/ctrl/files.f
-f rtl/lib/chk.f
-f rtl/ctrl/chk.f
+incdir+dv/unit/ctrl
dv/unit/ctrl/tb_ctrl.sv
dv/tb/hoh_cover_pkg.sv
dv/tb/hoh_cover_cell_table.sv
dv/tb/hoh_cover_regs.sv
dv/tb/hoh_cover_regs_carrier.sv
dv/tb/hoh_cover_records.sv
dv/tb/hoh_cover_dma.sv
