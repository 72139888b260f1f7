rtl/fft/hoh_fft_pkg.sv
rtl/fft/hoh_fft_twiddle_pkg.sv
rtl/fft/hoh_fft_delay.sv
rtl/fft/hoh_fft_cmul.sv
rtl/fft/hoh_fft_twiddle.sv
rtl/fft/hoh_fft_stage.sv
rtl/fft/hoh_fft_radix3.sv
rtl/fft/hoh_fft_reorder.sv
rtl/fft/hoh_fft.sv
