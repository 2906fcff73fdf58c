[options]
# In the multiclock mode clk is a signal that changes phase in every step of the global clock,
# and every latch is state that follows it. The proof is unbounded, by induction over two
# steps, which hold one whole cycle. The array has 4 words of 3 bits and two gates a word.
mode prove
depth 2
multiclock on

[engines]
smtbmc bitwuzla

[script]
# The proof takes no implications, so the concurrent assertions are cut from the copy.
! sed '/^  \/\/ ASSERTIONS$/,/^endmodule/{/^endmodule/!d}' shk_rf_1r1w.sv > rf.sv

# CLOCK
# The SystemVerilog reader takes no global clock, so the clock is read by the Verilog reader.
read_verilog -formal rf_latch_clock.v

# LATCH ARRAY AND CYCLE MODEL
# Read data is compared at every rising edge of clk, as it was in the step before the edge,
# because that is the value that every register behind the array samples. It is also
# compared in every high phase, where the word written in the cycle before is open and its
# new value passes through the latches to the read port. The gates start closed and the two
# arrays with the same content. The gate wrapper is read as its latch and AND, not as the
# library cell that it holds for synthesis.
read_slang -U SYNTHESIS --top rf_latch_harness shk_clock_gate.sv shk_latch_word.sv rf.sv shk_rf_1r1w_cycle.sv rf_latch_harness.sv
prep -top rf_latch_harness

[files]
../rtl/shk_clock_gate.sv
../rtl/shk_latch_word.sv
../rtl/shk_rf_1r1w.sv
shk_rf_1r1w_cycle.sv
rf_latch_clock.v
rf_latch_harness.sv
