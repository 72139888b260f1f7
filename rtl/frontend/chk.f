rtl/frontend/hoh_timebase_chk.sv
rtl/frontend/hoh_ingress_chk.sv
rtl/frontend/hoh_capture_ram_chk.sv
