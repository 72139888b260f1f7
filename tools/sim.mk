SIM_RANDOM_START_MODULE ?=
SIM_START_OPTIONS = $(if $(SIM_RANDOM_START),--two-state=random:$(SIM_RANDOM_START) --two-state-module $(SIM_RANDOM_START_MODULE))

# one simulation thread a run, because make runs the tests side by side on every core
SIM_THREADS ?= 1

# One build thread too: the simulator otherwise builds on every core, which a top-level run paid
# for with about 17 CPU seconds more on a machine already running a test a core.
SIM_BUILD_THREADS ?= 1

# One call compiles and runs. The simulator writes "refused" as the first word of its status
# file when the design does not build, so that a build error is told apart from a failing test
# without a compile pass of its own.
define sim_run_poppy
	@mkdir -p $(SIM_DIR)/$(1)
	@rm -f $(SIM_DIR)/$(1)/verdict $(SIM_DIR)/$(1)/cpu $(SIM_DIR)/$(1)/status
	@echo "sim $(1)"
	@date +%s > $(SIM_DIR)/$(1)/sim_started
	@status=0; $(call sim_cpu,$(1)) timeout $(SIM_TIMEOUT) poppy sim --threads $(SIM_THREADS) --build-threads $(SIM_BUILD_THREADS) --status $(SIM_DIR)/$(1)/status \
	  -f $(3) --top $(2) --seed $(4) $(SIM_START_OPTIONS) $(SIM_PLUSARGS) $(5) > $(SIM_DIR)/$(1)/sim.log 2>&1 || status=$$?; \
	  if [ "$$(cut -d' ' -f1 $(SIM_DIR)/$(1)/status 2>/dev/null | head -1)" = refused ]; then \
	    echo build-error > $(SIM_DIR)/$(1)/verdict; echo "$(1): build error, see $(SIM_DIR)/$(1)/sim.log"; exit 1; fi; \
	  $(call sim_verdict,$(1),$$status,^(ERROR|FATAL):|^poppy: error)
endef

sim_run = $(if $(filter verilator,$(call sim_tool,$(1),$(2))),$(call sim_run_verilator,$(1),$(2),$(3),$(4),$(5)),$(call sim_run_poppy,$(1),$(2),$(call scenario_list,$(1),$(3)),$(4),$(5)))
