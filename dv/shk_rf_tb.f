rf_tb/shk_rf_tb_pkg.sv
rf_tb/shk_rf_lane.sv
rf_tb/shk_rf_tb.sv
