// Testbench of the analysis engine alone, checked against the C model of the engine.
`timescale 1ns / 1ps

module shk_engine_tb;
  import shk_pkg::*;

  localparam realtime CLK_PERIOD = 15.625ns;

  // ENGINE PORTS
  logic clk = 1'b0;
  logic i_rst_n = 1'b0;
  logic i_start = 1'b0;
  logic [MEMS_PER_CTRL-1:0] i_start_slots = '0;
  logic [MEMS_PER_CTRL-1:0][REPAIR_W-1:0] i_shadow = '0;
  logic [RECORD_W-1:0] i_record = '0;
  logic i_record_valid = 1'b0;
  logic o_record_ready;
  logic o_busy;
  logic [MEMS_PER_CTRL-1:0][1:0] o_status;
  logic [MEMS_PER_CTRL-1:0] o_changed;
  logic [MEMS_PER_CTRL-1:0] i_clear_changed = '0;
  logic [SLOT_W-1:0] i_solution_slot = '0;
  logic [REPAIR_W-1:0] o_solution;

  always #(CLK_PERIOD / 2) clk = ~clk;

  shk_bira_engine u_engine (
      .clk(clk),
      .i_rst_n(i_rst_n),
      .i_start(i_start),
      .i_start_slots(i_start_slots),
      .i_shadow(i_shadow),
      .i_record(i_record),
      .i_record_valid(i_record_valid),
      .o_record_ready(o_record_ready),
      .o_busy(o_busy),
      .o_status(o_status),
      .o_changed(o_changed),
      .i_clear_changed(i_clear_changed),
      .i_solution_slot(i_solution_slot),
      .o_solution(o_solution)
  );

  `include "engine_env.svh"
  `include "engine_tests.svh"

  // TEST DISPATCH
  initial begin : main
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "";
    engine_reset();
    case (name)
      "engine_reset_values": test_reset_values();
      "engine_single_cell": test_single_cell();
      "engine_row_faults": test_row_faults();
      "engine_io_faults": test_io_faults();
      "engine_clusters": test_clusters();
      "engine_beyond_spares": test_beyond_spares();
      "engine_replaced_lines": test_replaced_lines();
      "engine_back_to_back": test_back_to_back();
      "engine_interleaved": test_interleaved();
      "engine_clear_changed": test_clear_changed();
      "engine_reset_mid_stream": test_reset_mid_stream();
      "engine_restart_some": test_restart_some();
      "engine_orders": test_orders();
      "engine_wide_fields": test_wide_fields();
      "engine_each_record": test_each_record();
      "engine_random": test_random();
      "engine_repair_rate": test_repair_rate();
      default: tb_error($sformatf("no test named '%s'", name));
    endcase
    tb_finish();
  end

endmodule
