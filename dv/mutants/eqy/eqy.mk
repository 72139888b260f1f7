PYTHON ?= python3
BUILD ?= build
MUTANT_PROOF_DIR = $(BUILD)/mutants/eqy
MUTANT_PROOFS := $(patsubst dv/mutants/eqy/%.eqy,%,$(wildcard dv/mutants/eqy/*.eqy))

.PHONY: mutant-proofs
mutant-proofs: $(addprefix mutant-proof-,$(MUTANT_PROOFS))

# The gate side reads the mutated file, written from the table row, in place of @MUTANT@.
mutant-proof-%: dv/mutants/eqy/%.eqy dv/mutants/mutants.tsv
	@rm -rf $(MUTANT_PROOF_DIR)/$*
	@mkdir -p $(MUTANT_PROOF_DIR)/$*
	$(PYTHON) dv/mutants/run.py --write $* --output $(MUTANT_PROOF_DIR)/$*/mutant.sv
	sed 's#@MUTANT@#$(MUTANT_PROOF_DIR)/$*/mutant.sv#' $< > $(MUTANT_PROOF_DIR)/$*/proof.eqy
	eqy -f -d $(MUTANT_PROOF_DIR)/$*/work $(MUTANT_PROOF_DIR)/$*/proof.eqy > $(MUTANT_PROOF_DIR)/$*/eqy.log 2>&1 \
	  || { tail -5 $(MUTANT_PROOF_DIR)/$*/eqy.log; echo "$*: not proved equivalent"; exit 1; }
	@grep -q 'DONE (PASS' $(MUTANT_PROOF_DIR)/$*/eqy.log || { echo "$*: no passing verdict"; exit 1; }
	@echo "$*: proved equivalent"
