-f rtl/hoh_sim.f
-f dv/tb/hoh_tb.f
rtl/top/hoh_receiver_top.sv
dv/tb/tb_receiver.sv
-f dv/tb/hoh_cover.f
