[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
# MUTANT COPY
# Row M038 of doc/mutants.rst, applied to its line only, which is found by its text.
! mkdir -p mutant
! sed "s/^\( *\)last_load_r <= 1'b0;\$/\1last_load_r <= 1'b1;/" shk_lbist.sv > mutant/shk_lbist.sv
! test "$(diff shk_lbist.sv mutant/shk_lbist.sv | grep -c '^[<>]')" = 2

# The proof takes no implications, so the concurrent assertions are cut from all copies.
! sed '/^  \/\/ ASSERTIONS$/,/^endmodule/{/^endmodule/!d}' shk_cfg_seg.sv > cut_shk_cfg_seg.sv
! sed '/^  \/\/ ASSERTIONS$/,/^endmodule/{/^endmodule/!d}' shk_lbist.sv > golden_lbist.sv
! sed -e '/^  \/\/ ASSERTIONS$/,/^endmodule/{/^endmodule/!d}' -e 's/^module shk_lbist$/module shk_lbist_m038/' mutant/shk_lbist.sv > mutant_lbist.sv
! grep -q '^module shk_lbist_m038$' mutant_lbist.sv
! test "$(cat cut_shk_cfg_seg.sv golden_lbist.sv mutant_lbist.sv | grep -c 'assert property')" = 0

read_slang --top mutant_m038_miter shk_pkg.sv cut_shk_cfg_seg.sv shk_cfg_status.sv golden_lbist.sv mutant_lbist.sv mutant_m038_miter.sv
prep -top mutant_m038_miter

[files]
../rtl/shk_pkg.sv
../rtl/shk_cfg_seg.sv
../rtl/shk_cfg_status.sv
../rtl/shk_lbist.sv
mutant_m038_miter.sv
