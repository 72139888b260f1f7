# Cold search of aligned cells on both carriers at once, every search and confirmation register at
# its reset value. The test sizes its waveform and its cycle limit from the reset HALF_FRAMES and
# CONFIRM_MAX of the register header, so the model is run over the whole waveform.
ALIGNED = $(BUILD)/aligned
ALIGNED_MODEL = $(wildcard dv/model/hoh_model/*.py) dv/tb/truth_table.py
ALIGNED_BENCH = $(wildcard dv/tb/*.sv dv/tb/*.svh) dv/unit/aligned/test.mk

# One run: kind (test or measure), run name, test, watchdog cycles, and the model's options for
# carrier 0 and carrier 1. A TDD carrier found by search reports the reset DL_MASK (0x21).
define aligned_run
$(ALIGNED)/$(2)/truth.txt: $(ALIGNED_MODEL) $(ALIGNED_BENCH)
	@mkdir -p $(ALIGNED)/$(2) $(SIM_DIR)/$(2)
	@date +%s > $(SIM_DIR)/$(2)/started
	@rm -f $(ALIGNED)/$(2)/scenario.json $$@
	$$(call sim_run,$(2)_scenario,tb_scanner,dv/tb/tb_scanner.f,1,+test=$(3) +run=$(ALIGNED)/$(2) +seed=1 +scenario_only)
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model waveform $(ALIGNED)/$(2)/scenario.json $(ALIGNED)/$(2)
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model track $(ALIGNED)/$(2) --carrier 0 --slots 200 $(5)
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model track $(ALIGNED)/$(2) --carrier 1 --slots 200 $(6)
	$(PYTHON) dv/tb/truth_table.py $(ALIGNED)/$(2)

$(1)-$(2): SIM_TIMEOUT = 14400
$(1)-$(2): $(ALIGNED)/$(2)/truth.txt
	@mkdir -p $(SIM_DIR)/$(2)
	@test $$< -nt $(SIM_DIR)/$(2)/started || date +%s > $(SIM_DIR)/$(2)/started
	$$(call sim_run,$(2),tb_scanner,dv/tb/tb_scanner.f,1,+test=$(3) +run=$(ALIGNED)/$(2) +seed=1 +max_cycles=$(4))
endef

# Three sectors of one site, extended-prefix TDD at 20 MHz and normal-prefix TDD at 1.4 MHz, on
# carrier 0 alone. The pairs run holds a strong cell and one 9 dB weaker on another root at one
# timing on each carrier, FDD at 15 MHz and extended-prefix FDD at 1.4 MHz. A cold search with
# the reset registers needs two peak lists and about 12 million cycles for the three sectors, more
# than the CI budget of make test allows, so all three are long runs of make measure.
ALIGNED_TESTS := top_aligned_20m top_aligned_1m4 top_aligned_pairs
MEASURES += $(addprefix test-,$(ALIGNED_TESTS))
$(eval $(call aligned_run,test,top_aligned_20m,top_aligned_20m,21000000,--mask 0x21,))
$(eval $(call aligned_run,test,top_aligned_1m4,top_aligned_1m4,21000000,--mask 0x21,))
$(eval $(call aligned_run,test,top_aligned_pairs,top_aligned_pairs,21000000,,))

# two aligned TDD sites of three sectors at 20 MHz beside two FDD sites at 5 MHz, extended prefix
MEASURES += measure-aligned_sites
$(eval $(call aligned_run,measure,aligned_sites,top_aligned_sites,28500000,--mask 0x21,))
