# synthesis of one unit at the slow ASAP7 corner
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS = $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS = $(foreach model,$(shell cat rtl/macros/files.f),$(ASAP7_LIB_DIR)/$(basename $(notdir $(model))).lib)
SYNTH_DIR = $(BUILD)/synth/$(UNIT)
# the shared package, the leaf library and the group that holds the unit
SYNTH_UNIT_LIST = $(firstword $(shell grep -l '/$(UNIT)\.sv' rtl/*/files.f 2>/dev/null))
# packages that a group imports from another group
SYNTH_IMPORTS_rtl/ctrl/files.f = rtl/sched/hoh_sched_pkg.sv
# a top reads the whole shipped build, whose list already holds every group
SYNTH_BUILD_LIST_rtl/top/files.f = rtl/hoh_scanner.f
SYNTH_SOURCES = $(if $(SYNTH_BUILD_LIST_$(SYNTH_UNIT_LIST)),'-f $(SYNTH_BUILD_LIST_$(SYNTH_UNIT_LIST))', \
  rtl/pkg/hoh_pkg.sv '-f rtl/lib/files.f' $(SYNTH_IMPORTS_$(SYNTH_UNIT_LIST)) \
  $(if $(filter rtl/lib/files.f,$(SYNTH_UNIT_LIST)),,'-f $(SYNTH_UNIT_LIST)'))

.PHONY: synth-unit
synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit needs UNIT=<module>"; exit 1; }
	@test -n "$(SYNTH_UNIT_LIST)" || { echo "no files.f lists $(UNIT).sv"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	@printf '%s\n' $(SYNTH_SOURCES) > $(SYNTH_DIR)/sources.f
	gatesyn tools/synth_unit.tcl $(UNIT) $(SYNTH_DIR)/sources.f syn/hoh_unit.sdc $(SYNTH_DIR) \
	  $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS) > $(SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -40 $(SYNTH_DIR)/synth.log; exit 1; }
	@grep -iE "worst|slack|area|cells" $(SYNTH_DIR)/synth.log | head -20
