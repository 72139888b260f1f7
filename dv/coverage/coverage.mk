# Line and branch coverage of the shipped RTL in Verilator. Unit tests run whole, and each
# top-level test runs to COVERAGE_STOP_CYCLES and is then stopped without a verdict. The runs keep
# their own folder, so that the scenarios that Verilator draws never meet those of make test.
COVERAGE_DIR ?= $(BUILD)/coverage
COVERAGE_GOAL ?= 90
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt

# Every unit test that reaches shipped RTL, but for those listed as known issues and
# ctrl_ring_settle, which fails in Verilator (dv/known_issues.txt).
COVERAGE_KNOWN_TESTS := $(shell sed -n 's/^\([a-z0-9_]*\):.*/\1/p' dv/known_issues.txt) ctrl_ring_settle
COVERAGE_ALL_UNIT_TESTS = $(filter-out top_% model_% tb_framework_% mutants $(COVERAGE_KNOWN_TESTS),$(TESTS)) \
  top_smoke top_replica_reset

# Within the CPU budget of CI, make coverage leaves out the unit tests that run for more than about
# ten CPU seconds in Verilator and add few lines of their own (the longer cell-control and search
# cases, and the smoke test of the scanner top, whose bench the short replica reset test builds),
# and the scanner's top-level bench, whose build the smoke bench makes unnecessary.
COVERAGE_LONG_TESTS := ctrl_confirm_flow ctrl_confirm_carriers ctrl_confirm_expiry ctrl_confirm_owed \
  ctrl_dr6_pending_match ctrl_dr8_confirm_room ctrl_record_1m4 ctrl_record_15m ctrl_record_20m \
  search_pss_planted search_noise_only search_dr7_invalid_first_half_frame search_pss_wrap \
  search_pss_side_peaks search_pss_band top_smoke
COVERAGE_UNIT_TESTS ?= $(filter-out $(COVERAGE_LONG_TESTS),$(COVERAGE_ALL_UNIT_TESTS))
COVERAGE_TOP_TESTS ?= top_rx_evm_qpsk_mrc_1m4
COVERAGE_STOP_CYCLES ?= 100000
COVERAGE_DESIGN_OPT ?= -O1
COVERAGE_BENCH_OPT ?= -O0
COVERAGE_JOBS ?= $(JOBS)

# Outside CI: every unit test, and the top-level tests run further.
coverage-full:
	$(MAKE) --no-print-directory coverage COVERAGE_DIR=$(BUILD)/coverage_full \
	  COVERAGE_UNIT_TESTS="$(COVERAGE_ALL_UNIT_TESTS)" COVERAGE_TOP_TESTS="top_bw_1m4_3m top_rx_evm_qpsk_mrc_1m4" \
	  COVERAGE_STOP_CYCLES=600000

# top-level scenario and model folders of the coverage runs
COVERAGE_FOLDERS := TOPTEST TOPTEST2 TOPEQ TOPDMA RXTOP

SHIPPED_FILES = $(sort $(foreach build,$(SHIPPED_BUILDS),$(shell awk '/^-f /{while ((getline line < $$2) > 0) print line; next} {print}' rtl/hoh_$(build).f)))

# testbenches and excluded files are not instrumented
$(COVERAGE_DIR)/coverage.vlt: $(COVERAGE_EXCLUSIONS)
	@mkdir -p $(@D)
	@{ echo '`verilator_config'; echo 'coverage_off -file "*dv/*"'; \
	  sed -n 's|^\*/|*|; s/^\([^#[:space:]][^[:space:]]*\).*/coverage_off -file "\1"/p' $<; } > $@

# The simulator's run-time library, built once and linked into every bench, which otherwise
# compiles it again for each (about 25 CPU seconds a bench). It is built with the options of the
# benches, on a design with a delay and a randomized class, so that it holds the timing and
# constraint parts that the class-based benches need.
COVERAGE_RUNTIME := $(COVERAGE_DIR)/runtime/libverilated.a

$(COVERAGE_RUNTIME):
	@mkdir -p $(@D)
	@printf '%s\n' 'module hoh_runtime;' 'class draw; rand int value; endclass' \
	  'initial begin draw one = new; void'"'"'(one.randomize()); #1 $$finish; end' 'endmodule' > $(@D)/hoh_runtime.sv
	@/usr/bin/time -a -o $(COVERAGE_DIR)/cpu -f '%U %S' \
	  verilator --binary --timing --assert --coverage-line -Wno-fatal -j 1 -MAKEFLAGS OPT_GLOBAL=$(COVERAGE_DESIGN_OPT) \
	  $(@D)/hoh_runtime.sv --top-module hoh_runtime -Mdir $(@D)/obj -o sim > $(@D)/build.log 2>&1
	@$(@D)/obj/sim +verilator+coverage+file+$(@D)/coverage.dat >> $(@D)/build.log
	@ar rcs $@ $(@D)/obj/verilated*.o

COVERAGE_BUILD_FLAGS = --coverage-line $(COVERAGE_DIR)/coverage.vlt \
  -MAKEFLAGS MAKEFILES=$(abspath dv/coverage/verilated_opt.mk) \
  -MAKEFLAGS COVERAGE_DESIGN_OPT=$(COVERAGE_DESIGN_OPT) -MAKEFLAGS COVERAGE_BENCH_OPT=$(COVERAGE_BENCH_OPT) \
  -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS VM_GLOBAL_FAST= -MAKEFLAGS VM_GLOBAL_SLOW= \
  -MAKEFLAGS USER_LDLIBS=$(abspath $(COVERAGE_RUNTIME))

coverage: $(COVERAGE_DIR)/coverage.vlt
	@rm -f $(COVERAGE_DIR)/sim/*/coverage.dat $(COVERAGE_DIR)/cpu $(COVERAGE_DIR)/runs.log $(COVERAGE_RUNTIME)
	@touch $(COVERAGE_DIR)/cpu
	@$(MAKE) --no-print-directory $(COVERAGE_RUNTIME)
	-@/usr/bin/time -a -o $(COVERAGE_DIR)/cpu -f '%U %S' \
	  $(MAKE) --no-print-directory -k -j$(COVERAGE_JOBS) SIMULATOR=verilator COVERAGE=1 \
	  SIM_DIR=$(COVERAGE_DIR)/sim $(foreach folder,$(COVERAGE_FOLDERS),$(folder)=$(COVERAGE_DIR)/$(folder)) \
	  VERILATOR_SIM_FLAGS="$(COVERAGE_BUILD_FLAGS)" VERILATOR_JOBS=1 SIM_PLUSARGS=+stop_cycles=$(COVERAGE_STOP_CYCLES) \
	  $(addprefix test-,$(COVERAGE_UNIT_TESTS) $(COVERAGE_TOP_TESTS)) >> $(COVERAGE_DIR)/runs.log 2>&1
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
