TARGETS = $(BUILD)/targets
TARGETS_INPUTS = $(wildcard dv/model/hoh_model/*.py dv/tb/*.sv dv/tb/*.svh) dv/tb/truth_table.py dv/unit/targets/test.mk

# One run of a target: kind (test or measure), run name, test, seed, watchdog cycles, frames and
# further plusargs. The model tracks every slot of the waveform.
define target_run
$(TARGETS)/$(2)/truth.txt: $(TARGETS_INPUTS)
	@mkdir -p $(TARGETS)/$(2) $(SIM_DIR)/$(2)
	@date +%s > $(SIM_DIR)/$(2)/started
	@rm -f $(TARGETS)/$(2)/scenario.json $$@
	$$(call sim_run,$(2)_scenario,tb_scanner,dv/tb/tb_scanner.f,$(4),+test=$(3) +run=$(TARGETS)/$(2) +seed=$(4) +frames=$(6) $(7) +scenario_only)
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model waveform $(TARGETS)/$(2)/scenario.json $(TARGETS)/$(2)
	for carrier in 0 1; do \
	  PYTHONPATH=dv/model $(PYTHON) -m hoh_model track $(TARGETS)/$(2) --carrier $$$$carrier --slots $$$$((20 * $(6))) || exit 1; \
	done
	$(PYTHON) dv/tb/truth_table.py $(TARGETS)/$(2)

$(1)-$(2): $(TARGETS)/$(2)/truth.txt
	@test $$< -nt $(SIM_DIR)/$(2)/started || date +%s > $(SIM_DIR)/$(2)/started
	$$(call sim_run,$(2),tb_scanner,$$(SCANNER_RUN_LIST),$(4),+test=$(3) +run=$(TARGETS)/$(2) +seed=$(4) +max_cycles=$(5) +frames=$(6) $(7))
endef

# Per landing: the first records after lock of the measured scenarios, and one cold-search run
# with the trial of seed 1 on carrier 0, answered after the next search cycle, and a noise run on
# carrier 1. The timing run holds the single path on carrier 0 and the three paths on carrier 1.
# The trial pair and the noise pair run in make measure, in measure-target_cold.
TARGET_TESTS := top_target_timing top_target_freq top_cold_search
TESTS += $(TARGET_TESTS)

$(eval $(call target_run,test,top_target_timing,top_target_timing,2,7000000,3,+after_lock=3 +spread1=3.3))
$(eval $(call target_run,test,top_target_freq,top_target_freq,2,6000000,3,+after_lock=3 +offset0=563 +offset1=-563))

# The single-path timing cell on carrier 0 and the 1.4 MHz frequency cell on carrier 1, each at
# the SNR of its own target, in one run that could stand for the two above.
MEASURES += test-top_target_pair
$(eval $(call target_run,test,top_target_pair,top_target_pair,2,7000000,2,+after_lock=3 +offset1=-563))

$(eval $(call target_run,test,top_cold_search,top_cold_search,1,11000000,3,+kinds=TN))
$(eval $(call target_run,test,top_target_acquisition,top_target_cold,1,10000000,3,+kinds=TT +good_wanted=2))
$(eval $(call target_run,test,top_target_false_cells,top_target_cold,1,7000000,2,+kinds=NN))

# Outside CI: the timing figures pool 30 records after lock from each carrier's cell, 60 in all.
MEASURES += measure-target_timing measure-target_multipath
MEASURES += measure-target_freq_ends measure-target_freq_swapped measure-target_freq_half
MEASURES += measure-target_cold
MEASURES += measure-target_spread_short measure-target_spread_middle measure-target_spread_long

$(eval $(call target_run,measure,target_timing,top_target_timing,2,11000000,3,+after_lock=30))
$(eval $(call target_run,measure,target_multipath,top_target_timing,2,11000000,3,+after_lock=30 +spread0=3.3 +spread1=3.3))
$(eval $(call target_run,measure,target_freq_ends,top_target_freq,2,11000000,3,+after_lock=30 +offset0=563 +offset1=-563))
$(eval $(call target_run,measure,target_freq_swapped,top_target_freq,3,11000000,3,+after_lock=30 +offset0=-563 +offset1=563))
$(eval $(call target_run,measure,target_freq_half,top_target_freq,4,11000000,3,+after_lock=30 +offset0=384 +offset1=-128))
$(eval $(call target_run,measure,target_spread_short,top_target_timing,3,8000000,2,+after_lock=10 +reported_only +spread0=1.7 +spread1=2.5))
$(eval $(call target_run,measure,target_spread_middle,top_target_timing,4,8000000,2,+after_lock=10 +reported_only +spread0=4.1 +spread1=4.9))
$(eval $(call target_run,measure,target_spread_long,top_target_timing,5,8000000,2,+after_lock=10 +reported_only +spread0=5.7 +spread1=6.5))

# Each further cold-search run holds one acquisition trial on carrier 0 and one noise run on
# carrier 1. The runs go first, each in its own folder, and their figures are then summed into
# one acquisition and one false-cell figure. A run that printed no figure counts as a miss.
TARGET_COLD_SEEDS := 2 3 4 5 6 7
TARGET_COLD_RUNS := test-top_target_acquisition test-top_target_false_cells $(addprefix measure-target_cold_,$(TARGET_COLD_SEEDS))
TARGET_COLD_LOGS := $(foreach run,$(TARGET_COLD_RUNS),$(SIM_DIR)/$(subst test-,,$(subst measure-,,$(run)))/sim.log)
$(foreach seed,$(TARGET_COLD_SEEDS),$(eval $(call target_run,measure,target_cold_$(seed),top_target_cold,$(seed),10000000,3,+kinds=TN)))

# Carrier 0's trial of the seed-1 pair with noise on carrier 1, to tell a fault of that trial from
# one of two confirmations on both carriers at once. It is not one of the eight trials above.
MEASURES += measure-target_cold_1
$(eval $(call target_run,measure,target_cold_1,top_target_cold,1,10000000,3,+kinds=TN))

measure-target_cold:
	@mkdir -p $(SIM_DIR)/target_cold
	@date +%s > $(SIM_DIR)/target_cold/started
	-@$(MAKE) --no-print-directory -k $(TARGET_COLD_RUNS)
	@cat $(TARGET_COLD_LOGS) 2>/dev/null | grep '^FIGURE ' > $(SIM_DIR)/target_cold/sim.log; \
	awk '/^FIGURE acquisition trial/ { trials++; if (/: correct,/) good++ } \
	     /^FIGURE false cells/ { runs++; split($$0, part, ": "); split(part[2], words, " "); found += words[1] } \
	     END { printf "FIGURE acquisition at 1.4 MHz and 0 dB: %d of %d trials correct within 25 ms (requirement at least 7 of 8)\n", good, trials; \
	           printf "FIGURE false cells on noise at 1.4 MHz: %d over %d runs of 20 ms (requirement at most 1 over 8)\n", found, runs; \
	           if (trials >= 8 && good >= trials - 1 && runs >= 8 && found <= 1) print "TEST PASSED" }' \
	  $(SIM_DIR)/target_cold/sim.log >> $(SIM_DIR)/target_cold/sim.log; \
	if grep -qx 'TEST PASSED' $(SIM_DIR)/target_cold/sim.log; then echo pass > $(SIM_DIR)/target_cold/verdict; \
	else echo fail > $(SIM_DIR)/target_cold/verdict; fi
