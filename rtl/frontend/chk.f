rtl/frontend/hoh_timebase_chk.sv
rtl/frontend/hoh_ingress_chk.sv
rtl/frontend/hoh_capture_ram_chk.sv
rtl/frontend/hoh_search_decim_stage_chk.sv
rtl/frontend/hoh_search_decim_chk.sv
rtl/frontend/hoh_pss_gen_chk.sv
rtl/frontend/hoh_pss_corr_chk.sv
rtl/frontend/hoh_pss_hyp_chk.sv
rtl/frontend/hoh_pss_peaks_chk.sv
rtl/frontend/hoh_pss_search_chk.sv
