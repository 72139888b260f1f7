TESTS += meas_aligned_burst

test-meas_aligned_burst:
	$(call sim_run,meas_aligned_burst,tb_meas_path,dv/unit/meas/tb.f,1,)
