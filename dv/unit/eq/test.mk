EQ_CASES := mmse mrc extended held bandwidth backpressure rounding reset scale gain half reach \
  cell_change change_queued
TESTS += $(addprefix eq_,$(EQ_CASES))
LINT_TOPS += hoh_equalizer

build/eq/%.exp: dv/unit/eq/gen_vectors.py
	@mkdir -p $(@D)
	$(PYTHON) $< --case $* --seed 1 --out build/eq/$*

$(addprefix test-eq_,$(EQ_CASES)): test-eq_%: build/eq/%.exp
	$(call sim_run,eq_$*,tb_equalizer,dv/unit/eq/tb.f,1,+vectors=build/eq/$*)
.SECONDARY: $(addprefix build/eq/,$(addsuffix .exp,$(EQ_CASES)))
