TESTS += tb_framework_selftest tb_framework_speed

TB_SELFTEST = $(BUILD)/tb/selftest
TB_SELFTEST_CASE = dv/tests/cases/tb_selftest_scenario.json

# a small run of the model, so the self-test reads real generator and model files
$(TB_SELFTEST)/model/truth.txt: $(TB_SELFTEST_CASE) dv/tb/truth_table.py $(wildcard dv/model/hoh_model/*.py)
	mkdir -p $(TB_SELFTEST)/model
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model waveform $(TB_SELFTEST_CASE) $(TB_SELFTEST)/model
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model track $(TB_SELFTEST)/model --carrier 0 --slots 10
	$(PYTHON) dv/tb/truth_table.py $(TB_SELFTEST)/model

$(TB_SELFTEST)/run $(TB_SELFTEST)/speed:
	mkdir -p $@

# the committed register package must match the header it was generated from
$(TB_SELFTEST)/hoh_tb_regs_pkg.sv: sw/hoh_ofdmrx_regs.h dv/tb/gen_regs_pkg.py dv/tb/hoh_tb_regs_pkg.sv
	mkdir -p $(TB_SELFTEST)
	$(PYTHON) dv/tb/gen_regs_pkg.py sw/hoh_ofdmrx_regs.h $@
	cmp $@ dv/tb/hoh_tb_regs_pkg.sv || { echo "dv/tb/hoh_tb_regs_pkg.sv is stale, run dv/tb/gen_regs_pkg.py"; rm -f $@; exit 1; }

test-tb_framework_selftest: $(TB_SELFTEST)/model/truth.txt $(TB_SELFTEST)/hoh_tb_regs_pkg.sv | $(TB_SELFTEST)/run
	$(call sim_run,tb_framework_selftest,tb_framework_selftest,dv/unit/tb/tb.f,1,+work=$(TB_SELFTEST)/run +model=$(TB_SELFTEST)/model)

# the same with a long stretch of plain traffic, which prints the simulated cycles per second
test-tb_framework_speed: $(TB_SELFTEST)/model/truth.txt | $(TB_SELFTEST)/speed
	$(call sim_run,tb_framework_speed,tb_framework_selftest,dv/unit/tb/tb.f,2,+work=$(TB_SELFTEST)/speed +model=$(TB_SELFTEST)/model +traffic_cycles=1000000)
