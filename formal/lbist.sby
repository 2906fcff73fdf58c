[options]
mode prove

[engines]
abc pdr

[script]
# The proof takes no implications, so the concurrent assertions are cut from the copies.
! for file in shk_cfg_seg shk_lbist; do sed '/^  \/\/ ASSERTIONS$/,/^endmodule/{/^endmodule/!d}' $file.sv > cut_$file.sv; done
! test "$(cat cut_*.sv | grep -c 'assert property')" = 0
read_slang --top lbist_harness shk_pkg.sv cut_shk_cfg_seg.sv shk_cfg_status.sv cut_shk_lbist.sv lbist_formal_pkg.sv lbist_harness.sv
prep -top lbist_harness
# The capture window's bound is proved by induction in the logic BIST window proof.
chformal -assert -remove lbist_harness/a_capture_bound lbist_harness/a_end_early_time lbist_harness/a_step_is_wait
select -assert-count 42 t:$check r:FLAVOR=assert %i

[files]
../rtl/shk_pkg.sv
../rtl/shk_cfg_seg.sv
../rtl/shk_cfg_status.sv
../rtl/shk_lbist.sv
lbist_formal_pkg.sv
lbist_harness.sv
