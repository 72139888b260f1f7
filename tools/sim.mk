SIM_RANDOM_START_MODULE ?=
SIM_START_OPTIONS = $(if $(SIM_RANDOM_START),--two-state=random:$(SIM_RANDOM_START) --two-state-module $(SIM_RANDOM_START_MODULE))

# one simulation thread a run, because make runs the tests side by side on every core
SIM_THREADS ?= 1

# The compile step runs alone first, so that a design that does not build is told apart from a
# failing test.
define sim_run_poppy
	@mkdir -p $(SIM_DIR)/$(1)
	@rm -f $(SIM_DIR)/$(1)/verdict $(SIM_DIR)/$(1)/cpu
	@echo "sim $(1)"
	@date +%s > $(SIM_DIR)/$(1)/sim_started
	@$(call sim_cpu,$(1)) poppy sim --lint-only -f $(3) --top $(2) $(SIM_START_OPTIONS) > $(SIM_DIR)/$(1)/sim.log 2>&1 \
	  || { echo build-error > $(SIM_DIR)/$(1)/verdict; echo "$(1): build error, see $(SIM_DIR)/$(1)/sim.log"; exit 1; }
	@status=0; $(call sim_cpu,$(1)) timeout $(SIM_TIMEOUT) poppy sim --threads $(SIM_THREADS) -f $(3) --top $(2) --seed $(4) $(SIM_START_OPTIONS) $(SIM_PLUSARGS) $(5) \
	  >> $(SIM_DIR)/$(1)/sim.log 2>&1 || status=$$?; \
	  $(call sim_verdict,$(1),$$status,^(ERROR|FATAL):|^poppy: error)
endef

sim_run = $(if $(filter verilator,$(call sim_tool,$(1),$(2))),$(call sim_run_verilator,$(1),$(2),$(3),$(4),$(5)),$(call sim_run_poppy,$(1),$(2),$(3),$(4),$(5)))
