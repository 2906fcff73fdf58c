// Redundancy-analysis engine for the eight memory slots of one controller.
module shk_bira_engine
  import shk_pkg::*;
(
  input  logic clk,
  input  logic i_rst_n,

  // test start
  input  logic i_start,
  input  logic [MEMS_PER_CTRL-1:0] i_start_slots,
  input  repair_t [MEMS_PER_CTRL-1:0] i_shadow,

  // records
  input  record_t i_record,
  input  logic i_record_valid,
  output logic o_record_ready,

  // results
  output logic o_busy,
  output logic [MEMS_PER_CTRL-1:0][1:0] o_status,
  output logic [MEMS_PER_CTRL-1:0] o_changed,
  input  logic [MEMS_PER_CTRL-1:0] i_clear_changed,
  input  logic [SLOT_W-1:0] i_solution_slot,
  output repair_t o_solution
);

  // Not built yet: every slot reads not tested.
  assign o_record_ready = i_rst_n;
  assign o_busy = 1'b0;
  assign o_status = {MEMS_PER_CTRL{REPAIR_UNTESTED}};
  assign o_changed = '0;
  assign o_solution = '0;

  logic unused_inputs;
  assign unused_inputs = ^{clk, i_start, i_start_slots, i_shadow, i_record, i_record_valid,
                           i_clear_changed, i_solution_slot};

endmodule
