+incdir+engine_tb
engine_tb/shk_engine_tb.sv
