TESTS += top_restart_soft_reset top_seed_before_start

TOPRESTART = $(BUILD)/toprestart
TOPRESTART_MODEL = $(wildcard dv/model/hoh_model/*.py) dv/tb/truth_table.py

# As in top_cover_walk, the scenario's 1.4 MHz waveform is played at every bandwidth and no record
# is compared with the model.
define toprestart_rules
$(TOPRESTART)/$(1)/truth.txt: $(TOPRESTART_MODEL) $(wildcard dv/tb/*.sv dv/tb/*.svh)
	@mkdir -p $(TOPRESTART)/$(1)
	@rm -f $(TOPRESTART)/$(1)/scenario.json $$@
	$$(call sim_run,$(1)_scenario,tb_scanner,dv/tb/tb_scanner.f,1,+test=$(1) +run=$(TOPRESTART)/$(1) +seed=1 +scenario_only)
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model waveform $(TOPRESTART)/$(1)/scenario.json $(TOPRESTART)/$(1)
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model track $(TOPRESTART)/$(1) --carrier 0 --slots 1
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model track $(TOPRESTART)/$(1) --carrier 1 --slots 1
	$(PYTHON) dv/tb/truth_table.py $(TOPRESTART)/$(1)

test-$(1): $(TOPRESTART)/$(1)/truth.txt
	$$(call sim_run,$(1),tb_scanner,dv/tb/tb_scanner.f,1,+test=$(1) +run=$(TOPRESTART)/$(1) +seed=1 +max_cycles=600000)
endef

$(foreach test,top_restart_soft_reset top_seed_before_start,$(eval $(call toprestart_rules,$(test))))
