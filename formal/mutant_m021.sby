[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
# MUTANT COPY
# Row M021 of doc/mutants.rst, applied to its line only, which is found by its text.
! mkdir -p mutant
! sed "s/^\( *\)captured_valid_r <= 1'b0;\$/\1captured_valid_r <= 1'b1;/" shk_bira.sv > mutant/shk_bira.sv
! test "$(diff shk_bira.sv mutant/shk_bira.sv | grep -c '^[<>]')" = 2

# The proof takes no implications, so the concurrent assertions are cut from all copies.
! for file in shk_ram_1r1w shk_cfg_seg shk_cfg_status shk_bira_fifo; do sed '/^  \/\/ ASSERTIONS$/,/^endmodule/{/^endmodule/!d}' $file.sv > cut_$file.sv; done
! sed '/^  \/\/ ASSERTIONS$/,/^endmodule/{/^endmodule/!d}' shk_bira.sv > golden_bira.sv
! sed -e '/^  \/\/ ASSERTIONS$/,/^endmodule/{/^endmodule/!d}' -e 's/^module shk_bira$/module shk_bira_m021/' mutant/shk_bira.sv > mutant_bira.sv
! grep -q '^module shk_bira_m021$' mutant_bira.sv

# FAULT FIFO STORAGE
# The RAM's register file is read as its cycle model, not as the latch array of rtl/, because
# this proof runs in the single-clock mode, where the clock is free data and a word's gate
# could stay closed through its write. The rf_latch proof shows that the latch array and the
# cycle model give the same read data in every cycle.
! sed 's/^module shk_rf_1r1w_cycle /module shk_rf_1r1w /' shk_rf_1r1w_cycle.sv > rf.sv

# ANALYSIS ENGINE
# The engine is the same module in both copies. Its outputs are free and shared by the two
# copies, and the miter proves that its inputs are equal in every cycle.
read_slang --top mutant_m021_miter shk_pkg.sv rf.sv cut_shk_ram_1r1w.sv cut_shk_cfg_seg.sv cut_shk_cfg_status.sv cut_shk_bira_fifo.sv golden_bira.sv mutant_bira.sv mutant_m021_miter.sv - <<EOT
module shk_bira_engine
  import shk_pkg::*;
(
  input  logic clk,
  input  logic i_rst_n,
  input  logic i_start,
  input  logic [MEMS_PER_CTRL-1:0] i_start_slots,
  input  repair_t [MEMS_PER_CTRL-1:0] i_shadow,
  input  record_t i_record,
  input  logic i_record_valid,
  output logic o_record_ready,
  output logic o_busy,
  output logic [MEMS_PER_CTRL-1:0][1:0] o_status,
  output logic [MEMS_PER_CTRL-1:0] o_changed,
  input  logic [MEMS_PER_CTRL-1:0] i_clear_changed,
  input  logic [SLOT_W-1:0] i_solution_slot,
  output repair_t o_solution
);
  assign o_record_ready = mutant_m021_miter.i_engine_ready;
  assign o_busy = mutant_m021_miter.i_engine_busy;
  assign o_status = mutant_m021_miter.i_engine_status;
  assign o_changed = mutant_m021_miter.i_engine_changed;
  assign o_solution = mutant_m021_miter.i_engine_solution;
endmodule
EOT
prep -top mutant_m021_miter

[files]
../rtl/shk_pkg.sv
../rtl/shk_ram_1r1w.sv
# proof only, in place of ../rtl/shk_rf_1r1w.sv
shk_rf_1r1w_cycle.sv
../rtl/shk_cfg_seg.sv
../rtl/shk_cfg_status.sv
../rtl/shk_bira_fifo.sv
../rtl/shk_bira.sv
mutant_m021_miter.sv
