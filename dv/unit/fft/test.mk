TESTS += fft_sqnr fft_mixed fft_exponent fft_latency fft_tag fft_reset
LINT_TOPS += hoh_fft

FFT_VECTORS = $(BUILD)/fft

$(FFT_VECTORS)/%/jobs.txt: dv/unit/fft/gen_fft_vectors.py
	$(PYTHON) dv/unit/fft/gen_fft_vectors.py $* --seed 1 --out $(FFT_VECTORS)/$*

test-fft_sqnr: $(FFT_VECTORS)/sqnr/jobs.txt
	$(call sim_run,fft_sqnr,tb_fft,dv/unit/fft/tb.f,1,+vectors=$(FFT_VECTORS)/sqnr)

test-fft_mixed: $(FFT_VECTORS)/mixed/jobs.txt
	$(call sim_run,fft_mixed,tb_fft,dv/unit/fft/tb.f,2,+vectors=$(FFT_VECTORS)/mixed)

test-fft_exponent: $(FFT_VECTORS)/exponent/jobs.txt
	$(call sim_run,fft_exponent,tb_fft,dv/unit/fft/tb.f,3,+vectors=$(FFT_VECTORS)/exponent)

test-fft_latency: $(FFT_VECTORS)/latency/jobs.txt
	$(call sim_run,fft_latency,tb_fft,dv/unit/fft/tb.f,4,+vectors=$(FFT_VECTORS)/latency)

test-fft_tag: $(FFT_VECTORS)/tag/jobs.txt
	$(call sim_run,fft_tag,tb_fft,dv/unit/fft/tb.f,5,+vectors=$(FFT_VECTORS)/tag)

test-fft_reset: $(FFT_VECTORS)/reset/jobs.txt
	$(call sim_run,fft_reset,tb_fft,dv/unit/fft/tb.f,6,+vectors=$(FFT_VECTORS)/reset)

TESTS += fft_reuse

test-fft_reuse: $(FFT_VECTORS)/reuse/jobs.txt
	$(call sim_run,fft_reuse,tb_fft,dv/unit/fft/tb.f,7,+vectors=$(FFT_VECTORS)/reuse)
