rtl/top/hoh_core_carrier.sv
rtl/top/hoh_core_control.sv
rtl/top/hoh_core_measure.sv
rtl/top/hoh_core_windows.sv
rtl/top/hoh_ofdmrx_core.sv
rtl/top/hoh_scanner_top.sv
