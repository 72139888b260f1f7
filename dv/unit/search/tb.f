rtl/pkg/hoh_pkg.sv
-f rtl/lib/files.f
-f rtl/macros/files.f
rtl/frontend/hoh_search_decim_rom.sv
rtl/frontend/hoh_search_decim_stage.sv
rtl/frontend/hoh_search_decim.sv
rtl/frontend/hoh_pss_gen_rom.sv
rtl/frontend/hoh_pss_gen.sv
rtl/frontend/hoh_pss_search_recip.sv
rtl/frontend/hoh_pss_corr.sv
rtl/frontend/hoh_pss_hyp.sv
rtl/frontend/hoh_pss_peaks.sv
rtl/frontend/hoh_pss_search.sv
rtl/frontend/hoh_search_decim_stage_chk.sv
rtl/frontend/hoh_search_decim_chk.sv
rtl/frontend/hoh_pss_gen_chk.sv
rtl/frontend/hoh_pss_corr_chk.sv
rtl/frontend/hoh_pss_hyp_chk.sv
rtl/frontend/hoh_pss_peaks_chk.sv
rtl/frontend/hoh_pss_search_chk.sv
dv/unit/search/tb_hoh_pss_gen.sv
dv/unit/search/tb_hoh_search_decim.sv
dv/unit/search/tb_hoh_pss_search.sv
