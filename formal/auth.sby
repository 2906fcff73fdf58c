[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
# The proof takes no implications, so the concurrent assertions are cut from the copies.
! for file in shk_tap shk_auth shk_auth_present; do sed '/^  \/\/ ASSERTIONS$/,/^endmodule/{/^endmodule/!d}' $file.sv > cut_$file.sv; done
! test "$(cat cut_*.sv | grep -c 'assert property')" = 0
read_slang --top auth_harness shk_pkg.sv shk_sync2.sv shk_latch.sv cut_shk_tap.sv cut_shk_auth_present.sv cut_shk_auth.sv auth_formal_pkg.sv auth_model.sv auth_harness.sv
prep -top auth_harness
# The S-box tables become ROMs, whose contents induction would leave free. Map them to logic.
memory_map
opt -fast

[files]
../rtl/shk_pkg.sv
../rtl/shk_sync2.sv
../rtl/shk_latch.sv
../rtl/shk_tap.sv
../rtl/shk_auth_present.sv
../rtl/shk_auth.sv
auth_formal_pkg.sv
../dv/checkers/auth_model.sv
auth_harness.sv
