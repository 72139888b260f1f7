-f rtl/lib/files.f
-f rtl/macros/files.f
-f rtl/lib/chk.f
dv/unit/lib/tb_lib_verdict.sv
dv/unit/lib/tb_lib_ram_sp_bench.sv
dv/unit/lib/tb_lib_ram_sp.sv
dv/unit/lib/tb_lib_ram_1r1w_bench.sv
dv/unit/lib/tb_lib_ram_1r1w.sv
dv/unit/lib/tb_lib_fifo_bench.sv
dv/unit/lib/tb_lib_fifo.sv
dv/unit/lib/tb_lib_cordic_bench.sv
dv/unit/lib/tb_lib_cordic.sv
dv/unit/lib/tb_lib_divider_bench.sv
dv/unit/lib/tb_lib_divider.sv
dv/unit/lib/tb_lib_sqrt_bench.sv
dv/unit/lib/tb_lib_sqrt.sv
dv/unit/lib/tb_lib_db_conv.sv
dv/unit/lib/tb_lib_sync_2ff.sv
dv/unit/lib/tb_lib_reset_sync.sv
