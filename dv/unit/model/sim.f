+incdir+dv/model
+incdir+dv/unit/model
dv/model/wptr_model_types_pkg.sv
dv/model/wptr_model_pkg.sv
dv/unit/model/wptr_model_tb.sv
