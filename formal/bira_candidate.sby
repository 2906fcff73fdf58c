[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
# The proof takes no implications, so the concurrent assertions are cut from the copy.
! sed '/^  \/\/ ASSERTIONS$/,/^endmodule/{/^endmodule/!d}' shk_bira_candidate.sv > candidate.sv
read_slang --top bira_candidate_harness shk_pkg.sv candidate.sv bira_rules.sv bira_candidate_harness.sv
prep -top bira_candidate_harness

[files]
../rtl/shk_pkg.sv
../rtl/shk_bira_candidate.sv
bira_rules.sv
bira_candidate_harness.sv
