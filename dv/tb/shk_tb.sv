// Top-level testbench of the scan and memory-repair block.
`timescale 1ns / 1ps

module shk_tb
  import shk_pkg::*;
#(
    parameter bit IST_EN = 1'b1,
    parameter bit BIRA_EN = 1'b1,
    parameter bit COMPARE_EN = 1'b1,
    parameter bit LBIST_EN = 1'b1,
    parameter bit AUTH_EN = 1'b1,
    parameter bit FBM_EN = 1'b1,
    parameter bit SCHED_EN = 1'b1,
    parameter int unsigned BUS_SEGMENTS = 2,
    parameter int unsigned PIPE_STAGES = 0,
    parameter int unsigned FIFO_DEPTH = 8
);

  localparam realtime CLK_PERIOD = 15.625ns;

`ifdef DEFAULT_TABLE
  localparam shk_pkg::mem_table_t TABLE = shk_pkg::MEM_TABLE_DEFAULT;
`else
  localparam shk_pkg::mem_table_t TABLE = shk_pkg::MEM_TABLE_SMALL;
`endif

  // CLOCK AND RESETS
  logic clk = 1'b0;
  logic i_rst_n = 1'b0;
  logic i_trst_n = 1'b1;

  // TAP
  logic i_tck = 1'b0;
  logic i_tms = 1'b1;
  logic i_tdi = 1'b0;
  logic o_tdo;
  logic o_tdo_en;

  // TEST-ACCESS LOCK
  // The lock is off unless a test turns it on before a reset, so the other tests
  // find the TAP open.
  logic i_auth_enable = 1'b0;
  logic [AUTH_KEY_W-1:0] i_auth_key = '0;
  logic [AUTH_BLOCK_W-1:0] i_auth_id = '0;
  logic o_auth_nonce_req;
  logic i_auth_nonce_valid = 1'b0;
  logic [AUTH_BLOCK_W-1:0] i_auth_nonce = '0;

  // TEST BUS
  logic [BUS_WIDTH-1:0] i_tbus_data;
  logic i_tbus_valid;
  logic [BUS_WIDTH-1:0] o_tbus_data;
  logic o_tbus_valid;
  logic [BUS_WIDTH-1:0] i_tbus1_data = '0;
  logic i_tbus1_valid = 1'b0;
  logic [BUS_WIDTH-1:0] o_tbus1_data;
  logic o_tbus1_valid;

  // CORES
  logic [NUM_NODES-1:0][CHANNELS-1:0] o_core_scan_in;
  logic [NUM_NODES-1:0] o_core_scan_en;
  logic [NUM_NODES-1:0] o_core_shift_en;
  logic [NUM_NODES-1:0] o_core_capture_req;
  logic [NUM_NODES-1:0][CHANNELS-1:0] i_core_scan_out;
  logic [NUM_NODES-1:0] i_core_capture_ack;

  // MEMORIES
  logic [NUM_MEMS-1:0] i_sys_ce;
  logic [NUM_MEMS-1:0] i_sys_we;
  logic [NUM_MEMS-1:0][MEM_ADDR_W-1:0] i_sys_addr;
  logic [NUM_MEMS-1:0][MEM_DATA_W-1:0] i_sys_wdata;
  logic [NUM_MEMS-1:0] o_mem_ready;
  logic [NUM_MEMS-1:0] o_mem_ce;
  logic [NUM_MEMS-1:0] o_mem_we;
  logic [NUM_MEMS-1:0][MEM_ADDR_W-1:0] o_mem_addr;
  logic [NUM_MEMS-1:0][MEM_DATA_W-1:0] o_mem_wdata;
  logic [NUM_MEMS-1:0][MEM_DATA_W-1:0] i_mem_rdata;
  logic [NUM_MEMS-1:0][1:0] o_mem_row_en;
  logic [NUM_MEMS-1:0][1:0][ROW_W-1:0] o_mem_row;
  logic [NUM_MEMS-1:0][1:0] o_mem_io_en;
  logic [NUM_MEMS-1:0][1:0][IO_W-1:0] o_mem_io;

  // OTP
  logic o_otp_req;
  logic o_otp_we;
  logic [OTP_ADDR_W-1:0] o_otp_addr;
  logic [OTP_DATA_W-1:0] o_otp_wdata;
  logic i_otp_ready;
  logic i_otp_rvalid;
  logic [OTP_DATA_W-1:0] i_otp_rdata;

  // AXI4 MANAGER
  logic o_axi_arvalid;
  logic i_axi_arready;
  logic [AXI_ID_W-1:0] o_axi_arid;
  logic [AXI_ADDR_W-1:0] o_axi_araddr;
  logic [7:0] o_axi_arlen;
  logic [2:0] o_axi_arsize;
  logic [1:0] o_axi_arburst;
  logic [3:0] o_axi_arcache;
  logic [2:0] o_axi_arprot;
  logic i_axi_rvalid;
  logic o_axi_rready;
  logic [AXI_ID_W-1:0] i_axi_rid;
  logic [AXI_DATA_W-1:0] i_axi_rdata;
  logic [1:0] i_axi_rresp;
  logic i_axi_rlast;
  logic o_axi_awvalid;
  logic i_axi_awready;
  logic [AXI_ID_W-1:0] o_axi_awid;
  logic [AXI_ADDR_W-1:0] o_axi_awaddr;
  logic [7:0] o_axi_awlen;
  logic [2:0] o_axi_awsize;
  logic [1:0] o_axi_awburst;
  logic [3:0] o_axi_awcache;
  logic [2:0] o_axi_awprot;
  logic o_axi_wvalid;
  logic i_axi_wready;
  logic [AXI_DATA_W-1:0] o_axi_wdata;
  logic [AXI_DATA_W/8-1:0] o_axi_wstrb;
  logic o_axi_wlast;
  logic i_axi_bvalid;
  logic o_axi_bready;
  logic [AXI_ID_W-1:0] i_axi_bid;
  logic [1:0] i_axi_bresp;

  // APB4 SUBORDINATE
  logic i_apb_psel = 1'b0;
  logic i_apb_penable = 1'b0;
  logic i_apb_pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] i_apb_paddr = '0;
  logic [APB_DATA_W-1:0] i_apb_pwdata = '0;
  logic [APB_DATA_W/8-1:0] i_apb_pstrb = '0;
  logic [2:0] i_apb_pprot = '0;
  logic [APB_DATA_W-1:0] o_apb_prdata;
  logic o_apb_pready;
  logic o_apb_pslverr;
  logic o_irq;

  always #(CLK_PERIOD / 2) clk = ~clk;

  shk_top #(
      .IST_EN(IST_EN),
      .BIRA_EN(BIRA_EN),
      .COMPARE_EN(COMPARE_EN),
      .LBIST_EN(LBIST_EN),
      .AUTH_EN(AUTH_EN),
      .FBM_EN(FBM_EN),
      .SCHED_EN(SCHED_EN),
      .BUS_SEGMENTS(BUS_SEGMENTS),
      .PIPE_STAGES(PIPE_STAGES),
      .FIFO_DEPTH(FIFO_DEPTH),
      .MEM_TABLE(TABLE)
  ) u_dut (
      .*
  );

  // OTP MODEL
  shk_otp_model #(
      .WORDS(OTP_WORDS),
      .WIDTH(OTP_DATA_W)
  ) u_otp (
      .clk(clk),
      .rst_n(i_rst_n),
      .req(o_otp_req),
      .we(o_otp_we),
      .addr(o_otp_addr),
      .wdata(o_otp_wdata),
      .ready(i_otp_ready),
      .rvalid(i_otp_rvalid),
      .rdata(i_otp_rdata)
  );

  // AXI MEMORY MODEL AND APB DRIVER
  shk_axi_mem_model u_axi_mem (
      .clk(clk),
      .rst_n(i_rst_n),
      .arvalid(o_axi_arvalid),
      .arready(i_axi_arready),
      .arid(o_axi_arid),
      .araddr(o_axi_araddr),
      .arlen(o_axi_arlen),
      .arsize(o_axi_arsize),
      .arburst(o_axi_arburst),
      .arcache(o_axi_arcache),
      .arprot(o_axi_arprot),
      .rvalid(i_axi_rvalid),
      .rready(o_axi_rready),
      .rid(i_axi_rid),
      .rdata(i_axi_rdata),
      .rresp(i_axi_rresp),
      .rlast(i_axi_rlast),
      .awvalid(o_axi_awvalid),
      .awready(i_axi_awready),
      .awid(o_axi_awid),
      .awaddr(o_axi_awaddr),
      .awlen(o_axi_awlen),
      .awsize(o_axi_awsize),
      .awburst(o_axi_awburst),
      .awcache(o_axi_awcache),
      .awprot(o_axi_awprot),
      .wvalid(o_axi_wvalid),
      .wready(i_axi_wready),
      .wdata(o_axi_wdata),
      .wstrb(o_axi_wstrb),
      .wlast(o_axi_wlast),
      .bvalid(i_axi_bvalid),
      .bready(o_axi_bready),
      .bid(i_axi_bid),
      .bresp(i_axi_bresp)
  );

  // LIBRARIES AND ENVIRONMENTS
  // Every task and function of the included files carries no_inline_task. Verilator would
  // otherwise copy each one into every caller and unroll its loops there, which made the
  // C++ of a build eight times larger. A function that a declaration calls as a constant
  // function cannot carry it. Verilator orders a block only by what the block itself reads,
  // so a clocked or combinational block reads the design's ports directly and passes them
  // to such a function as arguments.
  `include "tb_util.svh"
  `include "tap_driver.svh"
  `include "setup_net.svh"
  `include "net_env.svh"
  `include "mem_env.svh"
  `include "repair_env.svh"
  `include "ist_env.svh"
  `include "lbist_env.svh"
  `include "auth_env.svh"
  `include "seg_env.svh"
  `include "fbm_env.svh"
  `include "reset_env.svh"

  // TESTS
  `include "setup_tests.svh"
  `include "net_tests.svh"
  `include "mem_tests.svh"
  `include "bira_tests.svh"
  `include "fuse_tests.svh"
  `include "ist_tests.svh"
  `include "gate_tests.svh"
  `include "lbist_tests.svh"
  `include "auth_tests.svh"
  `include "fbm_smoke_tests.svh"
  `include "sched_bringup_tests.svh"
  `include "seg_tests.svh"
  `include "fbm_tests.svh"

  // The scheduler environment reads the memory tests' plan, so it comes after them.
  `include "sched_env.svh"
  `include "sched_tests.svh"
  `include "reset_tests.svh"
  `include "fix_tests.svh"

  // TEST GROUPS IN INITIAL BLOCKS OF THEIR OWN
  // The second simulator builds each initial block as one function, and the main one
  // is already its largest C++ file. The logic BIST, lock, bus segment, fail-bitmap and
  // scheduler tests therefore run in blocks of their own, started by the main block. A
  // build of the second simulator that runs none of a group's tests defines
  // SKIP_<GROUP>_TESTS, which leaves out the group's call and with it the group's inlined
  // tests.
  string group_test;
  bit lbist_go = 1'b0;
  bit lbist_found = 1'b0;
  bit lbist_done = 1'b0;
  bit auth_go = 1'b0;
  bit auth_found = 1'b0;
  bit auth_done = 1'b0;
  bit seg_go = 1'b0;
  bit seg_found = 1'b0;
  bit seg_done = 1'b0;
  bit fbm_go = 1'b0;
  bit fbm_found = 1'b0;
  bit fbm_done = 1'b0;
  bit sched_go = 1'b0;
  bit sched_found = 1'b0;
  bit sched_done = 1'b0;

  initial begin : lbist_group
    wait (lbist_go);
`ifndef SKIP_LBIST_TESTS
    run_lbist_test(group_test, lbist_found);
