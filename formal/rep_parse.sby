[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
# The proof takes no implications, so the concurrent assertions are cut from the copy.
! sed '/^  \/\/ ASSERTIONS$/,/^endmodule/{/^endmodule/!d}' shk_rep_parse.sv > parse.sv
read_slang --top rep_parse_harness shk_pkg.sv parse.sv rep_parse_formal_pkg.sv rep_parse_harness.sv
prep -top rep_parse_harness

[files]
../rtl/shk_pkg.sv
../rtl/shk_rep_parse.sv
rep_parse_formal_pkg.sv
rep_parse_harness.sv
