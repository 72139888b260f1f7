# Element SINR against the model at 15 MHz, where a record comes out between the end of a
# symbol-0 window and the equalization of the symbols that take their noise from it.
TOPSINR_NAMES := top_rx_evm_sinr_15m
TESTS += $(TOPSINR_NAMES)

TOPEQ_ARGS_top_rx_evm_sinr_15m = +eq_bw=4 +eq_snr=20 +eq_layers=2 +eq_order=16
TOPEQ_CYCLES_top_rx_evm_sinr_15m = 2000000

$(foreach test,$(TOPSINR_NAMES),$(eval $(call topeq_rule,$(test))))
