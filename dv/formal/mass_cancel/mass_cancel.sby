[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 38
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top wptr_mass_cancel_formal wptr_pkg.sv wptr_csr_pkg.sv wptr_order_links_pkg.sv wptr_mass_cancel_pkg.sv wptr_mass_cancel_credit.sv wptr_mass_cancel_flags.sv wptr_mass_cancel.sv wptr_mass_cancel_formal.sv
prep -top wptr_mass_cancel_formal

[files]
rtl/common/wptr_pkg.sv
rtl/csr/wptr_csr_pkg.sv
rtl/order/wptr_order_links_pkg.sv
rtl/mass_cancel/wptr_mass_cancel_pkg.sv
rtl/mass_cancel/wptr_mass_cancel_credit.sv
rtl/mass_cancel/wptr_mass_cancel_flags.sv
rtl/mass_cancel/wptr_mass_cancel.sv
dv/formal/mass_cancel/wptr_mass_cancel_formal.sv
