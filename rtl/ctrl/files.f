rtl/ctrl/hoh_ctrl_pkg.sv
rtl/ctrl/hoh_confirm_pkg.sv
rtl/ctrl/hoh_irq.sv
rtl/ctrl/hoh_report_dma.sv
rtl/ctrl/hoh_cell_table.sv
rtl/ctrl/hoh_frame_base.sv
rtl/ctrl/hoh_cell_load.sv
rtl/ctrl/hoh_peak_match.sv
rtl/ctrl/hoh_confirm_seq.sv
rtl/ctrl/hoh_record_slots.sv
rtl/ctrl/hoh_record_asm.sv
rtl/ctrl/hoh_cell_ctrl.sv
rtl/ctrl/hoh_regs_carrier.sv
rtl/ctrl/hoh_regs_cells.sv
rtl/ctrl/hoh_regs_global.sv
rtl/ctrl/hoh_regs.sv
rtl/ctrl/hoh_scheduler_link.sv
rtl/ctrl/hoh_measure_link.sv
