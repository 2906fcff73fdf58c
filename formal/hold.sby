[options]
mode prove

[engines]
abc pdr

[script]
# The proof takes no implications, so the concurrent assertions are cut from the copies,
# including those inside the collar's record generate blocks.
! for file in shk_ram_1r1w shk_cfg_seg shk_cfg_status shk_mbc_arb shk_bira_fifo; do sed '/^  \/\/ ASSERTIONS$/,/^endmodule/{/^endmodule/!d}' $file.sv > cut_$file.sv; done
! sed -e '/^    \/\/ ASSERTIONS$/,/^  end/{/^  end/!d}' -e '/^  \/\/ ASSERTIONS$/,/^endmodule/{/^endmodule/!d}' shk_col.sv > cut_shk_col.sv
! test "$(grep -c 'assert property' cut_shk_col.sv)" = 0
read_slang --top hold_harness shk_pkg.sv cut_shk_ram_1r1w.sv cut_shk_cfg_seg.sv cut_shk_cfg_status.sv cut_shk_col.sv shk_mbc_encode.sv cut_shk_mbc_arb.sv cut_shk_bira_fifo.sv hold_formal_pkg.sv hold_harness.sv
prep -top hold_harness
memory -nomap

[files]
../rtl/shk_pkg.sv
../rtl/shk_ram_1r1w.sv
../rtl/shk_cfg_seg.sv
../rtl/shk_cfg_status.sv
../rtl/shk_col.sv
../rtl/shk_mbc_encode.sv
../rtl/shk_mbc_arb.sv
../rtl/shk_bira_fifo.sv
hold_formal_pkg.sv
hold_harness.sv
