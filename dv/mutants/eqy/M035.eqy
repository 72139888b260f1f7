# the noise mantissa of the equalizer's reader, original against the mutant whose cast is one bit
# wider before the value is assigned to the narrower mantissa
# The SAT strategy goes first, and the SMT strategy takes the partitions with multiplies. The
# constant tables are mapped to logic, which the SMT engine needs.
[gold]
read_slang rtl/pkg/hoh_pkg.sv rtl/sched/hoh_sched_pkg.sv rtl/est/hoh_chan_pkg.sv rtl/eq/hoh_eq_tables_pkg.sv rtl/eq/hoh_eq_pkg.sv rtl/eq/hoh_eq_reader.sv --top hoh_eq_reader
prep -top hoh_eq_reader
memory_map
opt_clean

[gate]
read_slang rtl/pkg/hoh_pkg.sv rtl/sched/hoh_sched_pkg.sv rtl/est/hoh_chan_pkg.sv rtl/eq/hoh_eq_tables_pkg.sv rtl/eq/hoh_eq_pkg.sv @MUTANT@ --top hoh_eq_reader
prep -top hoh_eq_reader
memory_map
opt_clean

[strategy sat]
use sat
depth 4

[strategy sby]
use sby
depth 4
engine smtbmc yices
