# Three aligned sectors of one TDD site, found by search and confirmed. The 20 MHz run adds about
# half an hour of simulation, so it runs with the long runs of make measure, not per landing.
SECTORS_TESTS := top_sectors_1m4
SECTORS_LONG := top_sectors_20m
TESTS += $(SECTORS_TESTS)
MEASURES += $(addprefix test-,$(SECTORS_LONG))

SECTORS = $(BUILD)/sectors
SECTORS_MODEL = $(wildcard dv/model/hoh_model/*.py) dv/tb/truth_table.py
SECTORS_CYCLES_top_sectors_1m4 = 15000000
SECTORS_CYCLES_top_sectors_20m = 11000000

define sectors_rule
$(SECTORS)/$(1)/truth.txt: $(SECTORS_MODEL) $(wildcard dv/tb/*.sv dv/tb/*.svh)
	@mkdir -p $(SECTORS)/$(1)
	@rm -f $(SECTORS)/$(1)/scenario.json $$@
	$$(call sim_run,$(1)_scenario,tb_scanner,dv/tb/tb_scanner.f,1,+test=$(1) +run=$(SECTORS)/$(1) +seed=1 +scenario_only)
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model waveform $(SECTORS)/$(1)/scenario.json $(SECTORS)/$(1)
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model track $(SECTORS)/$(1) --carrier 0 --slots 2
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model track $(SECTORS)/$(1) --carrier 1 --slots 2
	$(PYTHON) dv/tb/truth_table.py $(SECTORS)/$(1)

test-$(1): $(SECTORS)/$(1)/truth.txt
	$$(call sim_run,$(1),tb_scanner,dv/tb/tb_scanner.f,1,+test=$(1) +run=$(SECTORS)/$(1) +seed=1 +max_cycles=$(SECTORS_CYCLES_$(1)))
endef

$(foreach test,$(SECTORS_TESTS) $(SECTORS_LONG),$(eval $(call sectors_rule,$(test))))
