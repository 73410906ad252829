[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top wptr_egress_credit_formal wptr_pkg.sv wptr_egress_credit.sv wptr_egress_credit_formal.sv
prep -top wptr_egress_credit_formal
cover: chformal -assert -remove

[files]
rtl/common/wptr_pkg.sv
rtl/egress/wptr_egress_credit.sv
dv/formal/egress_credit/wptr_egress_credit_formal.sv
