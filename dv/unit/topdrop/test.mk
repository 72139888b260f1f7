TOPDROP_NAMES := top_record_queue_full top_pilot_drop
TESTS += $(TOPDROP_NAMES)

TOPDROP = $(BUILD)/topdrop
TOPDROP_MODEL = $(wildcard dv/model/hoh_model/*.py) dv/tb/truth_table.py

# watchdog limit of each test, about twice its run
TOPDROP_CYCLES_top_record_queue_full = 2000000
TOPDROP_CYCLES_top_pilot_drop = 2000000

define topdrop_rule
$(TOPDROP)/$(1)/truth.txt: $(TOPDROP_MODEL) $(wildcard dv/tb/*.sv dv/tb/*.svh)
	@mkdir -p $(TOPDROP)/$(1)
	@rm -f $(TOPDROP)/$(1)/scenario.json $$@
	$$(call sim_run,$(1)_scenario,tb_scanner,dv/tb/tb_scanner.f,1,+test=$(1) +run=$(TOPDROP)/$(1) +seed=1 +scenario_only)
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model waveform $(TOPDROP)/$(1)/scenario.json $(TOPDROP)/$(1)
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model track $(TOPDROP)/$(1) --carrier 0 --slots 20
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model track $(TOPDROP)/$(1) --carrier 1 --slots 20
	$(PYTHON) dv/tb/truth_table.py $(TOPDROP)/$(1)

test-$(1): $(TOPDROP)/$(1)/truth.txt
	$$(call sim_run,$(1),tb_scanner,dv/tb/tb_scanner.f,1,+test=$(1) +run=$(TOPDROP)/$(1) +seed=1 +max_cycles=$(TOPDROP_CYCLES_$(1)))
endef

$(foreach test,$(TOPDROP_NAMES),$(eval $(call topdrop_rule,$(test))))
