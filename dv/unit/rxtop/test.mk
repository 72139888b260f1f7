# A measure run, whose sink and element stream top_rx_seeded shows in make test. It stops twelve
# slots after the seed, which still gives more than the 50 symbols the test asks for, and the run
# over the whole frame is a measure run too.
RXTOP_NAMES := top_rx_smoke
RXTOP_MEASURES := top_rx_smoke_frame
MEASURES += $(addprefix test-,$(RXTOP_NAMES) $(RXTOP_MEASURES))

RXTOP_SEED_top_rx_smoke = 1
RXTOP_SEED_top_rx_smoke_frame = 1
RXTOP_ARGS_top_rx_smoke = +run_slots=12
RXTOP_CYCLES_top_rx_smoke = 3000000
RXTOP_CYCLES_top_rx_smoke_frame = 4500000
RXTOP_SLOTS = 20
RXTOP = $(BUILD)/toptest
RXTOP_MODEL = $(wildcard dv/model/hoh_model/*.py) dv/tb/truth_table.py

# scenario pass, model, then the run pass, as for the scanner's tests but on the receiver top
define rxtop_rule
$(RXTOP)/$(1)/truth.txt: $(RXTOP_MODEL) $(wildcard dv/tb/*.sv dv/tb/*.svh)
	@mkdir -p $(RXTOP)/$(1)
	@rm -f $(RXTOP)/$(1)/scenario.json $$@
	$$(call sim_run,$(1)_scenario,tb_receiver,dv/tb/tb_receiver.f,$(RXTOP_SEED_$(1)),+test=$(1) +run=$(RXTOP)/$(1) +seed=$(RXTOP_SEED_$(1)) +scenario_only)
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model waveform $(RXTOP)/$(1)/scenario.json $(RXTOP)/$(1)
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model track $(RXTOP)/$(1) --carrier 0 --slots $(RXTOP_SLOTS)
	$(PYTHON) dv/tb/truth_table.py $(RXTOP)/$(1)

test-$(1): $(RXTOP)/$(1)/truth.txt
	$$(call sim_run,$(1),tb_receiver,dv/tb/tb_receiver.f,$(RXTOP_SEED_$(1)),+test=$(1) +run=$(RXTOP)/$(1) +seed=$(RXTOP_SEED_$(1)) +max_cycles=$(RXTOP_CYCLES_$(1)) $(RXTOP_ARGS_$(1)))
endef

$(foreach test,$(RXTOP_NAMES) $(RXTOP_MEASURES),$(eval $(call rxtop_rule,$(test))))
