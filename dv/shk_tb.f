+incdir+tb
+incdir+tests
tb/core_model.sv
tb/mem_model.sv
tb/otp_model.sv
tb/axi_mem_model.sv
tb/shk_tb.sv
checkers/node_order_check.sv
checkers/rep_parse_check.sv
checkers/rep_chain_check.sv
checkers/hold_check.sv
../formal/lbist_formal_pkg.sv
checkers/lbist_check.sv
checkers/auth_model.sv
checkers/auth_check.sv
checkers/fbm_check.sv
