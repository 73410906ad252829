[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top wptr_fifo_formal -G DEPTH=4 -G WIDTH=3 wptr_pkg.sv wptr_ram_input_register.sv wptr_ram_row_mux.sv wptr_ram_row_select.sv wptr_ram_bank_select.sv wptr_ram_1r1w.sv wptr_fifo.sv wptr_fifo_formal.sv
prep -top wptr_fifo_formal

[files]
rtl/common/wptr_pkg.sv
rtl/common/wptr_ram_input_register.sv
rtl/common/wptr_ram_row_mux.sv
rtl/common/wptr_ram_row_select.sv
rtl/common/wptr_ram_bank_select.sv
rtl/common/wptr_ram_1r1w.sv
rtl/common/wptr_fifo.sv
dv/formal/fifo/wptr_fifo_formal.sv
