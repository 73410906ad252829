[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 44

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top wptr_egress_queue_formal -G PORTS=4 -G DEPTH=4 -G ENTRY_W=3 wptr_pkg.sv wptr_ram_input_register.sv wptr_ram_row_mux.sv wptr_ram_row_select.sv wptr_ram_bank_select.sv wptr_ram_1r1w.sv wptr_egress_stream.sv wptr_egress_queue.sv wptr_egress_queue_formal.sv
prep -top wptr_egress_queue_formal

[files]
rtl/common/wptr_pkg.sv
rtl/common/wptr_ram_input_register.sv
rtl/common/wptr_ram_row_mux.sv
rtl/common/wptr_ram_row_select.sv
rtl/common/wptr_ram_bank_select.sv
rtl/common/wptr_ram_1r1w.sv
rtl/egress/wptr_egress_stream.sv
rtl/egress/wptr_egress_queue.sv
dv/formal/egress_queue/wptr_egress_queue_formal.sv
