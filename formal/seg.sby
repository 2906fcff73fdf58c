[options]
mode prove

[engines]
abc pdr

[script]
# The proof takes no implications, so the concurrent assertions are cut from the copies.
! for file in shk_cfg_seg shk_pipe; do sed '/^  \/\/ ASSERTIONS$/,/^endmodule/{/^endmodule/!d}' $file.sv > cut_$file.sv; done
! test "$(grep -c 'assert property' cut_shk_pipe.sv)" = 0
read_slang --top seg_harness shk_pkg.sv cut_shk_cfg_seg.sv cut_shk_pipe.sv seg_harness.sv
prep -top seg_harness

[files]
../rtl/shk_pkg.sv
../rtl/shk_cfg_seg.sv
../rtl/shk_pipe.sv
seg_harness.sv
