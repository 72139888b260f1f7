rtl/frontend/hoh_timebase.sv
rtl/frontend/hoh_ingress.sv
rtl/frontend/hoh_capture_ram.sv
