+define+WPTR_SIM_FLAT_RAM
rtl/common/wptr_pkg.sv
-f rtl/common/common.f
-f rtl/common/common_sim.f
rtl/instrument/wptr_instrument_m9.sv
rtl/instrument/wptr_instrument_reference.sv
rtl/instrument/wptr_instrument.sv
rtl/instrument/wptr_instrument_checker.sv
dv/unit/instrument/wptr_instrument_tb.sv
