[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
# The proof takes no implications, so the concurrent assertions are cut from the copies.
! sed '/^  \/\/ ASSERTIONS$/,/^endmodule/{/^endmodule/!d}' shk_bira_candidate.sv > candidate.sv
! sed '/^  \/\/ ASSERTIONS$/,/^endmodule/{/^endmodule/!d}' shk_bira_engine.sv > engine.sv
! sed '/^  \/\/ ASSERTIONS$/,/^endmodule/{/^endmodule/!d}' shk_rf_1r1w.sv > rf.sv
read_slang --top bira_engine_harness shk_pkg.sv rf.sv candidate.sv engine.sv bira_rules.sv bira_engine_harness.sv
prep -top bira_engine_harness
memory -nomap

[files]
../rtl/shk_pkg.sv
../rtl/shk_rf_1r1w.sv
../rtl/shk_bira_candidate.sv
../rtl/shk_bira_engine.sv
bira_rules.sv
bira_engine_harness.sv
