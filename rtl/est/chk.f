rtl/est/hoh_cp_corr_chk.sv
