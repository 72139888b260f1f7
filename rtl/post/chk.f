rtl/post/hoh_post_fft_chk.sv
