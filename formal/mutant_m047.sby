[options]
mode prove

[engines]
abc pdr

[script]
# MUTANT COPY
# Row M047 of doc/mutants.rst, applied to its line only, which is found by its text.
! mkdir -p mutant
! sed "s/^\( *\)out1_r\\.valid <= 1'b0;\$/\1out1_r.valid <= 1'b1;/" shk_pipe.sv > mutant/shk_pipe.sv
! test "$(diff shk_pipe.sv mutant/shk_pipe.sv | grep -c '^[<>]')" = 2

# The proof takes no implications, so the concurrent assertions are cut from all copies.
! for file in shk_cfg_seg shk_cfg_sib; do sed '/^  \/\/ ASSERTIONS$/,/^endmodule/{/^endmodule/!d}' $file.sv > cut_$file.sv; done
! sed '/^  \/\/ ASSERTIONS$/,/^endmodule/{/^endmodule/!d}' shk_pipe.sv > golden_pipe.sv
! sed -e '/^  \/\/ ASSERTIONS$/,/^endmodule/{/^endmodule/!d}' -e 's/^module shk_pipe$/module shk_pipe_mutant/' mutant/shk_pipe.sv > mutant_pipe.sv
! grep -q '^module shk_pipe_mutant$' mutant_pipe.sv
! test "$(cat cut_shk_cfg_seg.sv cut_shk_cfg_sib.sv golden_pipe.sv mutant_pipe.sv | grep -c 'assert property')" = 0

read_slang --top mutant_pipe_miter -G BUS_SEGMENTS=2 shk_pkg.sv cut_shk_cfg_seg.sv cut_shk_cfg_sib.sv golden_pipe.sv mutant_pipe.sv mutant_pipe_miter.sv
prep -top mutant_pipe_miter

[files]
../rtl/shk_pkg.sv
../rtl/shk_cfg_seg.sv
../rtl/shk_cfg_sib.sv
../rtl/shk_pipe.sv
mutant_pipe_miter.sv
