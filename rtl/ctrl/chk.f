rtl/ctrl/hoh_irq_chk.sv
rtl/ctrl/hoh_report_dma_chk.sv
rtl/ctrl/hoh_cell_table_chk.sv
rtl/ctrl/hoh_confirm_seq_chk.sv
rtl/ctrl/hoh_record_slots_chk.sv
rtl/ctrl/hoh_record_asm_chk.sv
rtl/ctrl/hoh_regs_chk.sv
rtl/ctrl/hoh_scheduler_link_chk.sv
