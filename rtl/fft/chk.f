rtl/fft/hoh_fft_chk.sv
rtl/fft/hoh_fft_reorder_chk.sv
