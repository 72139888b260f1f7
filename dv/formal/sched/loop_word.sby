[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read_slang hoh_pkg.sv hoh_sched_pkg.sv formal_operand_pkg.sv hoh_loop_params.sv loop_word_formal.sv --top loop_word_formal
prep -top loop_word_formal
async2sync

[files]
../../../rtl/pkg/hoh_pkg.sv
../../../rtl/sched/hoh_sched_pkg.sv
../../../rtl/sched/hoh_loop_params.sv
formal_operand_pkg.sv
loop_word_formal.sv
