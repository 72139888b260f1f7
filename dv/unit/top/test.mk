TESTS += top_smoke

test-top_smoke:
	$(call sim_run,top_smoke,tb_top_smoke,dv/unit/top/tb.f,1,)

TESTS += top_replica_reset

test-top_replica_reset:
	$(call sim_run,top_replica_reset,tb_top_smoke,dv/unit/top/tb.f,2,+replica_reset)
