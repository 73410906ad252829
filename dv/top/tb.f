+incdir+dv/model
+incdir+dv/top
dv/model/wptr_model_types_pkg.sv
dv/model/wptr_model_pkg.sv
dv/top/wptr_tb_pkg.sv
dv/top/wptr_tb_stream_source.sv
dv/top/wptr_tb_stream_sink.sv
dv/top/wptr_tb_strategy.sv
dv/top/wptr_tb_venue.sv
dv/top/wptr_tb_feed.sv
dv/top/wptr_tb_axil_host.sv
dv/top/wptr_tb_load_host.sv
dv/top/wptr_tb_audit_memory.sv
dv/top/wptr_top_tb.sv
