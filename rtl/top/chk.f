rtl/top/hoh_ofdmrx_core_chk.sv
