// Core port multiplexers between the scan nodes and the logic BIST.
module shk_lbist_mux
  import shk_pkg::*;
(
  input  logic clk,
  input  logic i_rst_n,
  input  logic [NUM_NODES-1:0] i_own,
  input  logic [CHANNELS-1:0] i_lbist_scan_in,
  input  logic i_lbist_scan_en,
  input  logic i_lbist_shift_en,
  input  logic [NUM_NODES-1:0] i_lbist_capture_req,
  input  logic [NUM_NODES-1:0][CHANNELS-1:0] i_node_scan_in,
  input  logic [NUM_NODES-1:0] i_node_scan_en,
  input  logic [NUM_NODES-1:0] i_node_shift_en,
  input  logic [NUM_NODES-1:0] i_node_capture_req,
  output logic [NUM_NODES-1:0][CHANNELS-1:0] o_core_scan_in,
  output logic [NUM_NODES-1:0] o_core_scan_en,
  output logic [NUM_NODES-1:0] o_core_shift_en,
  output logic [NUM_NODES-1:0] o_core_capture_req
);

  for (genvar n = 0; n < NUM_NODES; n++) begin : g_core
    assign o_core_scan_in[n] = i_own[n] ? i_lbist_scan_in : i_node_scan_in[n];
    assign o_core_scan_en[n] = i_own[n] ? i_lbist_scan_en : i_node_scan_en[n];
    assign o_core_shift_en[n] = i_own[n] ? i_lbist_shift_en : i_node_shift_en[n];
    assign o_core_capture_req[n] = i_own[n] ? i_lbist_capture_req[n] : i_node_capture_req[n];
  end

  // ASSERTIONS
  // Both sources hold the core controls low when a core changes hands, so the select
  // register makes no pulse. The logic BIST checks its own side.
  for (genvar n = 0; n < NUM_NODES; n++) begin : g_check
    a_take_node_quiet : assert property (@(posedge clk) disable iff (!i_rst_n)
      $past(i_rst_n) && $rose(i_own[n])
      |-> !i_node_scan_en[n] && !i_node_shift_en[n] && !i_node_capture_req[n]);
  end

endmodule
