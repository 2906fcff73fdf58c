[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
# The proof takes no implications, so the concurrent assertions are cut from the copies.
! sed '/^  \/\/ ASSERTIONS$/,/^endmodule/{/^endmodule/!d}' shk_bira_candidate.sv > candidate.sv
! sed '/^  \/\/ ASSERTIONS$/,/^endmodule/{/^endmodule/!d}' shk_bira_engine.sv > engine.sv

# CANDIDATE STORE
# The store is read as its cycle model, not as the latch array of rtl/, because this proof
# runs in the single-clock mode, where the clock is free data and a word's gate could stay
# closed through its write. The rf_latch proof shows that the latch array and the cycle model
# give the same read data in every cycle.
! sed 's/^module shk_rf_1r1w_cycle /module shk_rf_1r1w /' shk_rf_1r1w_cycle.sv > rf.sv
read_slang --top bira_engine_harness shk_pkg.sv rf.sv candidate.sv engine.sv bira_rules.sv bira_engine_harness.sv
prep -top bira_engine_harness
memory -nomap

[files]
../rtl/shk_pkg.sv
../rtl/shk_bira_candidate.sv
../rtl/shk_bira_engine.sv
# proof only, in place of ../rtl/shk_rf_1r1w.sv
shk_rf_1r1w_cycle.sv
bira_rules.sv
bira_engine_harness.sv
