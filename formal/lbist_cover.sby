[options]
mode cover
depth 70

[engines]
smtbmc yices

[script]
# The same model as the logic BIST proof. Every cover must be reached, which shows that its
# assumptions leave a full run and both kinds of overrun in reach. A configuration takes about
# fifty shifts to load, and the longest cover was reached at step 66.
! for file in shk_cfg_seg shk_lbist; do sed '/^  \/\/ ASSERTIONS$/,/^endmodule/{/^endmodule/!d}' $file.sv > cut_$file.sv; done
! test "$(cat cut_*.sv | grep -c 'assert property')" = 0
read_slang --top lbist_harness shk_pkg.sv cut_shk_cfg_seg.sv shk_cfg_status.sv cut_shk_lbist.sv lbist_formal_pkg.sv lbist_harness.sv
prep -top lbist_harness

[files]
../rtl/shk_pkg.sv
../rtl/shk_cfg_seg.sv
../rtl/shk_cfg_status.sv
../rtl/shk_lbist.sv
lbist_formal_pkg.sv
lbist_harness.sv
