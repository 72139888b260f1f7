TESTS += top_smoke

test-top_smoke:
	$(call sim_run,top_smoke,tb_top_smoke,dv/unit/top/tb.f,1,)
