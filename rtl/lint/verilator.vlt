`verilator_config

// packages
// Every lint pass reads every package, and a unit top uses only part of each, so unused
// constants and the fields that helper functions do not copy are waived in package files alone.
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*_pkg.sv"

// pass over every file
// That pass elaborates every module that nothing instantiates, the macro models and the unit
// tops among them, so several tops are expected there.
lint_off -rule MULTITOP

// bound checkers
// A checker's assertions read the reset outside a flop, which is counted as synchronous use of
// the asynchronous reset. The pass over every file names it hierarchically (hoh_x.rst_n).
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n'"
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n_async_i'"

// core checker
// The core checker samples the synchronized reset as data to check that every port is quiet while
// it is low, so the reset synchronizer's output flop is seen used both ways.
lint_off -rule SYNCASYNCNET -file "*" -match "*u_reset_sync.release_q'"

// receiver build
// With four entries per carrier the top bit of the 3-bit entry field is always zero, so the
// functions that turn an entry number into a table index leave it unread in that build only.
lint_off -rule UNUSEDSIGNAL -file "rtl/est/hoh_track_queue.sv" -match "*'entry'[2]*"
lint_off -rule UNUSEDSIGNAL -file "rtl/ctrl/hoh_cell_table.sv" -match "*'entry'[2]*"
lint_off -rule UNUSEDSIGNAL -file "rtl/ctrl/hoh_record_asm.sv" -match "*'entry'[2]*"
lint_off -rule UNUSEDSIGNAL -file "rtl/ctrl/hoh_regs.sv" -match "*'number'[2]*"
lint_off -rule UNUSEDSIGNAL -file "rtl/ctrl/hoh_regs_global.sv" -match "*'number'[2]*"
lint_off -rule UNUSEDSIGNAL -file "rtl/ctrl/hoh_record_slots.sv" -match "*'track_entry_i'[2]*"
