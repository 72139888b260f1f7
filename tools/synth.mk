# synthesis at the slow ASAP7 corner, of one unit or of a shipped build
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS = $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS = $(foreach model,$(shell cat rtl/macros/files.f),$(ASAP7_LIB_DIR)/$(basename $(notdir $(model))).lib)
SYNTH_SDC = syn/hoh_ofdmrx.sdc
SYNTH_THREADS ?= 4
# the effort of every unit's synthesis for its layout as well
SYNTH_EFFORT ?= medium
# periods in ps of a unit's run, to synthesize for and to report and pass at: - keeps the period
# of the constraints, and no second timing
SYNTH_PERIOD ?= -
SYNTH_CHECK_PERIOD ?= -
# Whole builds and the run over every unit are synthesized for a clock a tenth short of the real
# one, which leaves room for wires that the estimate misses. A build passes at the real clock, and
# the run over every unit requires the short one.
SYNTH_UNIT_PERIOD ?= 2659
SYNTH_REAL_PERIOD ?= 2959
SYNTH_BUILD_PERIOD ?= $(SYNTH_UNIT_PERIOD)
SYNTH_UNITS ?= hoh_capture_ram hoh_carrier_state hoh_cell_ctrl hoh_chan_est hoh_cp_corr \
  hoh_cycle_count hoh_equalizer hoh_fft hoh_fft_in_mux hoh_ingress hoh_measure_link hoh_post_fft \
  hoh_pss_gen hoh_pss_search hoh_regs hoh_report_dma hoh_reset_sync hoh_scheduler_link \
  hoh_search_decim hoh_sss_detect hoh_sync_2ff hoh_timebase hoh_track_loop hoh_window_reader \
  hoh_window_sched
# instances whose own cells are not a unit in the figures by unit
SYNTH_WRAPPERS = u_core,u_carrier,u_control,u_windows,u_measure

# the shared package, the leaf library and the group that holds the unit
SYNTH_UNIT_LIST = $(firstword $(shell grep -l '/$(UNIT)\.sv' rtl/*/files.f 2>/dev/null))
# packages that a group imports from another group
SYNTH_IMPORTS_rtl/ctrl/files.f = rtl/sched/hoh_sched_pkg.sv
SYNTH_IMPORTS_rtl/est/files.f = rtl/sched/hoh_sched_pkg.sv
SYNTH_IMPORTS_rtl/eq/files.f = rtl/sched/hoh_sched_pkg.sv rtl/est/hoh_chan_pkg.sv
# a top reads the whole shipped build, whose list already holds every group
SYNTH_BUILD_LIST_rtl/top/files.f = rtl/hoh_scanner.f
SYNTH_SOURCES = $(if $(SYNTH_BUILD_LIST_$(SYNTH_UNIT_LIST)),'-f $(SYNTH_BUILD_LIST_$(SYNTH_UNIT_LIST))', \
  rtl/pkg/hoh_pkg.sv '-f rtl/lib/files.f' $(SYNTH_IMPORTS_$(SYNTH_UNIT_LIST)) \
  $(if $(filter rtl/lib/files.f,$(SYNTH_UNIT_LIST)),,'-f $(SYNTH_UNIT_LIST)'))

# top, sources (words of a file list), output folder, period to synthesize for, period to pass
# at; fails if the clock is missed
define synth_run
	@mkdir -p $(3)
	@printf '%s\n' $(2) > $(3)/sources.f
	@echo "gatesyn tools/synth.tcl $(1), log in $(3)/synth.log"
	@status=0; gatesyn tools/synth.tcl $(1) $(3)/sources.f $(SYNTH_SDC) $(3) $(SYNTH_THREADS) \
	  $(SYNTH_EFFORT) $(SYNTH_WRAPPERS) $(4) $(5) $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS) > $(3)/synth.log 2>&1 || status=$$?; \
	  grep -E '^(worst slack|tns|area) ' $(3)/synth.log; \
	  awk '/^unit /{table=1} table&&(/^$$/||/^timing:/){table=0} table' $(3)/synth.log; \
	  grep '^timing:' $(3)/synth.log; \
	  if [ $$status -ne 0 ]; then grep -q '^timing: missed' $(3)/synth.log || tail -40 $(3)/synth.log; \
	  echo "synthesis of $(1) failed, see $(3)/synth.log"; exit 1; fi
endef

.PHONY: synth synth-unit
synth: $(addprefix synth-build-,$(SHIPPED_BUILDS))

synth-build-%: rtl/hoh_%.f
	$(call synth_run,hoh_$*_top,'-f $<',$(BUILD)/synth/hoh_$*_top,$(SYNTH_BUILD_PERIOD),$(SYNTH_REAL_PERIOD))

# one unit with UNIT=<module>, else every unit one after another, one line each
ifneq ($(UNIT),)
synth-unit:
	@test -n "$(SYNTH_UNIT_LIST)" || { echo "no files.f lists $(UNIT).sv"; exit 1; }
	$(call synth_run,$(UNIT),$(SYNTH_SOURCES),$(BUILD)/synth/$(UNIT),$(SYNTH_PERIOD),$(SYNTH_CHECK_PERIOD))
else
synth-unit:
	@mkdir -p $(BUILD)/synth
	@printf '%-20s %10s %10s %10s %12s\n' unit 'slack at' 'slack at' cells 'area (um2)'
	@printf '%-20s %10s %10s\n' '' '$(SYNTH_UNIT_PERIOD) ps' '$(SYNTH_REAL_PERIOD) ps'
	@failed=0; for unit in $(SYNTH_UNITS); do \
	  rm -f $(BUILD)/synth/$$unit/synth.log; \
	  $(MAKE) --no-print-directory synth-unit UNIT=$$unit SYNTH_PERIOD=$(SYNTH_UNIT_PERIOD) \
	    SYNTH_CHECK_PERIOD=$(SYNTH_REAL_PERIOD) > $(BUILD)/synth/$$unit.out 2>&1 || failed=1; \
	  line=$$(sed -n 's/^unit line: //p' $(BUILD)/synth/$$unit/synth.log 2>/dev/null); \
	  if [ -n "$$line" ]; then echo "$$line"; echo "$$line" | awk '$$2 < 0 {exit 1}' || failed=1; \
	  else echo "$$unit: no result, see $(BUILD)/synth/$$unit.out"; failed=1; fi; \
	done; \
	if [ $$failed -ne 0 ]; then echo "synth-unit: a unit misses $(SYNTH_UNIT_PERIOD) ps or did not run"; exit 1; fi
endif
