# layout of one unit at a time under OpenROAD-flow-scripts, with laypnr as its OpenROAD and the
# unit's own gatesyn netlist in place of the flow's synthesis
PNR_CONFIG = $(abspath syn/config.mk)
PNR_CORES ?= 2
# no to lay out the netlist of the last synthesis again
PNR_SYNTH ?= yes
# medium effort, as for the synthesis figures of every unit alone
PNR_SYNTH_EFFORT ?= medium
PNR_EXE ?= $(shell command -v laypnr)
# every unit of synthesis and the interrupt block, largest first by cells in synthesis
PNR_UNITS ?= hoh_sss_detect hoh_chan_est hoh_equalizer hoh_fft hoh_cell_ctrl hoh_pss_search \
  hoh_cp_corr hoh_window_sched hoh_pss_gen hoh_post_fft hoh_window_reader hoh_search_decim \
  hoh_regs hoh_track_loop hoh_report_dma hoh_capture_ram hoh_timebase hoh_ingress \
  hoh_fft_in_mux hoh_scheduler_link hoh_irq hoh_carrier_state hoh_cycle_count hoh_measure_link \
  hoh_reset_sync hoh_sync_2ff
PNR_HOME = $(abspath $(BUILD)/pnr/$(UNIT))
PNR_RESULTS = $(PNR_HOME)/results/asap7/$(UNIT)/base
PNR_NETLIST = $(abspath $(BUILD)/synth/$(UNIT)/$(UNIT).v)
PNR_EQ = $(PNR_HOME)/eq
PNR_STAGES = $(abspath $(BUILD)/synth/$(UNIT)/stages)
PNR_EQ_WALL ?= 1800
PNR_EQ_LIBS = $(subst $(space),$(comma) ,$(foreach lib,$(SYNTH_CELL_LIBS),'$(lib)'))
PNR_MACRO_BOXES = $(foreach model,$(shell cat rtl/macros/files.f),--blackbox $(basename $(notdir $(model))))
empty :=
space := $(empty) $(empty)
comma := ,

# The netlist and constraints are put where the flow's synthesis would leave them, and make is
# told they are old (-o), so that no stage reruns synthesis.
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
  WORK_HOME=$(PNR_HOME) UNIT=$(UNIT) OPENROAD_EXE=$(PNR_EXE) SYNTH_NETLIST_FILES=$(PNR_NETLIST) \
  NUM_CORES=$(PNR_CORES) -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

