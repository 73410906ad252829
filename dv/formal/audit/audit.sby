[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 28

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top wptr_audit_formal -G AUDIT_BUFFER_RECORDS=4 wptr_pkg.sv wptr_ram_input_register.sv wptr_ram_row_mux.sv wptr_ram_row_select.sv wptr_ram_bank_select.sv wptr_ram_1r1w.sv wptr_fifo.sv wptr_skid.sv wptr_audit_claim.sv wptr_audit_writer.sv wptr_audit.sv wptr_audit_formal.sv
prep -top wptr_audit_formal

[files]
rtl/common/wptr_pkg.sv
rtl/common/wptr_ram_input_register.sv
rtl/common/wptr_ram_row_mux.sv
rtl/common/wptr_ram_row_select.sv
rtl/common/wptr_ram_bank_select.sv
rtl/common/wptr_ram_1r1w.sv
rtl/common/wptr_fifo.sv
rtl/common/wptr_skid.sv
rtl/audit/wptr_audit_claim.sv
rtl/audit/wptr_audit_writer.sv
rtl/audit/wptr_audit.sv
dv/formal/audit/wptr_audit_formal.sv
