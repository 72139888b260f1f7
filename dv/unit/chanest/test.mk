CHANEST_CASES := first_path three_path accuracy narrow fll dr5_stale_pairs sr1_invalid_release \
  gen_discard reset_mid snapshot noise_edge low_snr late_path full_scale_1m4 full_scale_20m wide_15m

TESTS += $(addprefix chanest_,$(CHANEST_CASES))
LINT_TOPS += hoh_chan_est

build/chanest/%.txt: dv/unit/chanest/gen_vectors.py $(wildcard dv/model/hoh_model/*.py)
	@mkdir -p $(@D)
	PYTHONPATH=dv/model $(PYTHON) $< --case $* --out $@

$(addprefix test-chanest_,$(CHANEST_CASES)): test-chanest_%: build/chanest/%.txt
	$(call sim_run,chanest_$*,tb_chan_est,dv/unit/chanest/tb.f,1,+vectors=build/chanest/$*.txt)

.SECONDARY: $(addprefix build/chanest/,$(addsuffix .txt,$(CHANEST_CASES) drop_table pdp_late_clear))

TESTS += chanest_snapshot_cancel

test-chanest_snapshot_cancel: build/chanest/snapshot.txt
	$(call sim_run,chanest_snapshot_cancel,tb_chan_est,dv/unit/chanest/tb.f,2,+vectors=build/chanest/snapshot.txt +cancel_after_capture)

# The cell is dropped while its window is on the element bus, and firmware writes and reads its
# pilot table in the following cycles.
TESTS += chanest_drop_table

test-chanest_drop_table: build/chanest/drop_table.txt
	$(call sim_run,chanest_drop_table,tb_chan_est,dv/unit/chanest/tb.f,1,+vectors=build/chanest/drop_table.txt +drop_slot=3)

# As chanest_drop_table, but the cell is dropped while the CIR jobs of the slot before are still in
# the estimator, whose grids and PDP buffer must each be released exactly once.
TESTS += chanest_drop_mid_cir

test-chanest_drop_mid_cir: build/chanest/drop_table.txt
	$(call sim_run,chanest_drop_mid_cir,tb_chan_est,dv/unit/chanest/tb.f,1,+vectors=build/chanest/drop_table.txt +drop_slot=3 +drop_mid_cir)

# The cell is dropped and seeded with another identity and other settings right after the
# capture, and the snapshot header must still name the captured cell.
TESTS += chanest_snapshot_reseed

test-chanest_snapshot_reseed: build/chanest/snapshot.txt
	$(call sim_run,chanest_snapshot_reseed,tb_chan_est,dv/unit/chanest/tb.f,2,+vectors=build/chanest/snapshot.txt +reseed_after_capture)

# The cell is dropped while the scheduler holds its CIR jobs, and the PDP buffer that the scheduler
# frees goes at once to another entry's slot, whose first CIR is in before the estimator discards
# the dropped slot. Every PDP word the measurements read must be the sum of its owner's CIRs.
TESTS += chanest_pdp_late_clear

test-chanest_pdp_late_clear: build/chanest/pdp_late_clear.txt
	$(call sim_run,chanest_pdp_late_clear,tb_chan_est,dv/unit/chanest/tb.f,1,+vectors=build/chanest/pdp_late_clear.txt +pdp_late_clear)
# The cell is dropped and seeded again, and a late drop report of the old generation's symbol-0
# window arrives between the new generation's first and second reference symbols, which must
# still pair.
TESTS += chanest_store_stale_drop

.SECONDARY: build/chanest/store_stale_drop.txt

test-chanest_store_stale_drop: build/chanest/store_stale_drop.txt
	$(call sim_run,chanest_store_stale_drop,tb_chan_est,dv/unit/chanest/tb.f,1,+vectors=build/chanest/store_stale_drop.txt)
