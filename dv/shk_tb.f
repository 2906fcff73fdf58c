+incdir+tb
+incdir+tests
tb/core_model.sv
tb/mem_model.sv
tb/shk_tb.sv