`endif
    lbist_done = 1'b1;
  end

  initial begin : auth_group
    wait (auth_go);
`ifndef SKIP_AUTH_TESTS
    run_auth_test(group_test, auth_found);
`endif
    auth_done = 1'b1;
  end

  initial begin : seg_group
    wait (seg_go);
`ifndef SKIP_SEG_TESTS
    run_seg_test(group_test, seg_found);
`endif
    seg_done = 1'b1;
  end

  initial begin : fbm_group
    wait (fbm_go);
`ifndef SKIP_FBM_TESTS
    run_fbm_test(group_test, fbm_found);
`endif
    fbm_done = 1'b1;
  end

  initial begin : sched_group
    wait (sched_go);
`ifndef SKIP_SCHED_TESTS
    run_sched_test(group_test, sched_found);
`endif
    sched_done = 1'b1;
  end

  bit fix_go = 1'b0;
  bit fix_found = 1'b0;
  bit fix_done = 1'b0;

  // The pause tests use the scheduler environment, so they come after it.
  `include "pause_tests.svh"

  bit pause_go = 1'b0;
  bit pause_found = 1'b0;
  bit pause_done = 1'b0;

  initial begin : pause_group
    wait (pause_go);
`ifndef SKIP_PAUSE_TESTS
    run_pause_test(group_test, pause_found);
`endif
    pause_done = 1'b1;
  end

  // The random test calls the environments and helpers of every group above.
  `include "rand_plan.svh"
  `include "../coverage/rand_cover.svh"
  `include "rand_mem_env.svh"
  `include "rand_env.svh"
  `include "rand_tests.svh"

  bit rand_go = 1'b0;
  bit rand_found = 1'b0;
  bit rand_done = 1'b0;

  initial begin : rand_group
    wait (rand_go);
`ifndef SKIP_RAND_TESTS
    run_rand_test(group_test, rand_found);
