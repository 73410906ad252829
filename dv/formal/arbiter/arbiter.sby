[tasks]
prove prove_mode ports
cover cover_mode ports
prove_steps prove_mode steps
cover_steps cover_mode steps

[options]
prove_mode: mode prove
cover_mode: mode cover
cover_mode: depth 40

[engines]
prove_mode: abc pdr
cover_mode: smtbmc yices

[script]
ports: read_slang --top wptr_arbiter_formal -G MAX_REPORT_RUN=3 -G MAX_STEP_RUN=2 -G FREE_STEPS=0 wptr_pkg.sv wptr_rr_arbiter.sv wptr_arbiter.sv wptr_arbiter_formal.sv
steps: read_slang --top wptr_arbiter_formal -G MAX_REPORT_RUN=3 -G MAX_STEP_RUN=2 -G FREE_STEPS=1 wptr_pkg.sv wptr_rr_arbiter.sv wptr_arbiter.sv wptr_arbiter_formal.sv
prep -top wptr_arbiter_formal

[files]
rtl/common/wptr_pkg.sv
rtl/common/wptr_rr_arbiter.sv
rtl/ingress/wptr_arbiter.sv
dv/formal/arbiter/wptr_arbiter_formal.sv
