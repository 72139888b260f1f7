TESTS += model_selfcheck

test-model_selfcheck: SIM_TIMEOUT = 300

# the reference model checks itself on its own waveforms, so this test runs Python, not the simulator
test-model_selfcheck:
	@mkdir -p $(SIM_DIR)/model_selfcheck
	@rm -f $(SIM_DIR)/model_selfcheck/verdict
	@echo "model model_selfcheck"
	@status=0; timeout $(SIM_TIMEOUT) $(PYTHON) dv/model/selfcheck.py > $(SIM_DIR)/model_selfcheck/sim.log 2>&1 || status=$$?; \
	  $(call sim_verdict,model_selfcheck,$$status,^(ERROR|FATAL):)