`endif
    rand_done = 1'b1;
  end

  initial begin : main
    string name;
    bit found;
    int power_up_hold;

    if (!$value$plusargs("TEST=%s", name)) begin
      $fatal(1, "no test given, use +TEST=<name>");
    end
    $display("test %s", name);

    // +POWER_UP_HOLD sets the cycles of the power-up reset.
    if (!$value$plusargs("POWER_UP_HOLD=%d", power_up_hold)) power_up_hold = 10;
    sys_reset(power_up_hold);

    found = 1'b0;
`ifndef SKIP_SETUP_TESTS
    run_setup_test(name, found);
`endif
`ifndef SKIP_NET_TESTS
    if (!found) run_net_test(name, found);
`endif
`ifndef SKIP_MEM_TESTS
    if (!found) run_mem_test(name, found);
`endif
`ifndef SKIP_BIRA_TESTS
    if (!found) run_bira_test(name, found);
`endif
`ifndef SKIP_FUSE_TESTS
    if (!found) run_fuse_test(name, found);
`endif
`ifndef SKIP_IST_TESTS
    if (!found) run_ist_test(name, found);
`endif
`ifndef SKIP_GATE_TESTS
    if (!found) run_gate_test(name, found);
`endif
`ifndef SKIP_RESET_TESTS
    if (!found) run_reset_test(name, found);
