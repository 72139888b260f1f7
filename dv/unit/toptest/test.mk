TOPTEST_NAMES := top_smoke_1m4 top_seeded_track top_pending_delay top_reset_traffic top_backpressure
TESTS += $(TOPTEST_NAMES)

TOPTEST = $(BUILD)/toptest
TOPTEST_MODEL = $(wildcard dv/model/hoh_model/*.py) dv/tb/truth_table.py

# seed and watchdog limit of each test
TOPTEST_SEED_top_smoke_1m4 = 1
TOPTEST_SEED_top_seeded_track = 1
TOPTEST_SEED_top_pending_delay = 1
TOPTEST_SEED_top_reset_traffic = 1
TOPTEST_SEED_top_backpressure = 1
TOPTEST_CYCLES_top_smoke_1m4 = 14500000
TOPTEST_CYCLES_top_seeded_track = 7500000
TOPTEST_CYCLES_top_pending_delay = 11000000
TOPTEST_CYCLES_top_reset_traffic = 8000000
TOPTEST_CYCLES_top_backpressure = 7500000
TOPTEST_SLOTS = 60
# model records of every slot of the four-frame run
TOPTEST_SLOTS_top_smoke_1m4 = 80

# The scenario pass draws the scenario in the simulator, the model turns it into waveform, tables and
# expected records, and the run pass draws it again and checks that it matches the file.
define toptest_rule
$(TOPTEST)/$(1)/truth.txt: $(TOPTEST_MODEL) $(wildcard dv/tb/*.sv dv/tb/*.svh)
	@mkdir -p $(TOPTEST)/$(1)
	@rm -f $(TOPTEST)/$(1)/scenario.json $$@
	$$(call sim_run,$(1)_scenario,tb_scanner,dv/tb/tb_scanner.f,$(TOPTEST_SEED_$(1)),+test=$(1) +run=$(TOPTEST)/$(1) +seed=$(TOPTEST_SEED_$(1)) +scenario_only)
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model waveform $(TOPTEST)/$(1)/scenario.json $(TOPTEST)/$(1)
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model track $(TOPTEST)/$(1) --carrier 0 --slots $(or $(TOPTEST_SLOTS_$(1)),$(TOPTEST_SLOTS))
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model track $(TOPTEST)/$(1) --carrier 1 --slots $(or $(TOPTEST_SLOTS_$(1)),$(TOPTEST_SLOTS))
	$(PYTHON) dv/tb/truth_table.py $(TOPTEST)/$(1)

test-$(1): $(TOPTEST)/$(1)/truth.txt
	$$(call sim_run,$(1),tb_scanner,dv/tb/tb_scanner.f,$(TOPTEST_SEED_$(1)),+test=$(1) +run=$(TOPTEST)/$(1) +seed=$(TOPTEST_SEED_$(1)) +max_cycles=$(TOPTEST_CYCLES_$(1)))
endef

$(foreach test,$(TOPTEST_NAMES),$(eval $(call toptest_rule,$(test))))
