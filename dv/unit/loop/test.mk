LOOP_CASES := step ramp lock holdover hold reset wrap late masked
TESTS += $(addprefix loop_,$(LOOP_CASES))
LINT_TOPS += hoh_track_loop

build/loop/%.txt: dv/unit/loop/gen_vectors.py
	@mkdir -p $(@D)
	PYTHONPATH=dv/model $(PYTHON) $< --case $* --seed 1 --out $@

$(addprefix test-loop_,$(LOOP_CASES)): test-loop_%: build/loop/%.txt
	$(call sim_run,loop_$*,tb_track_loop,dv/unit/loop/tb.f,1,+vectors=build/loop/$*.txt)

.SECONDARY: $(addprefix build/loop/,$(addsuffix .txt,$(LOOP_CASES)))
