+define+WPTR_SIM_FLAT_RAM
rtl/common/wptr_pkg.sv
-f rtl/common/common.f
-f rtl/common/common_sim.f
rtl/position/wptr_position_pkg.sv
rtl/position/wptr_position_delay.sv
rtl/position/wptr_position_scale.sv
rtl/position/wptr_position_store.sv
rtl/position/wptr_position_lookup.sv
rtl/position/wptr_position_merge.sv
rtl/position/wptr_position_headroom.sv
rtl/position/wptr_position_vote.sv
rtl/position/wptr_position_update.sv
rtl/position/wptr_position.sv
rtl/position/wptr_position_checker.sv
dv/unit/position/wptr_position_model_pkg.sv
dv/unit/position/wptr_position_tb.sv
