[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL hoh_pkg.sv hoh_sched_pkg.sv hoh_reservations.sv sched_owner_formal.sv --top sched_owner_formal
prep -top sched_owner_formal
async2sync

[files]
../../../rtl/pkg/hoh_pkg.sv
../../../rtl/sched/hoh_sched_pkg.sv
../../../rtl/sched/hoh_reservations.sv
sched_owner_formal.sv
