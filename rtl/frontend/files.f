rtl/frontend/hoh_timebase.sv
rtl/frontend/hoh_ingress.sv
rtl/frontend/hoh_capture_ram.sv
rtl/frontend/hoh_carrier_state.sv
rtl/frontend/hoh_search_decim_rom.sv
rtl/frontend/hoh_pss_gen_rom.sv
rtl/frontend/hoh_pss_search_recip.sv
rtl/frontend/hoh_search_decim_stage.sv
rtl/frontend/hoh_search_decim.sv
rtl/frontend/hoh_pss_gen.sv
rtl/frontend/hoh_pss_corr.sv
rtl/frontend/hoh_pss_hyp.sv
rtl/frontend/hoh_pss_peaks.sv
rtl/frontend/hoh_pss_search.sv
