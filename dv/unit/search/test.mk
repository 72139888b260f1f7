SEARCH_CASES := decim_response pss_gen_replicas pss_planted noise_only \
  dr7_invalid_first_half_frame soft_reset pss_wrap pss_side_peaks pss_band

TESTS += $(addprefix search_,$(SEARCH_CASES))
LINT_TOPS += hoh_search_decim hoh_pss_gen hoh_pss_search

SEARCH_VECTORS = $(BUILD)/search
SEARCH_SCRIPTS = dv/unit/search/search_model.py dv/unit/search/search_vectors.py dv/unit/search/gen_search_tables.py

$(SEARCH_VECTORS)/decim_tones.txt: dv/unit/search/decim_vectors.py dv/unit/search/gen_search_tables.py
	$(PYTHON) dv/unit/search/decim_vectors.py $(SEARCH_VECTORS)

$(SEARCH_VECTORS)/pss_gen_expected.txt: dv/unit/search/pss_gen_vectors.py dv/unit/search/search_model.py
	$(PYTHON) dv/unit/search/pss_gen_vectors.py $(SEARCH_VECTORS)

$(SEARCH_VECTORS)/search_pss_planted_config.txt: $(SEARCH_SCRIPTS)
	$(PYTHON) dv/unit/search/search_vectors.py pss_planted $(SEARCH_VECTORS) 11

$(SEARCH_VECTORS)/search_noise_only_config.txt: $(SEARCH_SCRIPTS)
	$(PYTHON) dv/unit/search/search_vectors.py noise_only $(SEARCH_VECTORS) 12

$(SEARCH_VECTORS)/search_dr7_invalid_first_half_frame_config.txt: $(SEARCH_SCRIPTS)
	$(PYTHON) dv/unit/search/search_vectors.py dr7_invalid_first_half_frame $(SEARCH_VECTORS) 13

$(SEARCH_VECTORS)/search_pss_wrap_config.txt: $(SEARCH_SCRIPTS)
	$(PYTHON) dv/unit/search/search_vectors.py pss_wrap $(SEARCH_VECTORS) 14

$(SEARCH_VECTORS)/search_pss_side_peaks_config.txt: $(SEARCH_SCRIPTS)
	$(PYTHON) dv/unit/search/search_vectors.py pss_side_peaks $(SEARCH_VECTORS) 21

$(SEARCH_VECTORS)/search_pss_band_config.txt: $(SEARCH_SCRIPTS)
	$(PYTHON) dv/unit/search/search_vectors.py pss_band $(SEARCH_VECTORS) 22

test-search_decim_response: $(SEARCH_VECTORS)/decim_tones.txt
	$(call sim_run,search_decim_response,tb_hoh_search_decim,dv/unit/search/tb.f,1,+vectors=$(SEARCH_VECTORS)/decim_tones.txt)

test-search_pss_gen_replicas: $(SEARCH_VECTORS)/pss_gen_expected.txt
	$(call sim_run,search_pss_gen_replicas,tb_hoh_pss_gen,dv/unit/search/tb.f,2,+vectors=$(SEARCH_VECTORS)/pss_gen_expected.txt)

test-search_pss_planted: $(SEARCH_VECTORS)/search_pss_planted_config.txt
	$(call sim_run,search_pss_planted,tb_hoh_pss_search,dv/unit/search/tb.f,3,+prefix=$(SEARCH_VECTORS)/search_pss_planted)

test-search_noise_only: $(SEARCH_VECTORS)/search_noise_only_config.txt
	$(call sim_run,search_noise_only,tb_hoh_pss_search,dv/unit/search/tb.f,4,+prefix=$(SEARCH_VECTORS)/search_noise_only)

test-search_dr7_invalid_first_half_frame: $(SEARCH_VECTORS)/search_dr7_invalid_first_half_frame_config.txt
	$(call sim_run,search_dr7_invalid_first_half_frame,tb_hoh_pss_search,dv/unit/search/tb.f,5,+prefix=$(SEARCH_VECTORS)/search_dr7_invalid_first_half_frame)

test-search_soft_reset: $(SEARCH_VECTORS)/search_pss_planted_config.txt
	$(call sim_run,search_soft_reset,tb_hoh_pss_search,dv/unit/search/tb.f,6,+prefix=$(SEARCH_VECTORS)/search_pss_planted +pre_samples=12000)

test-search_pss_wrap: $(SEARCH_VECTORS)/search_pss_wrap_config.txt
	$(call sim_run,search_pss_wrap,tb_hoh_pss_search,dv/unit/search/tb.f,7,+prefix=$(SEARCH_VECTORS)/search_pss_wrap)

test-search_pss_side_peaks: $(SEARCH_VECTORS)/search_pss_side_peaks_config.txt
	$(call sim_run,search_pss_side_peaks,tb_hoh_pss_search,dv/unit/search/tb.f,8,+prefix=$(SEARCH_VECTORS)/search_pss_side_peaks)

test-search_pss_band: $(SEARCH_VECTORS)/search_pss_band_config.txt
	$(call sim_run,search_pss_band,tb_hoh_pss_search,dv/unit/search/tb.f,9,+prefix=$(SEARCH_VECTORS)/search_pss_band)

# Outside CI: the noise-only maxima and the sums of the listed cases at the reset search settings,
# from the reference model alone
MEASURES += measure-search_levels

measure-search_levels:
	@mkdir -p $(SIM_DIR)/search_levels
	@rm -f $(SIM_DIR)/search_levels/verdict
	@date +%s > $(SIM_DIR)/search_levels/started
	@status=0; $(PYTHON) dv/model/probes.py search > $(SIM_DIR)/search_levels/sim.log 2>&1 || status=$$?; \
	  $(call sim_verdict,search_levels,$$status,^(ERROR|FATAL):)
