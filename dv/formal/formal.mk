# proofs of the scheduler path, run outside the per-landing test until every unit runs at the top
FORMAL_PROOFS := $(wildcard dv/formal/*/*.sby)
FORMAL_DIR = $(BUILD)/formal

.PHONY: formal
formal: $(addprefix formal-,$(basename $(notdir $(FORMAL_PROOFS))))

formal-%:
	@mkdir -p $(FORMAL_DIR)
	@proof=$$(ls dv/formal/*/$*.sby); cd $$(dirname $$proof) && \
	  sby -f $*.sby -d $(CURDIR)/$(FORMAL_DIR)/$* > $(CURDIR)/$(FORMAL_DIR)/$*.log 2>&1; \
	  status=$$?; grep -q 'DONE (PASS' $(CURDIR)/$(FORMAL_DIR)/$*.log || { tail -5 $(CURDIR)/$(FORMAL_DIR)/$*.log; echo "$*: not proved"; exit 1; }; \
	  test $$status -eq 0 && echo "$*: passed"
