rtl/eq/hoh_eq_capture_chk.sv
rtl/eq/hoh_equalizer_chk.sv
