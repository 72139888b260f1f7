POST_CASES := shift half pilots inverse mixed wrap reseed
TESTS += $(addprefix post_,$(POST_CASES))
LINT_TOPS += hoh_post_fft

build/post/%.exp: dv/unit/post/gen_vectors.py
	@mkdir -p $(@D)
	$(PYTHON) $< --case $* --seed 1 --out build/post/$*

$(addprefix test-post_,$(POST_CASES)): test-post_%: build/post/%.exp
	$(call sim_run,post_$*,tb_post_fft,dv/unit/post/tb.f,1,+vectors=build/post/$*)
.SECONDARY: $(addprefix build/post/,$(addsuffix .exp,$(POST_CASES)))
