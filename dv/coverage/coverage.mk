# Line and branch coverage of the shipped RTL in Verilator. Unit tests run whole, and each
# top-level test runs to COVERAGE_STOP_CYCLES and is then stopped without a verdict. The runs keep
# their own folder, so that the scenarios that Verilator draws never meet those of make test.
# Benches are built without C++ optimization, because for these runs a build costs more than the
# run. Within the CPU budget of CI, make coverage runs the shortest scanner and receiver tests
# only, and make coverage-full adds every unit test and longer top-level runs.
COVERAGE_DIR ?= $(BUILD)/coverage
COVERAGE_GOAL ?= 90
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_UNIT_TESTS ?=
COVERAGE_TOP_TESTS ?= top_bw_1m4_3m top_rx_evm_qpsk_mrc_1m4
COVERAGE_STOP_CYCLES ?= 100000
COVERAGE_UNIT_OPT ?= -O0
COVERAGE_TOP_OPT ?= -O0
COVERAGE_JOBS ?= $(JOBS)

# Outside CI: every unit test in a simulator, and the top-level benches at -O1, which runs them about seven times
# as fast for twice the build.
COVERAGE_FULL_UNIT_TESTS = $(filter-out top_% model_% mutants,$(TESTS)) top_smoke top_replica_reset

coverage-full:
	$(MAKE) --no-print-directory coverage COVERAGE_DIR=$(BUILD)/coverage_full \
	  COVERAGE_UNIT_TESTS="$(COVERAGE_FULL_UNIT_TESTS)" COVERAGE_STOP_CYCLES=600000 COVERAGE_TOP_OPT=-O1

# top-level scenario and model folders of the coverage runs
COVERAGE_FOLDERS := TOPTEST TOPTEST2 TOPEQ TOPDMA RXTOP

SHIPPED_FILES = $(sort $(foreach build,$(SHIPPED_BUILDS),$(shell awk '/^-f /{while ((getline line < $$2) > 0) print line; next} {print}' rtl/hoh_$(build).f)))

# testbenches and excluded files are not instrumented
$(COVERAGE_DIR)/coverage.vlt: $(COVERAGE_EXCLUSIONS)
	@mkdir -p $(@D)
	@{ echo '`verilator_config'; echo 'coverage_off -file "*dv/*"'; \
	  sed -n 's|^\*/|*|; s/^\([^#[:space:]][^[:space:]]*\).*/coverage_off -file "\1"/p' $<; } > $@

# coverage runs of a set of tests at one C++ optimization level, their CPU time added to the file
# cpu. Arguments: tests, optimization level.
define coverage_runs
-@/usr/bin/time -a -o $(COVERAGE_DIR)/cpu -f '%U %S' \
	  $(MAKE) --no-print-directory -k -j$(COVERAGE_JOBS) SIMULATOR=verilator COVERAGE=1 \
	  SIM_DIR=$(COVERAGE_DIR)/sim $(foreach folder,$(COVERAGE_FOLDERS),$(folder)=$(COVERAGE_DIR)/$(folder)) \
	  VERILATOR_SIM_FLAGS="--coverage-line $(COVERAGE_DIR)/coverage.vlt -MAKEFLAGS OPT_FAST=$(2) -MAKEFLAGS OPT_GLOBAL=$(2) -MAKEFLAGS OPT_SLOW=-O0" \
	  VERILATOR_JOBS=1 SIM_PLUSARGS=+stop_cycles=$(COVERAGE_STOP_CYCLES) \
	  $(addprefix test-,$(1)) >> $(COVERAGE_DIR)/runs.log 2>&1
endef

coverage: $(COVERAGE_DIR)/coverage.vlt
	@rm -f $(COVERAGE_DIR)/sim/*/coverage.dat $(COVERAGE_DIR)/cpu $(COVERAGE_DIR)/runs.log
	@touch $(COVERAGE_DIR)/cpu
	$(if $(COVERAGE_UNIT_TESTS),$(call coverage_runs,$(COVERAGE_UNIT_TESTS),$(COVERAGE_UNIT_OPT)))
	$(if $(COVERAGE_TOP_TESTS),$(call coverage_runs,$(COVERAGE_TOP_TESTS),$(COVERAGE_TOP_OPT)))
	@printf '%s\n' $(SHIPPED_FILES) > $(COVERAGE_DIR)/shipped.txt
	$(PYTHON) dv/coverage/report.py --runs $(COVERAGE_DIR)/sim --units $(COVERAGE_UNIT_TESTS) \
	  --stopped $(COVERAGE_TOP_TESTS) --shipped $(COVERAGE_DIR)/shipped.txt --exclusions $(COVERAGE_EXCLUSIONS) \
	  --goal $(COVERAGE_GOAL) --cpu $(COVERAGE_DIR)/cpu --known dv/known_issues.txt --out $(COVERAGE_DIR)

# The test plan's cover points, summed over the runs of make test in the build folder, unit and
# top-level, every bin by name as hit or not, with the reason listed for a bin that no test reaches.
COVER_POINT_LOGS = $(filter-out %_scenario/sim.log,$(wildcard $(SIM_DIR)/*/sim.log))

coverage-points:
	@mkdir -p $(COVERAGE_DIR)
	$(PYTHON) dv/coverage/cover_points.py --reasons dv/coverage/unreached_bins.txt \
	  --out $(COVERAGE_DIR)/cover_points.txt $(COVER_POINT_LOGS)
