[options]
mode bmc
depth 18

[engines]
smtbmc bitwuzla

[script]
read_slang hoh_pkg.sv hoh_sched_pkg.sv hoh_rotator_table_pkg.sv hoh_rotator.sv rot_phase_formal.sv --top rot_phase_formal
prep -top rot_phase_formal
async2sync

[files]
../../../rtl/pkg/hoh_pkg.sv
../../../rtl/sched/hoh_sched_pkg.sv
../../../rtl/sched/hoh_rotator_table_pkg.sv
../../../rtl/sched/hoh_rotator.sv
rot_phase_formal.sv
