# A dropped cell at the head of a group of records due in one cycle, on the scanner (20 and 1.4 MHz)
# and on the receiver (10 MHz). Every sample is a gap, so the model only coasts the seeds.
TOPRELEASE_NAMES := top_release_drop top_rx_release_drop
TESTS += $(TOPRELEASE_NAMES)

TOPRELEASE = $(BUILD)/toprelease
TOPRELEASE_MODEL = $(wildcard dv/model/hoh_model/*.py) dv/tb/truth_table.py
TOPRELEASE_SLOTS = 6

TOPRELEASE_BENCH_top_release_drop = tb_scanner
TOPRELEASE_BENCH_top_rx_release_drop = tb_receiver
TOPRELEASE_CARRIERS_top_release_drop = 0 1
TOPRELEASE_CARRIERS_top_rx_release_drop = 0

# watchdog limit of each test, about twice its run
TOPRELEASE_CYCLES = 1000000

define toprelease_rule
$(TOPRELEASE)/$(1)/truth.txt: $(TOPRELEASE_MODEL) $(wildcard dv/tb/*.sv dv/tb/*.svh)
	@mkdir -p $(TOPRELEASE)/$(1)
	@rm -f $(TOPRELEASE)/$(1)/scenario.json $$@
	$$(call sim_run,$(1)_scenario,$(TOPRELEASE_BENCH_$(1)),dv/tb/$(TOPRELEASE_BENCH_$(1)).f,1,+test=$(1) +run=$(TOPRELEASE)/$(1) +seed=1 +scenario_only)
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model waveform $(TOPRELEASE)/$(1)/scenario.json $(TOPRELEASE)/$(1)
	$(foreach c,$(TOPRELEASE_CARRIERS_$(1)),PYTHONPATH=dv/model $(PYTHON) -m hoh_model track $(TOPRELEASE)/$(1) --carrier $(c) --slots $(TOPRELEASE_SLOTS)
	)$(PYTHON) dv/tb/truth_table.py $(TOPRELEASE)/$(1)

test-$(1): $(TOPRELEASE)/$(1)/truth.txt
	$$(call sim_run,$(1),$(TOPRELEASE_BENCH_$(1)),dv/tb/$(TOPRELEASE_BENCH_$(1)).f,1,+test=$(1) +run=$(TOPRELEASE)/$(1) +seed=1 +max_cycles=$(TOPRELEASE_CYCLES))
endef

$(foreach test,$(TOPRELEASE_NAMES),$(eval $(call toprelease_rule,$(test))))
