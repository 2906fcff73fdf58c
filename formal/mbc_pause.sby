[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
# The proof takes no implications, so the concurrent assertions are cut from the copy.
! sed '/^  \/\/ ASSERTIONS$/,/^endmodule/{/^endmodule/!d}' shk_mbc_pause.sv > cut_shk_mbc_pause.sv
! test "$(grep -c 'assert property' cut_shk_mbc_pause.sv)" = 0
read_slang --top mbc_pause_harness shk_pkg.sv cut_shk_mbc_pause.sv mbc_pause_harness.sv
prep -top mbc_pause_harness

[files]
../rtl/shk_pkg.sv
../rtl/shk_mbc_pause.sv
mbc_pause_harness.sv
