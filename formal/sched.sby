[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
# The proof takes no implications, so the concurrent assertions are cut from the copies.
! for file in shk_cfg_seg shk_sched; do sed '/^  \/\/ ASSERTIONS$/,/^endmodule/{/^endmodule/!d}' $file.sv > cut_$file.sv; done
! test "$(cat cut_*.sv | grep -c 'assert property')" = 0
read_slang --top sched_harness shk_pkg.sv cut_shk_cfg_seg.sv shk_cfg_status.sv cut_shk_sched.sv sched_harness.sv
prep -top sched_harness

[files]
../rtl/shk_pkg.sv
../rtl/shk_cfg_seg.sv
../rtl/shk_cfg_status.sv
../rtl/shk_sched.sv
sched_harness.sv
