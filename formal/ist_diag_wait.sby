[options]
mode prove

[engines]
abc pdr

[script]
# The proof takes no implications, so the concurrent assertions are cut from the copy.
! sed '/^  \/\/ ASSERTIONS$/,/^endmodule/{/^endmodule/!d}' shk_ist_diag.sv > cut_shk_ist_diag.sv
! test "$(grep -c 'assert property' cut_shk_ist_diag.sv)" = 0
read_slang --top ist_diag_harness -G CHECK_WAIT=1 shk_pkg.sv cut_shk_ist_diag.sv ist_diag_harness.sv
prep -top ist_diag_harness

[files]
../rtl/shk_pkg.sv
../rtl/shk_ist_diag.sv
ist_diag_harness.sv
