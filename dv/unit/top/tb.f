-f rtl/hoh_sim.f
dv/tb/hoh_axil_if.sv
dv/tb/hoh_axi_wr_if.sv
dv/unit/top/tb_top_smoke.sv
