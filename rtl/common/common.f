rtl/common/wptr_reset_sync.sv
rtl/common/wptr_ram_input_register.sv
rtl/common/wptr_ram_row_mux.sv
rtl/common/wptr_ram_row_select.sv
rtl/common/wptr_ram_bank_select.sv
rtl/common/wptr_ram_1r1w.sv
rtl/common/wptr_ram_1rw.sv
rtl/common/wptr_fifo.sv
rtl/common/wptr_skid.sv
rtl/common/wptr_rr_arbiter.sv
rtl/common/wptr_hash_crc32c.sv
