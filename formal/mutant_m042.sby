[options]
mode prove

[engines]
abc pdr

[script]
# MUTANT COPY
# Row M042 of doc/mutants.rst, applied to its line only: the RESET line just above the TMS
# synchronizer's instance name. The unrenamed copy is kept under mutant/ so that it can be
# compared with the copy of the mutant runner.
! mkdir -p mutant
! line=$(($(grep -n '^  ) u_sync_tms ($' shk_tap.sv | cut -d: -f1) - 1)) && sed "${line}s/^\( *\)\.RESET(1'b1)\$/\1.RESET(1'b0)/" shk_tap.sv > mutant/shk_tap.sv
! test "$(diff shk_tap.sv mutant/shk_tap.sv | grep -c '^[<>]')" = 2

# The proof takes no implications, so the concurrent assertions are cut from both copies.
! sed '/^  \/\/ ASSERTIONS$/,/^endmodule/{/^endmodule/!d}' shk_tap.sv > golden_tap.sv
! sed -e '/^  \/\/ ASSERTIONS$/,/^endmodule/{/^endmodule/!d}' -e 's/^module shk_tap$/module shk_tap_mutant/' mutant/shk_tap.sv > mutant_tap.sv
! grep -q '^module shk_tap_mutant$' mutant_tap.sv

# OUTPUT LATCH
# The latch is the same in both copies, has the same gate, and follows all logic. It is
# replaced by a wire, so equal outputs here mean equal latch inputs in every cycle.
read_verilog -sv <<EOT
module shk_latch (
  input  logic i_en,
  input  logic i_d,
  output logic o_q
);
  assign o_q = i_d;
endmodule
EOT

read_slang --top mutant_tap_miter shk_pkg.sv shk_sync2.sv golden_tap.sv mutant_tap.sv mutant_tap_miter.sv
prep -top mutant_tap_miter
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr

[files]
../rtl/shk_pkg.sv
../rtl/shk_sync2.sv
../rtl/shk_tap.sv
mutant_tap_miter.sv
