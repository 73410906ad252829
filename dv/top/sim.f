+define+WPTR_SIM_FLAT_RAM
-f rtl/top/top_sim.f
-f dv/top/tb.f
dv/top/wptr_tb_cover.sv
