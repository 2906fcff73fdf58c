[options]
mode bmc
depth 24

[engines]
# ABC's BMC reaches depth 24 in about two thirds of the SMT engine's time.
abc bmc3

[script]
# The proof takes no implications, so the concurrent assertions are cut from the copies.
! for file in shk_cfg_seg shk_cfg_status shk_node; do sed '/^  \/\/ ASSERTIONS$/,/^endmodule/{/^endmodule/!d}' $file.sv > cut_$file.sv; done
read_slang --top node_harness shk_pkg.sv cut_shk_cfg_seg.sv cut_shk_cfg_status.sv cut_shk_node.sv node_harness.sv
prep -top node_harness

[files]
../rtl/shk_pkg.sv
../rtl/shk_cfg_seg.sv
../rtl/shk_cfg_status.sv
../rtl/shk_node.sv
node_harness.sv
