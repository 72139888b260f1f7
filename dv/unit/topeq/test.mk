# Receiver tests on hoh_receiver_top. The EVM runs take their case from plusargs given to both
# passes: bandwidth code, SNR in dB, layers (1 is MRC, 2 is MMSE) and QAM order.
TOPEQ_NAMES := top_rx_tdd top_rx_backpressure top_rx_reset \
               top_rx_seeded top_rx_irq top_rx_lost
# In make test. The interrupt run takes the planted case of the MRC EVM run and the backpressure run
# that of the 64QAM MMSE run, so both EVM targets are checked there on the symbols the sink keeps,
# and the two EVM runs are measure runs.
TOPEQ_CI := top_rx_seeded top_rx_backpressure top_rx_tdd top_rx_reset top_rx_irq top_rx_lost
TESTS += $(TOPEQ_CI)

TOPEQ = $(BUILD)/topeq
TOPEQ_MODEL = $(wildcard dv/model/hoh_model/*.py) dv/tb/truth_table.py
TOPEQ_SLOTS = 20
TOPEQ_ELEMENT_SLOTS = 6
TOPEQ_ELEMENT_SLOTS_top_rx_tdd = 14
TOPEQ_ELEMENT_SLOTS_top_rx_irq = 10
TOPEQ_ELEMENT_SLOTS_top_rx_lost = 9

TOPEQ_ARGS_top_rx_evm_qpsk_mrc_1m4 = +eq_bw=0 +eq_snr=10 +eq_layers=1 +eq_order=4
TOPEQ_ARGS_top_rx_evm_64qam_mmse_20m = +eq_bw=5 +eq_snr=30 +eq_layers=2 +eq_order=64
TOPEQ_ARGS_top_rx_tdd = +eq_bw=0 +eq_snr=20 +eq_layers=2 +eq_order=16
TOPEQ_ARGS_top_rx_backpressure = $(TOPEQ_ARGS_top_rx_evm_64qam_mmse_20m)
TOPEQ_ARGS_top_rx_reset = +eq_bw=0 +eq_snr=20 +eq_layers=2 +eq_order=16
TOPEQ_ARGS_top_rx_seeded = +eq_bw=0 +eq_snr=20 +eq_layers=2 +eq_order=16 +eq_start_eighths=4
TOPEQ_ARGS_top_rx_irq = $(TOPEQ_ARGS_top_rx_evm_qpsk_mrc_1m4)
TOPEQ_ARGS_top_rx_lost = +eq_bw=0 +eq_snr=20 +eq_layers=2 +eq_order=16
TOPEQ_MASK_top_rx_tdd = --mask 0x21
TOPEQ_CYCLES_top_rx_evm_qpsk_mrc_1m4 = 2000000
TOPEQ_CYCLES_top_rx_evm_64qam_mmse_20m = 2000000
TOPEQ_CYCLES_top_rx_tdd = 1000000
TOPEQ_CYCLES_top_rx_backpressure = 2000000
TOPEQ_CYCLES_top_rx_reset = 4000000
TOPEQ_CYCLES_top_rx_seeded = 3000000
TOPEQ_CYCLES_top_rx_irq = 2500000
TOPEQ_CYCLES_top_rx_lost = 3000000

# the EQ sweep of the requirements, outside CI: QAM order, layers, bandwidth and SNR
TOPEQ_SWEEP := $(foreach order,4 16 64,$(foreach layers,1 2,$(foreach bw,0 5,$(foreach snr,10 20 30,\
               top_rx_evm_$(order)_$(layers)_$(bw)_$(snr)))))
$(foreach name,$(TOPEQ_SWEEP),$(eval TOPEQ_ARGS_$(name) = +eq_order=$(word 4,$(subst _, ,$(name))) \
  +eq_layers=$(word 5,$(subst _, ,$(name))) +eq_bw=$(word 6,$(subst _, ,$(name))) +eq_snr=$(word 7,$(subst _, ,$(name)))))
$(foreach name,$(TOPEQ_SWEEP),$(eval TOPEQ_CYCLES_$(name) = 2000000))

# TDD through subframe 5, where make test stops in the first masked subframe
TOPEQ_ARGS_top_rx_tdd_frame = $(TOPEQ_ARGS_top_rx_tdd) +rx_slots=12
TOPEQ_MASK_top_rx_tdd_frame = $(TOPEQ_MASK_top_rx_tdd)
TOPEQ_ELEMENT_SLOTS_top_rx_tdd_frame = $(TOPEQ_ELEMENT_SLOTS_top_rx_tdd)
TOPEQ_CYCLES_top_rx_tdd_frame = 4000000

# The neighbours' case with the serving cell's first slot an eighth to a quarter of a slot in, as
# in the other receiver tests, over four slots.
TOPEQ_ARGS_top_rx_seeded_early = +eq_bw=0 +eq_snr=20 +eq_layers=2 +eq_order=16 +rx_slots=4
TOPEQ_CYCLES_top_rx_seeded_early = 3000000

# cold search on the receiver, four frames at 1.4 MHz, also outside CI
TOPEQ_ARGS_top_rx_search =
TOPEQ_CYCLES_top_rx_search = 16000000
TOPEQ_MEASURES := $(TOPEQ_SWEEP) top_rx_search top_rx_evm_qpsk_mrc_1m4 top_rx_evm_64qam_mmse_20m top_rx_tdd_frame \
                  top_rx_seeded_early
MEASURES += $(addprefix test-,$(TOPEQ_MEASURES))

topeq_mode = $(if $(findstring eq_layers=1,$(TOPEQ_ARGS_$(1))),mrc,mmse)

define topeq_rule
$(TOPEQ)/$(1)/truth.txt: $(TOPEQ_MODEL) $(wildcard dv/tb/*.sv dv/tb/*.svh)
	@mkdir -p $(TOPEQ)/$(1)
	@rm -f $(TOPEQ)/$(1)/scenario.json $$@
	$$(call sim_run,$(1)_scenario,tb_receiver,dv/tb/tb_receiver.f,1,+test=$(1) +run=$(TOPEQ)/$(1) +seed=1 +scenario_only $(TOPEQ_ARGS_$(1)))
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model waveform $(TOPEQ)/$(1)/scenario.json $(TOPEQ)/$(1)
	PYTHONPATH=dv/model $(PYTHON) -m hoh_model track $(TOPEQ)/$(1) --carrier 0 --slots $(TOPEQ_SLOTS) $(TOPEQ_MASK_$(1))
	$(if $(filter top_rx_search,$(1)),,PYTHONPATH=dv/model $(PYTHON) -m hoh_model receiver $(TOPEQ)/$(1) --slots $(or $(TOPEQ_ELEMENT_SLOTS_$(1)),$(TOPEQ_ELEMENT_SLOTS)) --mode $(call topeq_mode,$(1)) $(TOPEQ_MASK_$(1)))
	$(PYTHON) dv/tb/truth_table.py $(TOPEQ)/$(1)

test-$(1): $(TOPEQ)/$(1)/truth.txt
	$$(call sim_run,$(1),tb_receiver,dv/tb/tb_receiver.f,1,+test=$(1) +run=$(TOPEQ)/$(1) +seed=1 +max_cycles=$(TOPEQ_CYCLES_$(1)) $(TOPEQ_ARGS_$(1)))
endef

$(foreach test,$(TOPEQ_NAMES) $(TOPEQ_MEASURES),$(eval $(call topeq_rule,$(test))))

measure-eq: $(addprefix test-,$(TOPEQ_SWEEP))
measure-rx-search: test-top_rx_search
