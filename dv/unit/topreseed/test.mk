TOPRESEED_NAMES := top_reseed_window top_rx_reseed_window top_reseed_sweep
TESTS += $(TOPRESEED_NAMES)

TOPRESEED = $(BUILD)/topreseed
TOPRESEED_MODEL = $(wildcard dv/model/hoh_model/*.py) dv/tb/truth_table.py

TOPRESEED_BENCH_top_reseed_window = tb_scanner
TOPRESEED_BENCH_top_rx_reseed_window = tb_receiver
TOPRESEED_BENCH_top_reseed_sweep = tb_scanner

# watchdog limit of each test, about twice its run
TOPRESEED_CYCLES_top_reseed_window = 1600000
TOPRESEED_CYCLES_top_rx_reseed_window = 1600000
TOPRESEED_CYCLES_top_reseed_sweep = 3000000

# Carrier 0 only, modelled over its first eight slots. The scanner's carrier 1 has no cell.
define topreseed_rule
$(TOPRESEED)/$(1)/truth.txt: $(TOPRESEED_MODEL) $(wildcard dv/tb/*.sv dv/tb/*.svh)
	@mkdir -p $(TOPRESEED)/$(1)
	@rm -f $(TOPRESEED)/$(1)/scenario.json $$@
	$$(call sim_run,$(1)_scenario,$(TOPRESEED_BENCH_$(1)),dv/tb/$(TOPRESEED_BENCH_$(1)).f,1,+test=$(1) +run=$(TOPRESEED)/$(1) +seed=1 +scenario_only)
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model waveform $(TOPRESEED)/$(1)/scenario.json $(TOPRESEED)/$(1)
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model track $(TOPRESEED)/$(1) --carrier 0 --slots 8
	$(if $(filter tb_scanner,$(TOPRESEED_BENCH_$(1))),PYTHONPATH=dv/model $(PYTHON) -m hoh_model track $(TOPRESEED)/$(1) --carrier 1 --slots 1)
	$(PYTHON) dv/tb/truth_table.py $(TOPRESEED)/$(1)

test-$(1): $(TOPRESEED)/$(1)/truth.txt
	$$(call sim_run,$(1),$(TOPRESEED_BENCH_$(1)),dv/tb/$(TOPRESEED_BENCH_$(1)).f,1,+test=$(1) +run=$(TOPRESEED)/$(1) +seed=1 +max_cycles=$(TOPRESEED_CYCLES_$(1)))
endef

$(foreach test,$(TOPRESEED_NAMES),$(eval $(call topreseed_rule,$(test))))
