[options]
mode bmc
depth 14

[engines]
abc bmc3

[script]
read_slang -G PROGRESS=0 -G ADMIT_AHEAD=1 hoh_pkg.sv hoh_sched_pkg.sv hoh_ram_pkg.sv hoh_ram_1r1w.sv fakeram7_64x256.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv fakeram7_256x256.sv fakeram7_128x64.sv fakeram7_2048x39.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x28.sv hoh_edf_queue.sv sched_deadline_formal.sv --top sched_deadline_formal
prep -top sched_deadline_formal
async2sync

[files]
../../../rtl/pkg/hoh_pkg.sv
../../../rtl/sched/hoh_sched_pkg.sv
../../../rtl/lib/hoh_ram_pkg.sv
../../../rtl/lib/hoh_ram_1r1w.sv
../../../rtl/macros/fakeram7_64x256.sv
../../../rtl/macros/fakeregfile_32x46.sv
../../../rtl/macros/fakeregfile_64x64.sv
../../../rtl/macros/fakeregfile_128x64.sv
../../../rtl/macros/fakeram7_256x256.sv
../../../rtl/macros/fakeram7_128x64.sv
../../../rtl/macros/fakeram7_2048x39.sv
../../../rtl/macros/fakeram7_256x32.sv
../../../rtl/macros/fakeram7_256x34.sv
../../../rtl/macros/fakeram7_64x21.sv
../../../rtl/macros/fakeram7_64x25.sv
../../../rtl/macros/fakeram7_64x28.sv
../../../rtl/sched/hoh_edf_queue.sv
sched_deadline_formal.sv
