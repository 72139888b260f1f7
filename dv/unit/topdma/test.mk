TOPDMA_NAMES := top_dma_ring top_irq top_soft_reset_each top_queue_drops
TESTS += $(TOPDMA_NAMES)

# The DMA error, ring full and snapshot cases share top_dma_ring per landing, with the backpressure
# case of top_backpressure. The separate runs are kept outside CI.
TOPDMA_ALONE := top_dma_error top_ring_full top_snapshot
MEASURES += $(addprefix test-,$(TOPDMA_ALONE))

TOPDMA = $(BUILD)/topdma
TOPDMA_MODEL = $(wildcard dv/model/hoh_model/*.py) dv/tb/truth_table.py
TOPDMA_SLOTS = 20
TOPDMA_SLOTS_top_dma_ring = 60

# watchdog limit of each test, about twice its run
TOPDMA_CYCLES_top_dma_ring = 10000000
TOPDMA_CYCLES_top_dma_error = 4000000
TOPDMA_CYCLES_top_ring_full = 4000000
TOPDMA_CYCLES_top_snapshot = 5000000
TOPDMA_CYCLES_top_irq = 5000000
TOPDMA_CYCLES_top_soft_reset_each = 4000000
TOPDMA_CYCLES_top_queue_drops = 4000000

# As the scanner's end-to-end tests, with the model's CIR snapshots of every measured slot.
define topdma_rule
$(TOPDMA)/$(1)/truth.txt: $(TOPDMA_MODEL) $(wildcard dv/tb/*.sv dv/tb/*.svh)
	@mkdir -p $(TOPDMA)/$(1)
	@rm -f $(TOPDMA)/$(1)/scenario.json $$@
	$$(call sim_run,$(1)_scenario,tb_scanner,dv/tb/tb_scanner.f,1,+test=$(1) +run=$(TOPDMA)/$(1) +seed=1 +scenario_only)
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model waveform $(TOPDMA)/$(1)/scenario.json $(TOPDMA)/$(1)
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model track $(TOPDMA)/$(1) --carrier 0 --slots $(or $(TOPDMA_SLOTS_$(1)),$(TOPDMA_SLOTS)) --snapshots
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model track $(TOPDMA)/$(1) --carrier 1 --slots $(or $(TOPDMA_SLOTS_$(1)),$(TOPDMA_SLOTS)) --snapshots
	$(PYTHON) dv/tb/truth_table.py $(TOPDMA)/$(1)

test-$(1): $(TOPDMA)/$(1)/truth.txt
	$$(call sim_run,$(1),tb_scanner,dv/tb/tb_scanner.f,1,+test=$(1) +run=$(TOPDMA)/$(1) +seed=1 +max_cycles=$(TOPDMA_CYCLES_$(1)))
endef

$(foreach test,$(TOPDMA_NAMES) $(TOPDMA_ALONE),$(eval $(call topdma_rule,$(test))))
