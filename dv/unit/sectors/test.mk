# Three aligned sectors of one TDD site, found by search and confirmed. At the reset search
# settings the second peak list comes after about four frames and the three confirmations need
# about seven, 15 to 24 million cycles, so both runs are long runs of make measure.
SECTORS_LONG := top_sectors_1m4 top_sectors_20m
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

$(foreach test,$(SECTORS_LONG),$(eval $(call sectors_rule,$(test))))
