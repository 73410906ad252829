[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 32

[engines]
prove: smtbmc boolector
cover: smtbmc yices

[script]
read_slang --top wptr_order_free_formal -G SLOTS=12 wptr_pkg.sv wptr_order_links_pkg.sv wptr_order_pkg.sv wptr_ram_input_register.sv wptr_ram_row_mux.sv wptr_ram_row_select.sv wptr_ram_bank_select.sv wptr_ram_1r1w.sv wptr_order_free.sv wptr_order_free_formal.sv
prep -top wptr_order_free_formal
memory_map

[files]
rtl/common/wptr_pkg.sv
rtl/order/wptr_order_links_pkg.sv
rtl/order/wptr_order_pkg.sv
rtl/common/wptr_ram_input_register.sv
rtl/common/wptr_ram_row_mux.sv
rtl/common/wptr_ram_row_select.sv
rtl/common/wptr_ram_bank_select.sv
rtl/common/wptr_ram_1r1w.sv
rtl/order/wptr_order_free.sv
dv/formal/order_free/wptr_order_free_formal.sv
