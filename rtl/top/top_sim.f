-f rtl/wptr.f
-f rtl/common/common_sim.f
rtl/ingress/wptr_init_checker.sv
rtl/ingress/wptr_ingress_port_checker.sv
rtl/ingress/wptr_arbiter_checker.sv
rtl/ingress/wptr_sequencer_checker.sv
rtl/egress/wptr_egress_queue_checker.sv
rtl/egress/wptr_egress_checker.sv
rtl/audit/wptr_audit_checker.sv
rtl/instrument/wptr_instrument_checker.sv
rtl/account/wptr_account_checker.sv
rtl/bank/wptr_bank_checker.sv
rtl/arith/wptr_arith_checker.sv
rtl/decision/wptr_decision_checker.sv
rtl/csr/wptr_csr_checker.sv
rtl/csr/wptr_csr_counters_checker.sv
rtl/order/wptr_order_checker.sv
rtl/order/wptr_order_index_checker.sv
rtl/order/wptr_order_free_checker.sv
rtl/order/wptr_order_links_checker.sv
rtl/mass_cancel/wptr_mass_cancel_checker.sv
rtl/position/wptr_position_checker.sv
rtl/rate/wptr_rate_checker.sv
rtl/top/wptr_top_port_checker.sv
rtl/top/wptr_top_checker.sv
