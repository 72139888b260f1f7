[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang hoh_pkg.sv hoh_ingress.sv ingress_counts_formal.sv --top ingress_counts_formal
prep -top ingress_counts_formal
async2sync

[files]
../../../rtl/pkg/hoh_pkg.sv
../../../rtl/frontend/hoh_ingress.sv
ingress_counts_formal.sv
