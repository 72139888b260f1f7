TOPTEST2 = $(BUILD)/toptest2
TOPTEST2_MODEL = $(wildcard dv/model/hoh_model/*.py) dv/tb/truth_table.py
TOPTEST2_BENCH = $(wildcard dv/tb/*.sv dv/tb/*.svh) dv/unit/toptest2/test.mk

# One scanner run: kind (test or measure), run name, test, seed, watchdog cycles, model slots and
# plusargs. The run's log and verdict are in $(SIM_DIR)/<run name>, its files in $(TOPTEST2)/<run name>.
# TOPTEST2_MODEL0_<run name> and TOPTEST2_MODEL1_<run name> add options to the model of each carrier.
# TOPTEST2_UNMEASURED_<run name> set to 1 also models each cell with its first slot unmeasured.
define toptest2_run
$(TOPTEST2)/$(2)/truth.txt: $(TOPTEST2_MODEL) $(TOPTEST2_BENCH)
	@mkdir -p $(TOPTEST2)/$(2) $(SIM_DIR)/$(2)
	@date +%s > $(SIM_DIR)/$(2)/started
	@rm -f $(TOPTEST2)/$(2)/scenario.json $$@
	$$(call sim_run,$(2)_scenario,tb_scanner,dv/tb/tb_scanner.f,$(4),+test=$(3) +run=$(TOPTEST2)/$(2) +seed=$(4) $(7) +scenario_only)
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model waveform $(TOPTEST2)/$(2)/scenario.json $(TOPTEST2)/$(2)
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model track $(TOPTEST2)/$(2) --carrier 0 --slots $(6) $$(TOPTEST2_MODEL0_$(2))
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model track $(TOPTEST2)/$(2) --carrier 1 --slots $(6) $$(TOPTEST2_MODEL1_$(2))
	$$(if $$(TOPTEST2_UNMEASURED_$(2)),PYTHONPATH=dv/model $(PYTHON) -m hoh_model track $(TOPTEST2)/$(2) --carrier 0 --slots $(6) $$(TOPTEST2_MODEL0_$(2)) --unmeasured 1 --records records_unmeasured)
	$$(if $$(TOPTEST2_UNMEASURED_$(2)),PYTHONPATH=dv/model $(PYTHON) -m hoh_model track $(TOPTEST2)/$(2) --carrier 1 --slots $(6) $$(TOPTEST2_MODEL1_$(2)) --unmeasured 1 --records records_unmeasured)
	$(PYTHON) dv/tb/truth_table.py $(TOPTEST2)/$(2)

$(1)-$(2): $(TOPTEST2)/$(2)/truth.txt
	@mkdir -p $(SIM_DIR)/$(2)
	@test $$< -nt $(SIM_DIR)/$(2)/started || date +%s > $(SIM_DIR)/$(2)/started
	$$(call sim_run,$(2),tb_scanner,dv/tb/tb_scanner.f,$(4),+test=$(3) +run=$(TOPTEST2)/$(2) +seed=$(4) +max_cycles=$(5) $(7))
endef

# per landing: one seed, the fewest slots that show each case
TOPTEST2_TESTS := top_bw_1m4_3m top_bw_5m_10m top_bw_15m_20m top_gap_window top_wrap_pps
TOPTEST2_TESTS += top_load_reset
TESTS += $(TOPTEST2_TESTS)

# The cells of top_gap_window are planted at +0.5 and -0.5 subcarrier per landing, with the checks
# of top_offset_half, which is kept outside CI.
MEASURES += test-top_offset_half

# The full load of top_load_spread with the late loop command of top_late_command, then the soft
# reset of top_soft_reset_load and the disable of top_disable_load, share top_load_reset per
# landing. The separate runs are kept outside CI.
MEASURES += test-top_load_spread test-top_soft_reset_load test-top_disable_load test-top_late_command

$(eval $(call toptest2_run,test,top_bw_1m4_3m,top_bw_1m4_3m,1,3000000,40,+frames=1 +slots=3))
$(eval $(call toptest2_run,test,top_bw_5m_10m,top_bw_5m_10m,1,3000000,40,+frames=1 +slots=3))
$(eval $(call toptest2_run,test,top_bw_15m_20m,top_bw_15m_20m,1,3000000,40,+frames=1 +slots=3))
$(eval $(call toptest2_run,test,top_offset_half,top_offset_half,1,3000000,40,+frames=1 +slots=8))
$(eval $(call toptest2_run,test,top_gap_window,top_gap_window,1,3500000,40,+frames=1 +fault_slot=1 +half_offsets +slots=7))
$(eval $(call toptest2_run,test,top_wrap_pps,top_wrap_pps,1,5000000,40,+frames=2 +slots=23))

# full load for three slots after every cell tracks, with an occupancy window of one slot
$(eval $(call toptest2_run,test,top_load_spread,top_load_spread,1,2000000,20,+frames=1 +no_deadline_drop +slots=3 +fft_window=168960))

# full load with one loop command held past the first window of its slot, up to that slot's record
$(eval $(call toptest2_run,test,top_late_command,top_late_command,1,1200000,20,+frames=1 +no_deadline_drop +slots=4))

# full load for three slots after every cell tracks, with one loop command of carrier 0 held late,
# then carrier 1 soft reset and later disabled
$(eval $(call toptest2_run,test,top_load_reset,top_load_reset,1,4000000,20,+frames=1 +no_deadline_drop +slots=3 +fft_window=168960 +late_command))

# Cells seeded a quarter sample late and 66/65,536 subcarrier off, with table-ready timed to a
# sample index: a TDD cell whose uplink slots must coast, and FDD cells whose first slot ends a few
# samples after the command.
TESTS += top_tdd_coast top_first_record
TOPTEST2_UNMEASURED_top_first_record = 1
$(eval $(call toptest2_run,test,top_tdd_coast,top_tdd_coast,1,3000000,10,+frames=1 +slots=6))
$(eval $(call toptest2_run,test,top_first_record,top_first_record,1,4500000,8,+frames=2 +slots=3))

# one carrier soft reset or disabled under full load
$(eval $(call toptest2_run,test,top_soft_reset_load,top_soft_reset_load,1,2500000,20,+frames=1 +no_deadline_drop))
$(eval $(call toptest2_run,test,top_disable_load,top_disable_load,1,2500000,20,+frames=1 +no_deadline_drop))

# outside CI: two frames of tracking, full load, and seed sets
MEASURES += measure-bw_1m4_3m measure-bw_5m_10m measure-bw_15m_20m
MEASURES += measure-offset_half measure-offset_half_wide measure-gap_window_locked measure-wrap_pps

$(eval $(call toptest2_run,measure,bw_1m4_3m,top_bw_1m4_3m,2,9000000,60,+frames=2))
$(eval $(call toptest2_run,measure,bw_5m_10m,top_bw_5m_10m,2,9000000,60,+frames=2))
$(eval $(call toptest2_run,measure,bw_15m_20m,top_bw_15m_20m,2,9000000,60,+frames=2))
$(eval $(call toptest2_run,measure,offset_half,top_offset_half,2,9000000,60,+frames=2))
$(eval $(call toptest2_run,measure,offset_half_wide,top_offset_half_wide,2,9000000,60,+frames=2))
$(eval $(call toptest2_run,measure,gap_window_locked,top_gap_window,2,9000000,60,+frames=2 +fault_slot=25 +slots=32))
$(eval $(call toptest2_run,measure,wrap_pps,top_wrap_pps,2,9000000,60,+frames=2))

# cells found by search, and the full scanner load
MEASURES += measure-same_root_close measure-mixed_carriers
MEASURES += measure-load_spread_search measure-load_aligned_search measure-load_spread measure-load_aligned
MEASURES += measure-soft_reset_load measure-disable_load

# A TDD cell found by search takes the reset DL_MASK (0x21), which the model is given.
TOPTEST2_MODEL0_mixed_carriers = --mask 0x21
TOPTEST2_MODEL0_top_mixed_carriers = --mask 0x21

$(eval $(call toptest2_run,measure,same_root_close,top_same_root_close,1,16000000,60,+frames=4))
$(eval $(call toptest2_run,measure,mixed_carriers,top_mixed_carriers,1,16000000,80,+frames=4))

# The same up to the first records of the confirmed cells. Search and confirmation at 20 MHz take
# 6 to 10 million cycles, too long for make test.
MEASURES += test-top_same_root_close test-top_mixed_carriers
$(eval $(call toptest2_run,test,top_same_root_close,top_same_root_close,1,11000000,40,+frames=3 +slots=2))
$(eval $(call toptest2_run,test,top_mixed_carriers,top_mixed_carriers,1,11000000,40,+frames=3 +slots=2))

# The searched cells up to four slots after every cell tracks, with a one-slot occupancy window.
# The search sums eight half-frames, so the first peak list comes after four frames.
MEASURES += test-top_load_aligned_search test-top_load_spread_search
$(eval $(call toptest2_run,test,top_load_aligned_search,top_load_aligned_search,1,22000000,120,+frames=6 +no_deadline_drop +slots=4 +fft_window=168960))
$(eval $(call toptest2_run,test,top_load_spread_search,top_load_spread_search,1,22000000,120,+frames=6 +no_deadline_drop +slots=4 +fft_window=168960))

$(eval $(call toptest2_run,measure,load_spread_search,top_load_spread_search,1,30000000,160,+frames=8 +no_deadline_drop))
$(eval $(call toptest2_run,measure,load_aligned_search,top_load_aligned_search,1,30000000,160,+frames=8 +no_deadline_drop))
$(eval $(call toptest2_run,measure,load_spread,top_load_spread,1,12000000,60,+frames=3 +no_deadline_drop))
$(eval $(call toptest2_run,measure,load_aligned,top_load_aligned,1,12000000,60,+frames=3 +no_deadline_drop))
$(eval $(call toptest2_run,measure,soft_reset_load,top_soft_reset_load,1,12000000,60,+frames=3 +no_deadline_drop +slots=40))
$(eval $(call toptest2_run,measure,disable_load,top_disable_load,1,12000000,60,+frames=3 +no_deadline_drop +slots=40))
