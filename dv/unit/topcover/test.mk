TESTS += top_cover_walk

TOPCOVER = $(BUILD)/topcover
TOPCOVER_MODEL = $(wildcard dv/model/hoh_model/*.py) dv/tb/truth_table.py

# The run plays the scenario's one-frame 1.4 MHz waveform at every bandwidth and compares no record
# with the model, so the model tracks one slot only.
$(TOPCOVER)/top_cover_walk/truth.txt: $(TOPCOVER_MODEL) $(wildcard dv/tb/*.sv dv/tb/*.svh)
	@mkdir -p $(TOPCOVER)/top_cover_walk
	@rm -f $(TOPCOVER)/top_cover_walk/scenario.json $@
	$(call sim_run,top_cover_walk_scenario,tb_scanner,dv/tb/tb_scanner.f,1,+test=top_cover_walk +run=$(TOPCOVER)/top_cover_walk +seed=1 +scenario_only)
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model waveform $(TOPCOVER)/top_cover_walk/scenario.json $(TOPCOVER)/top_cover_walk
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model track $(TOPCOVER)/top_cover_walk --carrier 0 --slots 1
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model track $(TOPCOVER)/top_cover_walk --carrier 1 --slots 1
	$(PYTHON) dv/tb/truth_table.py $(TOPCOVER)/top_cover_walk

test-top_cover_walk: $(TOPCOVER)/top_cover_walk/truth.txt
	$(call sim_run,top_cover_walk,tb_scanner,dv/tb/tb_scanner.f,1,+test=top_cover_walk +run=$(TOPCOVER)/top_cover_walk +seed=1 +max_cycles=800000)
