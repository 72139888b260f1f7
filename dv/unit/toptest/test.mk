TOPTEST_NAMES := top_smoke_1m4 top_seeded_track top_pending_delay top_reset_traffic top_backpressure
TOPTEST_ALONE := top_seeded_track top_pending_delay top_smoke_1m4 top_backpressure
TESTS += $(filter-out $(TOPTEST_ALONE),$(TOPTEST_NAMES))

# Each test stops once its case is shown (hoh_top_tests_basic.svh). The same tests over the whole
# waveform run outside CI. Per landing, top_cold_search holds the cases of top_smoke_1m4 and
# top_pending_delay, top_dma_ring the backpressure of top_backpressure, and carrier 1 of
# top_target_freq tracks a seeded 1.4 MHz cell to lock with the checks of top_seeded_track. These
# run alone outside CI.
MEASURES += $(addprefix test-,$(TOPTEST_ALONE)) $(addprefix test-,$(addsuffix _full,$(TOPTEST_NAMES)))

TOPTEST = $(BUILD)/toptest
TOPTEST_MODEL = $(wildcard dv/model/hoh_model/*.py) dv/tb/truth_table.py

# model records of every slot of the run, six frames for top_smoke_1m4
TOPTEST_SLOTS = 60
TOPTEST_SLOTS_top_smoke_1m4 = 120

# The scenario pass draws the scenario in the simulator, the model turns it into waveform, tables and
# expected records, and the run pass draws it again and checks that it matches the file. Arguments:
# run name, test, seed, watchdog cycles and further plusargs. The model files are made by the test's
# own recipe rather than as a prerequisite, because make -j makes the prerequisites of every goal
# before the recipe of the first, which would hold back the longest runs.
define toptest_rule
$(TOPTEST)/$(1)/truth.txt: $(TOPTEST_MODEL) $(wildcard dv/tb/*.sv dv/tb/*.svh)
	@mkdir -p $(TOPTEST)/$(1)
	@rm -f $(TOPTEST)/$(1)/scenario.json $$@
	$$(call sim_run,$(1)_scenario,tb_scanner,dv/tb/tb_scanner.f,$(3),+test=$(2) +run=$(TOPTEST)/$(1) +seed=$(3) $(5) +scenario_only)
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model waveform $(TOPTEST)/$(1)/scenario.json $(TOPTEST)/$(1)
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model track $(TOPTEST)/$(1) --carrier 0 --slots $(or $(TOPTEST_SLOTS_$(2)),$(TOPTEST_SLOTS))
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model track $(TOPTEST)/$(1) --carrier 1 --slots $(or $(TOPTEST_SLOTS_$(2)),$(TOPTEST_SLOTS))
	$(PYTHON) dv/tb/truth_table.py $(TOPTEST)/$(1)

test-$(1):
	+@$(MAKE) --no-print-directory $(TOPTEST)/$(1)/truth.txt
	$$(call sim_run,$(1),tb_scanner,dv/tb/tb_scanner.f,$(3),+test=$(2) +run=$(TOPTEST)/$(1) +seed=$(3) +max_cycles=$(4) $(5))
endef

$(eval $(call toptest_rule,top_smoke_1m4,top_smoke_1m4,1,21000000,+hold_pending +noise_carrier))
$(eval $(call toptest_rule,top_seeded_track,top_seeded_track,1,5500000))
$(eval $(call toptest_rule,top_pending_delay,top_pending_delay,1,11000000))
$(eval $(call toptest_rule,top_reset_traffic,top_reset_traffic,1,4000000))
$(eval $(call toptest_rule,top_backpressure,top_backpressure,1,5500000))

$(eval $(call toptest_rule,top_smoke_1m4_full,top_smoke_1m4,1,14500000,+slots=0))
$(eval $(call toptest_rule,top_seeded_track_full,top_seeded_track,1,7500000,+slots=0))
$(eval $(call toptest_rule,top_pending_delay_full,top_pending_delay,1,11000000,+slots=0))
$(eval $(call toptest_rule,top_reset_traffic_full,top_reset_traffic,1,8000000,+slots=0))
$(eval $(call toptest_rule,top_backpressure_full,top_backpressure,1,7500000,+slots=0))
