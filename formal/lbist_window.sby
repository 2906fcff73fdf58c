[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
# The same model as the logic BIST proof, with only the capture window's properties and the
# invariants that make them inductive. PDR steps through every count of the window on them.
! for file in shk_cfg_seg shk_lbist; do sed '/^  \/\/ ASSERTIONS$/,/^endmodule/{/^endmodule/!d}' $file.sv > cut_$file.sv; done
! test "$(cat cut_*.sv | grep -c 'assert property')" = 0
read_slang --top lbist_harness shk_pkg.sv cut_shk_cfg_seg.sv shk_cfg_status.sv cut_shk_lbist.sv lbist_formal_pkg.sv lbist_harness.sv
prep -top lbist_harness
select -set window lbist_harness/a_capture_bound lbist_harness/a_end_early_time lbist_harness/a_step_is_wait lbist_harness/a_step_in_load lbist_harness/a_run_size lbist_harness/a_cfg_held lbist_harness/a_idle_still lbist_harness/a_loads_match lbist_harness/a_last_load lbist_harness/a_own lbist_harness/a_request_owned lbist_harness/a_no_shift_in_request
chformal -assert -remove t:$check @window %d
select -assert-count 12 t:$check r:FLAVOR=assert %i

[files]
../rtl/shk_pkg.sv
../rtl/shk_cfg_seg.sv
../rtl/shk_cfg_status.sv
../rtl/shk_lbist.sv
lbist_formal_pkg.sv
lbist_harness.sv
