[options]
mode bmc
depth 11

[engines]
abc bmc3

[script]
read_slang hoh_pkg.sv hoh_sched_pkg.sv formal_operand_pkg.sv hoh_rotator_table_pkg.sv hoh_rotator.sv rot_phase_formal.sv --top rot_phase_formal
prep -top rot_phase_formal
async2sync

[files]
../../../rtl/pkg/hoh_pkg.sv
../../../rtl/sched/hoh_sched_pkg.sv
../../../rtl/sched/hoh_rotator_table_pkg.sv
../../../rtl/sched/hoh_rotator.sv
formal_operand_pkg.sv
rot_phase_formal.sv
