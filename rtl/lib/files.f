rtl/lib/hoh_lib_tables_pkg.sv
rtl/lib/hoh_ram_pkg.sv
rtl/lib/hoh_sync_2ff.sv
rtl/lib/hoh_reset_sync.sv
rtl/lib/hoh_ram_sp.sv
rtl/lib/hoh_ram_1r1w.sv
rtl/lib/hoh_fifo.sv
rtl/lib/hoh_cordic.sv
rtl/lib/hoh_divider.sv
rtl/lib/hoh_sqrt.sv
rtl/lib/hoh_db_conv.sv
