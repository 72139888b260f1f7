# the bank loop of the capture store, original against the mutant that runs one bank too far
[gold]
read_slang --blackboxed-module hoh_ram_sp rtl/pkg/hoh_pkg.sv rtl/lib/hoh_ram_pkg.sv rtl/lib/hoh_ram_sp.sv -f rtl/macros/files.f rtl/frontend/hoh_capture_ram.sv --top hoh_capture_ram
prep -top hoh_capture_ram

[gate]
read_slang --blackboxed-module hoh_ram_sp rtl/pkg/hoh_pkg.sv rtl/lib/hoh_ram_pkg.sv rtl/lib/hoh_ram_sp.sv -f rtl/macros/files.f @MUTANT@ --top hoh_capture_ram
prep -top hoh_capture_ram

[strategy sat]
use sat
depth 4
