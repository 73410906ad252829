rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_128x64.sv
rtl/common/wptr_reset_sync_checker.sv
rtl/common/wptr_ram_row_select_checker.sv
rtl/common/wptr_ram_1r1w_checker.sv
rtl/common/wptr_ram_1rw_checker.sv
rtl/common/wptr_fifo_checker.sv
rtl/common/wptr_skid_checker.sv
rtl/common/wptr_rr_arbiter_checker.sv
rtl/common/wptr_hash_crc32c_checker.sv
