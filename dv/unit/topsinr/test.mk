# Element SINR against the model at 15 MHz, where a record comes out between the end of a
# symbol-0 window and the equalization of the symbols that take their noise from it.
TOPSINR_NAMES := top_rx_evm_sinr_15m
TESTS += $(TOPSINR_NAMES)

TOPEQ_ARGS_top_rx_evm_sinr_15m = +eq_bw=4 +eq_snr=20 +eq_layers=2 +eq_order=16
TOPEQ_CYCLES_top_rx_evm_sinr_15m = 2000000

# The same at 15 and 20 MHz with the index wrapping between the first measured record and the
# windows that take its SINR, so the record match runs across the wrap of the whole index. Outside
# CI for their length.
TOPSINR_NAMES += top_rx_evm_sinr_wrap top_rx_evm_sinr_wrap_20m
MEASURES += test-top_rx_evm_sinr_wrap test-top_rx_evm_sinr_wrap_20m
TOPEQ_ARGS_top_rx_evm_sinr_wrap = +eq_bw=4 +eq_snr=20 +eq_layers=2 +eq_order=16 +eq_wrap=1
TOPEQ_CYCLES_top_rx_evm_sinr_wrap = 2000000
TOPEQ_ARGS_top_rx_evm_sinr_wrap_20m = +eq_bw=5 +eq_snr=20 +eq_layers=2 +eq_order=16 +eq_wrap=1
TOPEQ_CYCLES_top_rx_evm_sinr_wrap_20m = 2000000

$(foreach test,$(TOPSINR_NAMES),$(eval $(call topeq_rule,$(test))))
