// Reference pattern generator step and phase shifter of the logic BIST harness and checker.
package lbist_formal_pkg;
  import shk_pkg::*;

  function automatic logic [PRPG_W-1:0] galois_step(input logic [PRPG_W-1:0] value);
    return {value[PRPG_W-2:0], 1'b0} ^ (value[PRPG_W-1] ? PRPG_POLY : '0);
  endfunction

  function automatic logic [CHANNELS-1:0] phase_shift(input logic [PRPG_W-1:0] value);
    logic [CHANNELS-1:0] channels;
    for (int i = 0; i < CHANNELS; i++) begin
      channels[i] = value[i] ^ value[i+PHASE_TAP_1] ^ value[i+PHASE_TAP_2];
    end
    return channels;
  endfunction

endpackage
