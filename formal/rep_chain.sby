[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
# The proof takes no implications, so the concurrent assertions are cut from the copies.
! for file in shk_cfg_seg shk_rep_walk shk_rep_otp shk_rep_parse shk_rep_prog shk_rep; do sed '/^  \/\/ ASSERTIONS$/,/^endmodule/{/^endmodule/!d}' $file.sv > cut_$file.sv; done
! test "$(cat cut_*.sv | grep -c 'assert property')" = 0
read_slang --top rep_chain_harness shk_pkg.sv cut_shk_cfg_seg.sv shk_cfg_status.sv cut_shk_rep_walk.sv cut_shk_rep_otp.sv cut_shk_rep_parse.sv cut_shk_rep_prog.sv cut_shk_rep.sv rep_parse_formal_pkg.sv rep_chain_harness.sv
prep -top rep_chain_harness

[files]
../rtl/shk_pkg.sv
../rtl/shk_cfg_seg.sv
../rtl/shk_cfg_status.sv
../rtl/shk_rep_walk.sv
../rtl/shk_rep_otp.sv
../rtl/shk_rep_parse.sv
../rtl/shk_rep_prog.sv
../rtl/shk_rep.sv
rep_parse_formal_pkg.sv
rep_chain_harness.sv
