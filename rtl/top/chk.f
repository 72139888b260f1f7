rtl/top/hoh_ofdmrx_core_chk.sv
rtl/top/hoh_core_windows_chk.sv
