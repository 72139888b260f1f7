FRONTEND_CASES := tick frame jitter faults pps wrap reset soft_reset capture

TESTS += $(addprefix frontend_,$(FRONTEND_CASES))
LINT_TOPS += hoh_timebase hoh_ingress hoh_capture_ram hoh_carrier_state

test-frontend_tick:
	$(call sim_run,frontend_tick,tb_frontend,dv/unit/frontend/tb.f,1,+case=tick)

test-frontend_frame:
	$(call sim_run,frontend_frame,tb_frontend,dv/unit/frontend/tb.f,2,+case=frame)

test-frontend_jitter:
	$(call sim_run,frontend_jitter,tb_frontend,dv/unit/frontend/tb.f,3,+case=jitter)

test-frontend_faults:
	$(call sim_run,frontend_faults,tb_frontend,dv/unit/frontend/tb.f,4,+case=faults)

test-frontend_pps:
	$(call sim_run,frontend_pps,tb_frontend,dv/unit/frontend/tb.f,5,+case=pps)

test-frontend_wrap:
	$(call sim_run,frontend_wrap,tb_frontend,dv/unit/frontend/tb.f,6,+case=wrap)

test-frontend_reset:
	$(call sim_run,frontend_reset,tb_frontend,dv/unit/frontend/tb.f,7,+case=reset)

test-frontend_soft_reset:
	$(call sim_run,frontend_soft_reset,tb_frontend,dv/unit/frontend/tb.f,8,+case=soft_reset)

test-frontend_capture:
	$(call sim_run,frontend_capture,tb_frontend,dv/unit/frontend/tb.f,9,+case=capture)
