# Macro models are read as trusted sources and kept as black boxes, so only their pins take part.
ELAB_MACRO_MODELS := $(shell cat rtl/macros/files.f)
ELAB_BLACKBOXES ?=
ELAB_OPTIONS = --rules chip --no-latches \
  $(foreach model,$(ELAB_MACRO_MODELS),--ours $(model) --blackbox $(basename $(notdir $(model)))) \
  $(foreach module,$(ELAB_BLACKBOXES),--blackbox $(module))

.PHONY: elab
elab: $(addprefix elab-top-,$(LINT_TOPS)) $(addprefix elab-build-,$(SHIPPED_BUILDS))
	@echo "elab: $(words $(LINT_TOPS)) unit tops, $(words $(SHIPPED_BUILDS)) shipped builds"

elab-top-%:
	@mkdir -p $(BUILD)/elab
	@echo "gatesyn lint --top $* -f rtl/hoh_units.f"
	@gatesyn lint --top $* $(ELAB_OPTIONS) -f rtl/hoh_units.f > $(BUILD)/elab/$*.log 2>&1 \
	  || { cat $(BUILD)/elab/$*.log; exit 1; }

elab-build-%: rtl/hoh_%.f
	@mkdir -p $(BUILD)/elab
	@echo "gatesyn lint --top hoh_$*_top -f $<"
	@gatesyn lint --top hoh_$*_top $(ELAB_OPTIONS) -f $< > $(BUILD)/elab/hoh_$*_top.log 2>&1 \
	  || { cat $(BUILD)/elab/hoh_$*_top.log; exit 1; }
