rtl/eq/hoh_eq_tables_pkg.sv
rtl/eq/hoh_eq_pkg.sv
rtl/eq/hoh_eq_pilots.sv
rtl/eq/hoh_eq_capture.sv
rtl/eq/hoh_eq_reader.sv
rtl/eq/hoh_eq_recip.sv
rtl/eq/hoh_eq_mimo.sv
rtl/eq/hoh_eq_out.sv
rtl/eq/hoh_equalizer.sv
