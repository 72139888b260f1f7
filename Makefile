PYTHON ?= python3
BUILD ?= build
JOBS ?= $(shell nproc)
SIM_DIR = $(BUILD)/$(if $(filter verilator,$(SIMULATOR)),vsim,sim)

# Every test runs in the main simulator by default. TOP_SIMULATOR=verilator runs the top-level
# benches in Verilator, which is 5 to 40 % faster a cycle there but adds a build of about nine
# CPU-minutes a bench (doc/test_plan.rst, Simulator speed). SIMULATOR=verilator runs every test in
# Verilator, and SIMULATOR_<test> sets one test's simulator, its scenario pass included.
# Arguments: run, bench.
SIMULATOR ?=
TOP_SIMULATOR ?= main
TOP_BENCHES := tb_scanner tb_receiver
sim_tool = $(or $(SIMULATOR),$(SIMULATOR_$(patsubst %_scenario,%,$(1))),$(if $(filter $(TOP_BENCHES),$(2)),$(TOP_SIMULATOR),main))

# three tests fail on the scenario that Verilator draws (dv/known_issues.txt), so they stay in the
# main simulator under TOP_SIMULATOR=verilator
SIMULATOR_top_load_spread ?= main
SIMULATOR_top_soft_reset_load ?= main
SIMULATOR_top_load_reset ?= main
SIMULATOR_top_rx_seeded ?= main
SIM_TIMEOUT ?= 3600

# The scenario pass of a top-level test (a run named <test>_scenario) compiles <bench>_scenario.f
# where the bench has one, which leaves the design out. The scenario drawn is the same, because
# the process that draws it keeps its place in the bench. Verilator keeps the full list, whose
# scenarios have only been compared in the main simulator. Arguments: run, file list.
scenario_list = $(if $(and $(filter %_scenario,$(1)),$(wildcard $(basename $(2))_scenario.f)),$(basename $(2))_scenario.f,$(2))

SIM_RANDOM_START ?=

# plusargs put ahead of a run's own, so that they win (+max_cycles=300000 cuts a run short)
SIM_PLUSARGS ?=

# shipped builds, each a top hoh_<build>_top listed in rtl/hoh_<build>.f
SHIPPED_BUILDS ?= scanner receiver
UNIT_GROUPS := lib frontend fft sched post est ctrl top
CHECKER_LISTS := $(foreach group,$(UNIT_GROUPS),-f rtl/$(group)/chk.f)
# the equalizer is in the receiver build only
BUILD_CHECKERS_receiver := -f rtl/eq/chk.f

TESTS :=
MEASURES :=
LINT_TOPS :=

.PHONY: all lint lint-all test measure mutants test-mutants coverage coverage-full coverage-points
all: lint test elab

