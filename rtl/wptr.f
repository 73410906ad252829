rtl/common/wptr_pkg.sv
rtl/common/wptr_reset_sync.sv
rtl/common/wptr_ram_input_register.sv
rtl/common/wptr_ram_row_mux.sv
rtl/common/wptr_ram_row_select.sv
rtl/common/wptr_ram_bank_select.sv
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
rtl/egress/wptr_egress_queue.sv
rtl/egress/wptr_egress.sv
rtl/audit/wptr_audit_claim.sv
rtl/audit/wptr_audit_writer.sv
rtl/audit/wptr_audit.sv
rtl/instrument/wptr_instrument_m9.sv
rtl/instrument/wptr_instrument_reference.sv
rtl/instrument/wptr_instrument.sv
rtl/account/wptr_account.sv
rtl/bank/wptr_bank_decode.sv
rtl/bank/wptr_bank_write.sv
rtl/bank/wptr_bank_read.sv
rtl/bank/wptr_bank.sv
rtl/arith/wptr_arith_csa.sv
rtl/arith/wptr_arith_csa_tree.sv
rtl/arith/wptr_arith_booth.sv
rtl/arith/wptr_arith_adder.sv
rtl/arith/wptr_arith_compare.sv
rtl/arith/wptr_arith_delay.sv
rtl/arith/wptr_arith_multiplier.sv
rtl/arith/wptr_arith_divisible.sv
rtl/arith/wptr_arith_tick_band.sv
rtl/arith/wptr_arith_collar.sv
rtl/arith/wptr_arith_stale.sv
rtl/arith/wptr_arith_limits.sv
rtl/arith/wptr_arith.sv
rtl/decision/wptr_decision_pkg.sv
rtl/decision/wptr_decision_ring.sv
rtl/decision/wptr_decision_operands.sv
rtl/decision/wptr_decision.sv
rtl/csr/wptr_csr_pkg.sv
rtl/csr/wptr_csr_query.sv
rtl/csr/wptr_csr_counters.sv
rtl/csr/wptr_csr.sv
rtl/order/wptr_order_links_pkg.sv
rtl/order/wptr_order_pkg.sv
rtl/order/wptr_order_index.sv
rtl/order/wptr_order_free.sv
rtl/order/wptr_order_links.sv
rtl/order/wptr_order_resolve.sv
rtl/order/wptr_order_decide.sv
rtl/order/wptr_order_commit.sv
rtl/order/wptr_order.sv
rtl/mass_cancel/wptr_mass_cancel_pkg.sv
rtl/mass_cancel/wptr_mass_cancel_flags.sv
rtl/mass_cancel/wptr_mass_cancel_credit.sv
rtl/mass_cancel/wptr_mass_cancel.sv
rtl/position/wptr_position_pkg.sv
rtl/position/wptr_position_delay.sv
rtl/position/wptr_position_scale.sv
rtl/position/wptr_position_store.sv
rtl/position/wptr_position_lookup.sv
rtl/position/wptr_position_merge.sv
rtl/position/wptr_position_headroom.sv
rtl/position/wptr_position_vote.sv
rtl/position/wptr_position_update.sv
rtl/position/wptr_position.sv
rtl/rate/wptr_rate_pkg.sv
rtl/rate/wptr_rate_prepare.sv
rtl/rate/wptr_rate_bucket.sv
rtl/rate/wptr_rate.sv
rtl/top/wptr_top.sv
