rtl/lib/hoh_cordic_chk.sv
rtl/lib/hoh_db_conv_chk.sv
rtl/lib/hoh_divider_chk.sv
rtl/lib/hoh_fifo_chk.sv
rtl/lib/hoh_ram_1r1w_chk.sv
rtl/lib/hoh_ram_sp_chk.sv
rtl/lib/hoh_reset_sync_chk.sv
rtl/lib/hoh_sqrt_chk.sv
rtl/lib/hoh_sync_2ff_chk.sv