# unit fragments first, so that the rules below see their tops and tests
include $(wildcard dv/unit/*/test.mk)
include tools/sim.mk tools/elab.mk tools/check.mk tools/synth.mk tools/pnr.mk dv/mutants/eqy/eqy.mk dv/formal/formal.mk \
  dv/coverage/coverage.mk

TESTS += mutants

# lint
VERILATOR_LINT := verilator --lint-only -Wall --quiet rtl/lint/verilator.vlt
SLANG_LINT := slang -f rtl/lint/slang.f

lint: lint-all $(addprefix lint-top-,$(LINT_TOPS)) $(addprefix lint-build-,$(SHIPPED_BUILDS))
	@echo "lint: every file, $(words $(LINT_TOPS)) unit tops, $(words $(SHIPPED_BUILDS)) shipped builds"

lint-all:
	$(VERILATOR_LINT) -f rtl/hoh_sim.f
	$(SLANG_LINT) -f rtl/hoh_sim.f

lint-top-%:
	$(VERILATOR_LINT) -f rtl/hoh_sim.f --top-module $*
	$(SLANG_LINT) -f rtl/hoh_sim.f --top $*

lint-build-%: rtl/hoh_%.f
	$(VERILATOR_LINT) -f $< -f rtl/macros/files.f $(CHECKER_LISTS) $(BUILD_CHECKERS_$*) --top-module hoh_$*_top
	$(SLANG_LINT) -f $< -f rtl/macros/files.f $(CHECKER_LISTS) $(BUILD_CHECKERS_$*) --top hoh_$*_top

# test, the longest runs started first so that they do not finish last. A run's time in the build
# folder, from an earlier make test, ranks it. Without one, a run of TEST_FIRST counts as 1,200 s
# less its place in the list, another top-level run as 600 s, the mutants as 300 s and a unit test
# as none.
TEST_FIRST := top_cold_search top_target_timing top_dma_ring top_target_freq top_wrap_pps top_load_reset
TEST_ORDER = $(shell for test in $(TESTS); do \
    dir=$(SIM_DIR)/$$test; first=$$(printf '%s\n' $(TEST_FIRST) | grep -nx "$$test" | cut -d: -f1); \
    if [ -f $$dir/verdict ] && [ -f $$dir/sim_started ]; then \
      seconds=$$(( $$(stat -c %Y $$dir/verdict) - $$(cat $$dir/sim_started) )); \
    elif [ -n "$$first" ]; then seconds=$$(( 1200 - first )); \
    else case $$test in (top_*) seconds=600 ;; (mutants) seconds=300 ;; (*) seconds=0 ;; esac; fi; \
    echo "$$seconds $$test"; \
  done | sort -s -k1,1nr | cut -d' ' -f2)

test:
	@mkdir -p $(SIM_DIR)
	@rm -f $(SIM_DIR)/*/verdict $(SIM_DIR)/summary.txt $(SIM_DIR)/test_cpu
	@date +%s > $(SIM_DIR)/test_started
	-@/usr/bin/time -o $(SIM_DIR)/test_cpu -f '%U %S' \
	  $(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix test-,$(TEST_ORDER))
	@failed=0; passed=0; unlisted=0; total=0; cpu_total=0; longest=0; longest_test=none; \
	for test in $(TESTS); do \
	  reason=$$(sed -n "s/^$$test: *//p" dv/known_issues.txt); \
	  dir=$(SIM_DIR)/$$test; times=""; \
	  cpu=$$(cat $$dir/cpu $${dir}_scenario/cpu 2>/dev/null | $(CPU_SUM)); \
	  cpu_total=$$((cpu_total + cpu)); \
	  if [ -f $$dir/verdict ] && [ -f $$dir/sim_started ]; then \
	    seconds=$$(( $$(stat -c %Y $$dir/verdict) - $$(cat $$dir/sim_started) )); times=" [$$seconds s, $$cpu CPU s]"; \
	    total=$$((total + seconds)); \
	    if [ $$seconds -gt $$longest ]; then longest=$$seconds; longest_test=$$test; fi; fi; \
	  if [ "$$(cat $$dir/verdict 2>/dev/null)" = pass ]; then \
	    passed=$$((passed + 1)); \
	    echo "PASS   $$test$$times$${reason:+   (listed as a known issue, but passes)}"; \
	  elif [ -n "$$reason" ]; then \
	    failed=$$((failed + 1)); echo "KNOWN  $$test$$times   $$reason"; \
	  else \
	    failed=$$((failed + 1)); unlisted=$$((unlisted + 1)); echo "FAIL   $$test$$times"; \
	  fi; \
	done; \
	echo "runs: $$total s wall and $$cpu_total CPU s ($$((cpu_total / 60)) CPU-minutes) summed, the longest $$longest_test at $$longest s"; \
	elapsed=$$(( $$(date +%s) - $$(cat $(SIM_DIR)/test_started) )); all_cpu=$$($(CPU_SUM) < $(SIM_DIR)/test_cpu); \
	echo "make test: $$elapsed s wall and $$all_cpu CPU s ($$((all_cpu / 60)) CPU-minutes) on $$(nproc) cores, models and compiles included"; \
	echo "$$passed passed, $$failed failed"; \
	echo "$$passed passed, $$failed failed" > $(SIM_DIR)/summary.txt; \
	test $$unlisted -eq 0

# Long runs and seed sets outside CI, each allowed ten hours. A run measure-NAME or test-NAME leaves
# its log, verdict and start time in $(SIM_DIR)/NAME, and every FIGURE line of its log is printed.
MEASURE_JOBS ?= $(JOBS)
MEASURE_TIMEOUT ?= 36000

# MEASURE_CHECKERS=off leaves the design's bound checkers out of the scanner runs of the target
# sets, which then run about three times faster (doc/test_plan.rst, Simulator speed). The
# testbench's own checks and the scoreboard stay.
MEASURE_CHECKERS ?= on
SCANNER_RUN_LIST = $(if $(filter off,$(MEASURE_CHECKERS)),dv/tb/tb_scanner_unchecked.f,dv/tb/tb_scanner.f)

measure:
	@mkdir -p $(SIM_DIR)
	-@$(MAKE) --no-print-directory -k -j$(MEASURE_JOBS) SIM_TIMEOUT=$(MEASURE_TIMEOUT) $(MEASURES)
	@failed=0; \
	for target in $(MEASURES); do \
	  run=$${target#measure-}; run=$${run#test-}; dir=$(SIM_DIR)/$$run; \
	  verdict=$$(cat $$dir/verdict 2>/dev/null || echo "not run"); \
	  wall=""; started=$$dir/started; [ -f $$started ] || started=$$dir/sim_started; \
	  if [ -f $$dir/verdict ] && [ -f $$started ]; then \
	    wall="$$(( $$(stat -c %Y $$dir/verdict) - $$(cat $$started) )) s"; fi; \
	  cycles=$$(sed -n 's/.*carriers stopped in cycle \([0-9]*\).*/\1/p' $$dir/sim.log 2>/dev/null | tail -1); \
	  echo "$$run: $$verdict, $${cycles:-?} cycles, $${wall:-? s}"; \
	  grep '^FIGURE ' $$dir/sim.log 2>/dev/null | sed 's/^FIGURE /    /'; \
	  [ "$$verdict" = pass ] || failed=$$((failed + 1)); \
	done; \
	echo "$(words $(MEASURES)) runs, $$failed not passed"; \
	test $$failed -eq 0

# mutants
MUTANT_RUN = $(PYTHON) dv/mutants/run.py --jobs $(JOBS) --build $(BUILD)/mutants

mutants:
	$(MUTANT_RUN)

test-mutants:
	@mkdir -p $(SIM_DIR)/mutants
	@rm -f $(SIM_DIR)/mutants/verdict
	@rm -f $(SIM_DIR)/mutants/cpu
	@date +%s > $(SIM_DIR)/mutants/sim_started
	@if $(call sim_cpu,mutants) $(MUTANT_RUN) > $(SIM_DIR)/mutants/sim.log 2>&1; then echo pass > $(SIM_DIR)/mutants/verdict; \
	else echo "mutants: failed, see $(SIM_DIR)/mutants/sim.log"; exit 1; fi

# verdict of one run from its exit status and log
define sim_verdict
log=$(SIM_DIR)/$(1)/sim.log; \
	if [ $(2) -eq 124 ]; then verdict=timeout; why="not finished in $(SIM_TIMEOUT) s"; \
	elif [ $(2) -ne 0 ]; then verdict=fail; why="exit status $(2)"; \
	elif grep -Eq '$(3)' $$log; then verdict=fail; why="error in the log"; \
	elif ! grep -qx 'TEST PASSED' $$log; then verdict=fail; why="no TEST PASSED line"; \
	else verdict=pass; fi; \
	echo $$verdict > $(SIM_DIR)/$(1)/verdict; \
	if [ $$verdict != pass ]; then echo "$(1): $$verdict, $$why" | tee -a $$log; exit 1; fi
endef

# CPU seconds of one step of a run, added to the run's own file
sim_cpu = /usr/bin/time -a -o $(SIM_DIR)/$(1)/cpu -f '%U %S'

# whole CPU seconds of the user and system lines of such files
CPU_SUM = awk '/^[0-9.]+ [0-9.]+$$/ { total += $$1 + $$2 } END { printf "%d", total + 0.5 }'

# the testbenches in Verilator
VERILATOR_SIM_FLAGS ?=
VERILATOR_BUILD_FLAGS ?=
VERILATOR_JOBS ?= $(JOBS)

# Tests of one top and file list share one build, which the lock lets one run make at a time
# while the others wait and then find it current.
verilator_obj = $(SIM_DIR)/obj/$(1)_$(subst /,_,$(basename $(2)))

define sim_run_verilator
	@mkdir -p $(SIM_DIR)/$(1)
	@rm -f $(SIM_DIR)/$(1)/verdict $(SIM_DIR)/$(1)/cpu
	@echo "sim $(1) (verilator)"
	@date +%s > $(SIM_DIR)/$(1)/sim_started
	@mkdir -p $(call verilator_obj,$(2),$(3))
	@$(call sim_cpu,$(1)) flock $(call verilator_obj,$(2),$(3)).lock \
	  verilator --binary --timing --assert -Wno-fatal -j $(VERILATOR_JOBS) $(VERILATOR_BUILD_FLAGS) $(VERILATOR_SIM_FLAGS) \
	  $(if $(SIM_RANDOM_START),--x-assign unique --x-initial unique) \
	  -f $(3) --top-module $(2) -Mdir $(call verilator_obj,$(2),$(3)) -o sim > $(SIM_DIR)/$(1)/sim.log 2>&1 \
	  || { echo build-error > $(SIM_DIR)/$(1)/verdict; echo "$(1): build error"; exit 1; }
	@status=0; $(call sim_cpu,$(1)) timeout $(SIM_TIMEOUT) $(call verilator_obj,$(2),$(3))/sim +verilator+seed+$(4) \
	  $(if $(SIM_RANDOM_START),+verilator+rand+reset+2) $(SIM_PLUSARGS) $(5) \
	  $(if $(COVERAGE),+verilator+coverage+file+$(SIM_DIR)/$(1)/coverage.dat) \
	  >> $(SIM_DIR)/$(1)/sim.log 2>&1 || status=$$?; \
	  $(call sim_verdict,$(1),$$status,(^|\] )%(Error|Fatal))
endef
