CP_CASES := snr half average invalid metric prefix_1m4 frame_start frame_start_k4
TESTS += $(addprefix cp_,$(CP_CASES))
LINT_TOPS += hoh_cp_corr

build/cp/%.exp: dv/unit/cp/gen_vectors.py $(wildcard dv/model/hoh_model/*.py)
	@mkdir -p $(@D)
	$(PYTHON) $< --case $* --seed 1 --out build/cp/$*

$(addprefix test-cp_,$(CP_CASES)): test-cp_%: build/cp/%.exp
	$(call sim_run,cp_$*,tb_cp_corr,dv/unit/cp/tb.f,1,+vectors=build/cp/$*)

.SECONDARY: $(addprefix build/cp/,$(addsuffix .exp,$(CP_CASES)))