`endif
    if (!found) run_fbm_smoke_test(name, found);
    if (!found) run_sched_bringup_test(name, found);
    if (!found) begin
      group_test = name;
      lbist_go = 1'b1;
      wait (lbist_done);
      found = lbist_found;
    end
    if (!found) begin
      auth_go = 1'b1;
      wait (auth_done);
      found = auth_found;
    end
    if (!found) begin
      seg_go = 1'b1;
      wait (seg_done);
      found = seg_found;
    end
    if (!found) begin
      fbm_go = 1'b1;
      wait (fbm_done);
      found = fbm_found;
    end
    if (!found) begin
      sched_go = 1'b1;
      wait (sched_done);
      found = sched_found;
    end
    if (!found) begin
      fix_go = 1'b1;
      wait (fix_done);
      found = fix_found;
    end
    if (!found) begin
      pause_go = 1'b1;
      wait (pause_done);
      found = pause_found;
    end
    if (!found) begin
      rand_go = 1'b1;
      wait (rand_done);
      found = rand_found;
    end
    if (!found) tb_error($sformatf("unknown test '%s'", name));

    tb_finish();
  end

  // This block comes last, because a process declared before the others would move
  // their random seeds and change the scenario that each seed of the random test draws.
  initial begin : fix_group
    wait (fix_go);
`ifndef SKIP_FIX_TESTS
    run_fix_test(group_test, fix_found);
`endif
    fix_done = 1'b1;
  end

endmodule
