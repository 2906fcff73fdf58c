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
# FAULT FIFO STORAGE
# The RAM's register file is read as its cycle model, not as the latch array of rtl/, because
# this proof runs in the single-clock mode, where the clock is free data and a word's gate
# could stay closed through its write. The rf_latch proof shows that the latch array and the
# cycle model give the same read data in every cycle.
! sed 's/^module shk_rf_1r1w_cycle /module shk_rf_1r1w /' shk_rf_1r1w_cycle.sv > rf.sv
read_slang --top hold_harness shk_pkg.sv rf.sv cut_shk_ram_1r1w.sv cut_shk_cfg_seg.sv cut_shk_cfg_status.sv cut_shk_col.sv shk_mbc_encode.sv cut_shk_mbc_arb.sv cut_shk_bira_fifo.sv hold_formal_pkg.sv hold_harness.sv
prep -top hold_harness
memory -nomap

[files]
../rtl/shk_pkg.sv
../rtl/shk_ram_1r1w.sv
# proof only, in place of ../rtl/shk_rf_1r1w.sv
shk_rf_1r1w_cycle.sv
../rtl/shk_cfg_seg.sv
../rtl/shk_cfg_status.sv
../rtl/shk_col.sv
../rtl/shk_mbc_encode.sv
../rtl/shk_mbc_arb.sv
../rtl/shk_bira_fifo.sv
hold_formal_pkg.sv
hold_harness.sv
