rtl/common/wptr_pkg.sv
rtl/common/wptr_reset_sync.sv
rtl/common/wptr_ram_1r1w.sv
rtl/common/wptr_ram_1rw.sv
rtl/common/wptr_fifo.sv
rtl/common/wptr_skid.sv
rtl/common/wptr_rr_arbiter.sv
rtl/common/wptr_hash_crc32c.sv
rtl/ingress/wptr_init.sv
rtl/ingress/wptr_ingress_port.sv
rtl/ingress/wptr_arbiter.sv
rtl/ingress/wptr_sequencer.sv
rtl/egress/wptr_egress_credit.sv
rtl/egress/wptr_egress_stream.sv
rtl/egress/wptr_egress.sv
rtl/audit/wptr_audit_claim.sv
rtl/audit/wptr_audit_writer.sv
rtl/audit/wptr_audit.sv
