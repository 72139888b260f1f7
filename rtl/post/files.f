rtl/post/hoh_post_pkg.sv
rtl/post/hoh_post_setup.sv
rtl/post/hoh_post_fft.sv
