rtl/common/wptr_pkg.sv
-f rtl/common/common.f
-f rtl/common/common_sim.f
rtl/bank/wptr_bank_decode.sv
rtl/bank/wptr_bank_write.sv
rtl/bank/wptr_bank_read.sv
rtl/bank/wptr_bank.sv
rtl/bank/wptr_bank_checker.sv
dv/unit/bank/wptr_bank_tb.sv
