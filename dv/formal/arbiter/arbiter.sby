[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top wptr_arbiter_formal -G MAX_REPORT_RUN=3 wptr_pkg.sv wptr_rr_arbiter.sv wptr_arbiter.sv wptr_arbiter_formal.sv
prep -top wptr_arbiter_formal

[files]
rtl/common/wptr_pkg.sv
rtl/common/wptr_rr_arbiter.sv
rtl/ingress/wptr_arbiter.sv
dv/formal/arbiter/wptr_arbiter_formal.sv
