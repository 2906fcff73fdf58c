// In-system sequencer: replays the test stream and setup scans from system memory over AXI4.
module shk_ist
  import shk_pkg::*;
(
  input  logic clk,
  input  logic i_rst_n,

  // AXI4 manager
  output logic o_axi_arvalid,
  input  logic i_axi_arready,
  output logic [AXI_ID_W-1:0] o_axi_arid,
  output logic [AXI_ADDR_W-1:0] o_axi_araddr,
  output logic [7:0] o_axi_arlen,
  output logic [2:0] o_axi_arsize,
  output logic [1:0] o_axi_arburst,
  output logic [3:0] o_axi_arcache,
  output logic [2:0] o_axi_arprot,
  input  logic i_axi_rvalid,
  output logic o_axi_rready,
  input  logic [AXI_ID_W-1:0] i_axi_rid,
  input  logic [AXI_DATA_W-1:0] i_axi_rdata,
  input  logic [1:0] i_axi_rresp,
  input  logic i_axi_rlast,
  output logic o_axi_awvalid,
  input  logic i_axi_awready,
  output logic [AXI_ID_W-1:0] o_axi_awid,
  output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
  output logic [7:0] o_axi_awlen,
  output logic [2:0] o_axi_awsize,
  output logic [1:0] o_axi_awburst,
  output logic [3:0] o_axi_awcache,
  output logic [2:0] o_axi_awprot,
  output logic o_axi_wvalid,
  input  logic i_axi_wready,
  output logic [AXI_DATA_W-1:0] o_axi_wdata,
  output logic [AXI_DATA_W/8-1:0] o_axi_wstrb,
  output logic o_axi_wlast,
  input  logic i_axi_bvalid,
  output logic o_axi_bready,
  input  logic [AXI_ID_W-1:0] i_axi_bid,
  input  logic [1:0] i_axi_bresp,

  // setup network master
  output scan_strobe_t o_scan,
  input  logic i_scan_tdo,
  output logic o_owner,
  input  logic i_tap_owner,

  // test bus
  output bus_word_t o_bus,
  input  logic [LATENCY_W-1:0] i_latency,

  // controllers
  input  logic [NUM_CTRLS-1:0] i_ctrl_busy,
  input  logic [NUM_CTRLS-1:0] i_ctrl_done,
  input  logic [NUM_CTRLS-1:0] i_analysis_busy,

  // registers
  input  logic i_start,
  input  logic i_lock,
  input  logic [AXI_ADDR_W-1:0] i_prog_addr,
  input  logic [AXI_ADDR_W-1:0] i_result_addr,
  output logic o_busy,
  output logic o_done,
  output logic [IST_ERROR_W-1:0] o_error,
  output logic o_done_set  // the run ended, one cycle
);

  // Not built yet: idle.
  assign o_axi_arvalid = 1'b0;
  assign o_axi_arid = '0;
  assign o_axi_araddr = '0;
  assign o_axi_arlen = '0;
  assign o_axi_arsize = '0;
  assign o_axi_arburst = '0;
  assign o_axi_arcache = '0;
  assign o_axi_arprot = '0;
  assign o_axi_rready = 1'b0;
  assign o_axi_awvalid = 1'b0;
  assign o_axi_awid = '0;
  assign o_axi_awaddr = '0;
  assign o_axi_awlen = '0;
  assign o_axi_awsize = '0;
  assign o_axi_awburst = '0;
  assign o_axi_awcache = '0;
  assign o_axi_awprot = '0;
  assign o_axi_wvalid = 1'b0;
  assign o_axi_wdata = '0;
  assign o_axi_wstrb = '0;
  assign o_axi_wlast = 1'b0;
  assign o_axi_bready = 1'b0;
  assign o_scan = '0;
  assign o_owner = 1'b0;
  assign o_bus = '0;
  assign o_busy = 1'b0;
  assign o_done = 1'b0;
  assign o_error = '0;
  assign o_done_set = 1'b0;

  logic unused_inputs;
  assign unused_inputs = ^{clk, i_rst_n, i_axi_arready, i_axi_rvalid, i_axi_rid, i_axi_rdata,
                           i_axi_rresp, i_axi_rlast, i_axi_awready, i_axi_wready, i_axi_bvalid,
                           i_axi_bid, i_axi_bresp, i_scan_tdo, i_tap_owner, i_latency,
                           i_ctrl_busy, i_ctrl_done, i_analysis_busy, i_start, i_lock,
                           i_prog_addr, i_result_addr};

endmodule
