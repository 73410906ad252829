[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 12
cover: mode cover
cover: depth 24

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -D WPTR_SIM_FLAT_RAM --top wptr_audit_writer_formal -G AUDIT_BUFFER_RECORDS=32 wptr_pkg.sv wptr_ram_input_register.sv wptr_ram_row_mux.sv wptr_ram_row_select.sv wptr_ram_bank_select.sv wptr_ram_1r1w.sv wptr_fifo.sv wptr_skid.sv wptr_audit_writer.sv wptr_audit_writer_formal.sv
prep -top wptr_audit_writer_formal

[files]
rtl/common/wptr_pkg.sv
rtl/common/wptr_ram_input_register.sv
rtl/common/wptr_ram_row_mux.sv
rtl/common/wptr_ram_row_select.sv
rtl/common/wptr_ram_bank_select.sv
rtl/common/wptr_ram_1r1w.sv
rtl/common/wptr_fifo.sv
rtl/common/wptr_skid.sv
rtl/audit/wptr_audit_writer.sv
dv/formal/audit_writer/wptr_audit_writer_formal.sv
