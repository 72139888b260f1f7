SSS_CASES := all_candidates noise reset dr2_three_roots sectors sectors_late
TESTS += $(addprefix sss_,$(SSS_CASES))
LINT_TOPS += hoh_sss_detect

build/sss/%.txt: dv/unit/sss/gen_vectors.py $(wildcard dv/model/hoh_model/*.py)
	@mkdir -p $(@D)
	PYTHONPATH=dv/model $(PYTHON) $< --case $* --seed 1 --out $@

$(addprefix test-sss_,$(SSS_CASES)): test-sss_%: build/sss/%.txt
	$(call sim_run,sss_$*,tb_sss_detect,dv/unit/sss/tb.f,1,+vectors=build/sss/$*.txt)

.SECONDARY: $(addprefix build/sss/,$(addsuffix .txt,$(SSS_CASES)))
