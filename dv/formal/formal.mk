# Proofs of the scheduler, the rotator, the record ring and the ingress counters. A proof passes
# only on a PASS from every engine, and the summary gives each proof's kind, depth and time.
FORMAL_PROOFS := $(wildcard dv/formal/*/*.sby)
FORMAL_NAMES := $(basename $(notdir $(FORMAL_PROOFS)))
FORMAL_DIR = $(BUILD)/formal

.PHONY: formal
formal:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_DIR)/*.result
	-@$(MAKE) --no-print-directory -k $(addprefix formal-,$(FORMAL_NAMES))
	@failed=0; for proof in $(FORMAL_NAMES); do \
	  result=$$(cat $(FORMAL_DIR)/$$proof.result 2>/dev/null || echo "$$proof: not run"); \
	  echo "$$result"; case "$$result" in (*": proved"*) ;; (*) failed=$$((failed + 1)) ;; esac; \
	done; echo "$(words $(FORMAL_NAMES)) proofs, $$failed not proved"; test $$failed -eq 0

formal-%:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_DIR)/$*.result
	@proof=$$(ls dv/formal/*/$*.sby); kind=$$(sed -n 's/^mode *bmc$$/bounded/p; s/^mode *prove$$/k-induction/p' $$proof); \
	  depth=$$(sed -n 's/^depth *//p' $$proof); start=$$(date +%s); \
	  cd $$(dirname $$proof) && sby -f $*.sby -d $(CURDIR)/$(FORMAL_DIR)/$* > $(CURDIR)/$(FORMAL_DIR)/$*.log 2>&1; \
	  status=$$?; seconds=$$(( $$(date +%s) - start )); \
	  if [ $$status -eq 0 ] && grep -q 'DONE (PASS' $(CURDIR)/$(FORMAL_DIR)/$*.log; then \
	    echo "$*: proved, $$kind, depth $$depth, $$seconds s" | tee $(CURDIR)/$(FORMAL_DIR)/$*.result; \
	  else \
	    tail -5 $(CURDIR)/$(FORMAL_DIR)/$*.log; \
	    echo "$*: not proved, $$kind, depth $$depth, $$seconds s" | tee $(CURDIR)/$(FORMAL_DIR)/$*.result; exit 1; \
	  fi
