# Read by the make that builds each coverage bench, ahead of its own makefile. The bench module's
# files compiled alone hold its initial processes, one coroutine of about 100,000 lines in the
# cell-control bench, which takes the compiler minutes at -O1. They are built at COVERAGE_BENCH_OPT
# with the header itself included, because the precompiled header of the fast path only serves
# files built at its level.
bench_object = $(filter $(VM_PREFIX)_$(VM_PREFIX:V%=%)__%,$@)

%.o: OPT_FAST = $(if $(bench_object),$(COVERAGE_BENCH_OPT),$(COVERAGE_DESIGN_OPT))
%.o: VK_PCH_I_FAST = -include $(VK_PCH_H)$(if $(bench_object),,.fast)