.PHONY: pnr pnr-unit pnr-equivalence pnr-table pnr-rtl-check pnr-rtl-sources gate-smoke-scanner
ifneq ($(UNIT),)
pnr-unit:
	@test -x "$(PNR_EXE)" || { echo "laypnr is not on the path"; exit 1; }
	@if [ "$(PNR_SYNTH)" = yes ]; then rm -rf $(PNR_STAGES); \
	  SYNTH_STAGES=$(PNR_STAGES) $(MAKE) --no-print-directory synth-unit UNIT=$(UNIT) \
	    SYNTH_EFFORT=$(PNR_SYNTH_EFFORT) || \
	  grep -q '^timing: missed' $(BUILD)/synth/$(UNIT)/synth.log || exit 1; \
	  { git rev-parse --short HEAD; git diff --quiet HEAD -- rtl || echo "+"; } | tr -d '\n' \
	  > $(BUILD)/synth/$(UNIT)/rtl_commit; fi
	@test -f $(PNR_NETLIST) || { echo "no netlist of $(UNIT)"; exit 1; }
	@rm -rf $(PNR_HOME)
	@mkdir -p $(PNR_RESULTS)
	@cp $(BUILD)/synth/$(UNIT)/rtl_commit $(PNR_HOME)/rtl_commit 2>/dev/null || true
	@cp $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	@cp $(SYNTH_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	@echo "layout of $(UNIT), log in $(PNR_HOME)/flow.log"
	@$(PNR_FLOW) finish > $(PNR_HOME)/flow.log 2>&1 || { tail -30 $(PNR_HOME)/flow.log; \
	  echo "layout of $(UNIT) failed"; exit 1; }
	@$(MAKE) --no-print-directory pnr-equivalence UNIT=$(UNIT)
	@$(PYTHON) tools/pnr_table.py $(abspath $(BUILD)/pnr) $(UNIT)

# The routed netlist against the reference of the unit's RTL, macros compared at their pins and
# known only from the reference's boxes, because their Liberty views would shadow the boxes.
# Registers are not paired by name, so the claim is one way (mode replace), and the inner stages
# of the unit's synthesis guide the search. The boxes are added to every stage, which names the
# macros without defining them. Where the reference holds an x, the netlist may give
# any value there (golden_x dont_care).
pnr-equivalence:
	@rm -rf $(PNR_EQ) && mkdir -p $(PNR_EQ)/in
	@cp $(PNR_RESULTS)/6_final.v $(PNR_EQ)/in/net.v
	@if [ -d $(PNR_STAGES) ]; then cp -r $(PNR_STAGES) $(PNR_EQ)/in/stages; fi
	@gatesyn ref --top $(UNIT) -o $(PNR_EQ)/in/ref.v --findings $(PNR_EQ)/findings.txt \
	  $(PNR_MACRO_BOXES) $(subst ',,$(shell cat $(BUILD)/synth/$(UNIT)/sources.f)) -f rtl/macros/files.f \
	  > $(PNR_EQ)/ref.log 2>&1 || { tail -20 $(PNR_EQ)/ref.log; exit 1; }
	@for stage in $(PNR_EQ)/in/stages/*.v; do test -f $$stage && cat $(PNR_EQ)/in/ref.v.boxes >> $$stage; done; true
	@{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(UNIT)'"; \
	  echo "verilog_design2_top: '$(UNIT)'"; \
	  echo "liberty_files: [$(PNR_EQ_LIBS)]"; \
	  echo "clock: ['clk']"; \
	  echo "mode: replace"; \
	  if grep -qE '^(x|undriven|full_case|parallel_case) ' $(PNR_EQ)/findings.txt; then \
	    echo "golden_x: dont_care"; else echo "golden_x: free"; fi; \
	  echo "coarse_cells: true"; \
	  if [ -d $(PNR_EQ)/in/stages ]; then echo "hints: ['in/stages']"; fi; \
	  echo "budget_wall_s: $(PNR_EQ_WALL)"; \
	  echo "log_file: 'eq.log'"; } > $(PNR_EQ)/job.yaml
	@cd $(PNR_EQ) && eqcheck --config job.yaml > eqcheck.out 2>&1; \
	  grep -h 'Verdict:' $(PNR_EQ)/eq.log | cut -c1-200
else
pnr-unit:
	@echo "pnr-unit needs UNIT=<module>"; exit 1
endif

# every unit, one layout at a time, then the table over all of them, the synthesized builds
# through reset and the scanner's netlist through top_smoke
pnr:
	@failed=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || failed=1; \
	done; \
	$(PYTHON) tools/pnr_table.py $(abspath $(BUILD)/pnr) $(PNR_UNITS) || failed=1; \
	for build in $(SHIPPED_BUILDS); do \
	  $(MAKE) --no-print-directory gate-reset-$$build || failed=1; \
	done; \
	$(MAKE) --no-print-directory gate-smoke-scanner || failed=1; \
	test $$failed -eq 0

pnr-table:
	@$(PYTHON) tools/pnr_table.py $(abspath $(BUILD)/pnr) $(or $(UNIT),$(PNR_UNITS))

# Every row of the layout table against the tree: the reference that the proof of each row read,
# written again from the rtl folder of the row's commit and from the tree, must be the same.
pnr-rtl-check:
	@$(PYTHON) tools/pnr_rtl_check.py doc/timing.rst $(BUILD)/pnr-rtl

pnr-rtl-sources:
	@echo $(subst ',,$(SYNTH_SOURCES))

# The synthesized netlist of a shipped build (make synth-build-<build>) with the kit's cell models
# and the macros' own models, in the simulator from unknown values. Timing checks are off because
# the netlist carries no delays.
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_MODELS = $(sort $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_*.v)) $(GATE_CELL_DIR)/empty.v
GATE_NETLIST = $(BUILD)/synth/hoh_$(1)_top/hoh_$(1)_top.v
GATE_DEFINES_receiver = +define+HOH_GATE_RECEIVER

gate-reset-%:
	@test -f $(call GATE_NETLIST,$*) || { echo "no netlist of the $* build, run make synth-build-$*"; exit 1; }
	@test -n "$(GATE_CELL_MODELS)" || { echo "no cell models in $(GATE_CELL_DIR)"; exit 1; }
	@mkdir -p $(BUILD)/gate
	@printf '%s\n' -nospecify $(GATE_DEFINES_$*) $(GATE_CELL_MODELS) $(call GATE_NETLIST,$*) \
	  -f rtl/macros/files.f dv/tb/hoh_axil_if.sv dv/tb/hoh_axi_wr_if.sv dv/gate/tb_gate_reset.sv \
	  > $(BUILD)/gate/$*.f
	$(call sim_run,gate_reset_$*,tb_gate_reset,$(BUILD)/gate/$*.f,1,)

# top_smoke on the scanner's netlist, without the monitors that read RTL signals. The carrier is
# fed for 429 beats instead of 5,000, the shortest run whose pps edge, at three fifths of the
# beats, still falls past the index carry at beat 256.
GATE_SMOKE_BEATS ?= 429

gate-smoke-scanner:
	@test -f $(call GATE_NETLIST,scanner) || { echo "no netlist of the scanner build, run make synth-build-scanner"; exit 1; }
	@test -n "$(GATE_CELL_MODELS)" || { echo "no cell models in $(GATE_CELL_DIR)"; exit 1; }
	@mkdir -p $(BUILD)/gate
	@printf '%s\n' -nospecify +define+HOH_GATE_NETLIST $(GATE_CELL_MODELS) $(call GATE_NETLIST,scanner) \
	  -f rtl/macros/files.f dv/tb/hoh_axil_if.sv dv/tb/hoh_axi_wr_if.sv dv/unit/top/tb_top_smoke.sv \
	  > $(BUILD)/gate/smoke_scanner.f
	$(call sim_run,gate_smoke_scanner,tb_top_smoke,$(BUILD)/gate/smoke_scanner.f,1,+beats=$(GATE_SMOKE_BEATS))
