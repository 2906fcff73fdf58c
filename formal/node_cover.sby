[options]
mode cover
depth 24

[engines]
smtbmc yices

[script]
# The same model as the node proof. Every cover must be reached, which shows that its depth
# takes in a field crossing into the last word, an offset change and a split slice.
! for file in shk_cfg_seg shk_cfg_status shk_node; do sed '/^  \/\/ ASSERTIONS$/,/^endmodule/{/^endmodule/!d}' $file.sv > cut_$file.sv; done
read_slang --top node_harness shk_pkg.sv cut_shk_cfg_seg.sv cut_shk_cfg_status.sv cut_shk_node.sv node_harness.sv
prep -top node_harness

[files]
../rtl/shk_pkg.sv
../rtl/shk_cfg_seg.sv
../rtl/shk_cfg_status.sv
../rtl/shk_node.sv
node_harness.sv
