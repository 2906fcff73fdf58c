// Tests that also run on the synthesized or routed netlist.

// RESET FROM X
localparam int GATE_RESET_CYCLES = 16;

int gate_checked_bits = 0;

// Each bit must be 0 or 1. Ports of one bit are named without an index.
function automatic void gate_check_known(input string name, input logic [63:0] value,
                                         input int width, input int cycle); /*verilator no_inline_task*/
  string bit_name;
  for (int i = 0; i < width; i++) begin
    gate_checked_bits++;
    bit_name = width > 1 ? $sformatf("%s[%0d]", name, i) : name;
    if ($isunknown(value[i])) begin
      tb_error($sformatf("%s is %b in cycle %0d after reset", bit_name, value[i], cycle));
    end
  end
endfunction

// The testbench holds i_rst_n low from power-up for ten cycles before any test
// starts, so the design comes out of reset from unknown register values. This
// test then samples the control outputs on every falling edge.
task automatic test_gate_reset_x(); /*verilator no_inline_task*/
  for (int cycle = 0; cycle < GATE_RESET_CYCLES; cycle++) begin
    @(negedge clk);
    gate_check_known("o_tbus_valid", 64'(o_tbus_valid), 1, cycle);
    gate_check_known("o_tbus1_valid", 64'(o_tbus1_valid), 1, cycle);
    gate_check_known("o_tdo_en", 64'(o_tdo_en), 1, cycle);
    gate_check_known("o_core_scan_en", 64'(o_core_scan_en), NUM_NODES, cycle);
    gate_check_known("o_core_shift_en", 64'(o_core_shift_en), NUM_NODES, cycle);
    gate_check_known("o_core_capture_req", 64'(o_core_capture_req), NUM_NODES, cycle);
    gate_check_known("o_mem_ready", 64'(o_mem_ready), NUM_MEMS, cycle);
    gate_check_known("o_mem_ce", 64'(o_mem_ce), NUM_MEMS, cycle);
    gate_check_known("o_mem_we", 64'(o_mem_we), NUM_MEMS, cycle);
    gate_check_known("o_mem_row_en", 64'(o_mem_row_en), 2 * NUM_MEMS, cycle);
    gate_check_known("o_mem_io_en", 64'(o_mem_io_en), 2 * NUM_MEMS, cycle);
    gate_check_known("o_otp_req", 64'(o_otp_req), 1, cycle);
    gate_check_known("o_otp_we", 64'(o_otp_we), 1, cycle);
    gate_check_known("o_axi_awvalid", 64'(o_axi_awvalid), 1, cycle);
    gate_check_known("o_axi_wvalid", 64'(o_axi_wvalid), 1, cycle);
    gate_check_known("o_axi_arvalid", 64'(o_axi_arvalid), 1, cycle);
    gate_check_known("o_axi_bready", 64'(o_axi_bready), 1, cycle);
    gate_check_known("o_axi_rready", 64'(o_axi_rready), 1, cycle);
    gate_check_known("o_apb_pready", 64'(o_apb_pready), 1, cycle);
    gate_check_known("o_apb_pslverr", 64'(o_apb_pslverr), 1, cycle);
    gate_check_known("o_irq", 64'(o_irq), 1, cycle);
    gate_check_known("o_auth_nonce_req", 64'(o_auth_nonce_req), 1, cycle);
  end
  $display("checked %0d output bits over %0d cycles after reset", gate_checked_bits,
           GATE_RESET_CYCLES);
endtask

// DISPATCH
task automatic run_gate_test(input string name, output bit found); /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "gate_reset_x": test_gate_reset_x();
    default: found = 1'b0;
  endcase
endtask
