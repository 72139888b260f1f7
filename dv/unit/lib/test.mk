TESTS += lib_ram_sp lib_ram_1r1w lib_fifo lib_sync_2ff lib_reset_sync
TESTS += lib_cordic lib_divider lib_sqrt lib_db_conv
LINT_TOPS += hoh_ram_sp hoh_ram_1r1w hoh_fifo hoh_sync_2ff hoh_reset_sync
LINT_TOPS += hoh_cordic hoh_divider hoh_sqrt hoh_db_conv

test-lib_ram_sp:
	$(call sim_run,lib_ram_sp,tb_lib_ram_sp,dv/unit/lib/tb.f,1,)

test-lib_ram_1r1w:
	$(call sim_run,lib_ram_1r1w,tb_lib_ram_1r1w,dv/unit/lib/tb.f,1,)

test-lib_fifo:
	$(call sim_run,lib_fifo,tb_lib_fifo,dv/unit/lib/tb.f,1,)

test-lib_sync_2ff:
	$(call sim_run,lib_sync_2ff,tb_lib_sync_2ff,dv/unit/lib/tb.f,1,)

test-lib_reset_sync:
	$(call sim_run,lib_reset_sync,tb_lib_reset_sync,dv/unit/lib/tb.f,1,)

test-lib_cordic:
	$(call sim_run,lib_cordic,tb_lib_cordic,dv/unit/lib/tb.f,1,)

test-lib_divider:
	$(call sim_run,lib_divider,tb_lib_divider,dv/unit/lib/tb.f,1,)

test-lib_sqrt:
	$(call sim_run,lib_sqrt,tb_lib_sqrt,dv/unit/lib/tb.f,1,)

test-lib_db_conv:
	$(call sim_run,lib_db_conv,tb_lib_db_conv,dv/unit/lib/tb.f,1,)
