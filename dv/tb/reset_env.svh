// Output values in and after each reset, checked cycle by cycle against the reset tables.

// PORT CHECKS
localparam int RESET_PRINTS = 40;
localparam int RESET_WINDOW = 26;  // cycles after the release checked against the table
localparam int RESET_FIRST_OTP_READ = 26;  // the load's first read is raised in this cycle

int reset_errors = 0;
int reset_checked_bits = 0;

function automatic void reset_error(string msg); /*verilator no_inline_task*/
  reset_errors++;
  if (reset_errors <= RESET_PRINTS) tb_error(msg);
  else if (reset_errors == RESET_PRINTS + 1) tb_error("further reset value errors not printed");
endfunction

function automatic string reset_hex(logic [2047:0] value, int width); /*verilator no_inline_task*/
  string text = "";
  for (int d = (width + 3) / 4 - 1; d >= 0; d--) text = {text, $sformatf("%h", value[4*d+:4])};
  return text;
endfunction

// The compared bits are those set in care. An unknown bit never matches.
function automatic void reset_expect(input string step, input string name,
                                     input logic [2047:0] value, input logic [2047:0] expected,
                                     input int width, input logic [2047:0] care = '1); /*verilator no_inline_task*/
  logic [2047:0] mask;
  mask = width >= 2048 ? '1 : (2048'(1) << width) - 1;
  mask &= care;
  for (int i = 0; i < width; i++) reset_checked_bits += int'(mask[i]);
  if (((value ^ expected) & mask) !== '0) begin
    reset_error($sformatf("%s: %s is %s, expected %s", step, name, reset_hex(value, width),
                          reset_hex(expected & mask, width)));
  end
endfunction

function automatic void reset_expect_zero(input string step, input string name,
                                          input logic [2047:0] value, input int width); /*verilator no_inline_task*/
  reset_expect(step, name, value, '0, width);
endfunction

// APB READ DATA
// BUILD with the reset configuration, in which pin pair 0 has no node
// selected and pin pair 1 is unused
function automatic logic [31:0] reset_build_value(); /*verilator no_inline_task*/
  return reg_put("BUILD.ist_en", 32'(IST_EN)) | reg_put("BUILD.bira_en", 32'(BIRA_EN)) |
      reg_put("BUILD.compare_en", 32'(COMPARE_EN)) | reg_put("BUILD.lbist_en", 32'(LBIST_EN)) |
      reg_put("BUILD.auth_en", 32'(AUTH_EN)) | reg_put("BUILD.fbm_en", 32'(FBM_EN)) |
      reg_put("BUILD.sched_en", 32'(SCHED_EN)) | reg_put("BUILD.segments", 32'(BUS_SEGMENTS == 2)) |
      reg_put("BUILD.latency", 32'(spec_latency(0)));
endfunction

// The reset value of the registers that the tests leave on i_apb_paddr.
// Returns 0 for an address it does not know.
function automatic bit reset_register_value(input logic [APB_ADDR_W-1:0] addr,
                                            output logic [31:0] value); /*verilator no_inline_task*/
  value = '0;
  if (addr == reg_addr("BUILD")) begin
    value = reset_build_value();
    return 1'b1;
  end
  return addr == reg_addr("IST_STATUS") || addr == reg_addr("IST_CTRL") ||
      addr == reg_addr("IRQ_ENABLE") || addr == reg_addr("IRQ_STATUS") ||
      addr == reg_addr("IST_PROG_ADDR");
endfunction

// settle: BUILD.latency and BUILD.latency1 have taken their reset values
function automatic void reset_check_prdata(input string step, input bit settle); /*verilator no_inline_task*/
  logic [31:0] value;
  logic [31:0] care;
  if (!reset_register_value(i_apb_paddr, value)) return;
  care = '1;
  if (!settle && i_apb_paddr == reg_addr("BUILD")) begin
    care = ~(reg_put("BUILD.latency", 32'hFF) | reg_put("BUILD.latency1", 32'hFF));
  end
  reset_expect(step, $sformatf("o_apb_prdata at %h", i_apb_paddr), 2048'(o_apb_prdata),
               2048'(value), APB_DATA_W, 2048'(care));
endfunction

// CONSTANT AXI OUTPUTS
function automatic void reset_check_axi_constants(input string step); /*verilator no_inline_task*/
  logic on;
  on = IST_EN;
  reset_expect_zero(step, "o_axi_arid", 2048'(o_axi_arid), AXI_ID_W);
  reset_expect_zero(step, "o_axi_awid", 2048'(o_axi_awid), AXI_ID_W);
  reset_expect_zero(step, "o_axi_arprot", 2048'(o_axi_arprot), 3);
  reset_expect_zero(step, "o_axi_awprot", 2048'(o_axi_awprot), 3);
  reset_expect(step, "o_axi_arsize", 2048'(o_axi_arsize), on ? 2048'(2) : '0, 3);
  reset_expect(step, "o_axi_awsize", 2048'(o_axi_awsize), on ? 2048'(2) : '0, 3);
  reset_expect(step, "o_axi_arburst", 2048'(o_axi_arburst), on ? 2048'(1) : '0, 2);
  reset_expect(step, "o_axi_awburst", 2048'(o_axi_awburst), on ? 2048'(1) : '0, 2);
  reset_expect(step, "o_axi_arcache", 2048'(o_axi_arcache), on ? 2048'(4'b0010) : '0, 4);
  reset_expect(step, "o_axi_awcache", 2048'(o_axi_awcache), on ? 2048'(4'b0010) : '0, 4);
  reset_expect(step, "o_axi_wstrb", 2048'(o_axi_wstrb), on ? 2048'(4'hF) : '0, AXI_DATA_W / 8);
endfunction

// ROWS GATED BY I_RST_N ITSELF
// Every cycle with i_rst_n low, the one before the first edge that samples it
// included
function automatic void reset_check_any_cycle(input string step); /*verilator no_inline_task*/
  reset_expect_zero(step, "o_axi_arvalid", 2048'(o_axi_arvalid), 1);
  reset_expect_zero(step, "o_axi_awvalid", 2048'(o_axi_awvalid), 1);
  reset_expect_zero(step, "o_axi_wvalid", 2048'(o_axi_wvalid), 1);
  reset_expect_zero(step, "o_axi_rready", 2048'(o_axi_rready), 1);
  reset_expect_zero(step, "o_axi_bready", 2048'(o_axi_bready), 1);
  reset_expect_zero(step, "o_apb_pready", 2048'(o_apb_pready), 1);
  reset_expect_zero(step, "o_apb_pslverr", 2048'(o_apb_pslverr), 1);
endfunction

// TDO
// TCK is low through every reset of these tests, so both latches are
// transparent and follow the table.
function automatic void reset_check_tdo(input string step, input bit shift_possible); /*verilator no_inline_task*/
  if (!shift_possible) reset_expect_zero(step, "o_tdo_en", 2048'(o_tdo_en), 1);
  if (o_tdo_en === 1'b0) reset_expect_zero(step, "o_tdo (o_tdo_en 0)", 2048'(o_tdo), 1);
endfunction

// COLUMN "IN RESET"
// From the first rising edge that samples i_rst_n low until it rises. settle
// is 0 only in the first such cycle.
function automatic void reset_check_in_reset(input string step, input bit settle); /*verilator no_inline_task*/
  reset_check_any_cycle(step);
  reset_check_tdo(step, 1'b0);
  reset_expect_zero(step, "o_auth_nonce_req", 2048'(o_auth_nonce_req), 1);

  // test bus
  reset_expect_zero(step, "o_tbus_valid", 2048'(o_tbus_valid), 1);
  reset_expect_zero(step, "o_tbus_data", 2048'(o_tbus_data), BUS_WIDTH);
  reset_expect_zero(step, "o_tbus1_valid", 2048'(o_tbus1_valid), 1);
  reset_expect_zero(step, "o_tbus1_data", 2048'(o_tbus1_data), BUS_WIDTH);

  // cores
  reset_expect_zero(step, "o_core_scan_in", 2048'(o_core_scan_in), NUM_NODES * CHANNELS);
  reset_expect_zero(step, "o_core_scan_en", 2048'(o_core_scan_en), NUM_NODES);
  reset_expect_zero(step, "o_core_shift_en", 2048'(o_core_shift_en), NUM_NODES);
  reset_expect_zero(step, "o_core_capture_req", 2048'(o_core_capture_req), NUM_NODES);

  // memories
  reset_expect_zero(step, "o_mem_ready", 2048'(o_mem_ready), NUM_MEMS);
  reset_expect_zero(step, "o_mem_ce", 2048'(o_mem_ce), NUM_MEMS);
  reset_expect_zero(step, "o_mem_we", 2048'(o_mem_we), NUM_MEMS);
  reset_expect_zero(step, "o_mem_addr", 2048'(o_mem_addr), NUM_MEMS * MEM_ADDR_W);
  reset_expect_zero(step, "o_mem_wdata", 2048'(o_mem_wdata), NUM_MEMS * MEM_DATA_W);
  reset_expect_zero(step, "o_mem_row_en", 2048'(o_mem_row_en), NUM_MEMS * 2);
  reset_expect_zero(step, "o_mem_row", 2048'(o_mem_row), NUM_MEMS * 2 * ROW_W);
  reset_expect_zero(step, "o_mem_io_en", 2048'(o_mem_io_en), NUM_MEMS * 2);
  reset_expect_zero(step, "o_mem_io", 2048'(o_mem_io), NUM_MEMS * 2 * IO_W);

  // OTP
  reset_expect_zero(step, "o_otp_req", 2048'(o_otp_req), 1);
  reset_expect_zero(step, "o_otp_we", 2048'(o_otp_we), 1);
  reset_expect_zero(step, "o_otp_addr", 2048'(o_otp_addr), OTP_ADDR_W);
  reset_expect_zero(step, "o_otp_wdata", 2048'(o_otp_wdata), OTP_DATA_W);

  // AXI manager
  reset_check_axi_constants(step);
  reset_expect_zero(step, "o_axi_araddr", 2048'(o_axi_araddr), AXI_ADDR_W);
  reset_expect_zero(step, "o_axi_arlen", 2048'(o_axi_arlen), 8);
  reset_expect_zero(step, "o_axi_awaddr", 2048'(o_axi_awaddr), AXI_ADDR_W);
  reset_expect_zero(step, "o_axi_awlen", 2048'(o_axi_awlen), 8);
  reset_expect_zero(step, "o_axi_wlast", 2048'(o_axi_wlast), 1);
  reset_expect_zero(step, "o_axi_wdata", 2048'(o_axi_wdata), AXI_DATA_W);

  // APB and interrupt
  reset_check_prdata(step, settle);
  reset_expect_zero(step, "o_irq", 2048'(o_irq), 1);
endfunction

// COLUMN "FROM CYCLE 0"
// Cycle 0 is the first with i_rst_n high. The flags name the events of the
// table that the test has made happen since the release.
bit reset_tap_shift_possible = 1'b0;  // the TAP may have entered Shift-IR or Shift-DR
bit reset_ist_started = 1'b0;  // a sequencer run may have started
bit reset_irq_enabled = 1'b0;  // software may have set a bit of IRQ_ENABLE

function automatic void reset_check_after(input string step, input int cycle); /*verilator no_inline_task*/
  reset_check_tdo(step, reset_tap_shift_possible);
  reset_expect_zero(step, "o_auth_nonce_req", 2048'(o_auth_nonce_req), 1);

  // test bus, with no word taken and serial mode
  reset_expect_zero(step, "o_tbus_valid", 2048'(o_tbus_valid), 1);
  reset_expect_zero(step, "o_tbus_data", 2048'(o_tbus_data), BUS_WIDTH);
  reset_expect_zero(step, "o_tbus1_valid", 2048'(o_tbus1_valid), 1);
  reset_expect_zero(step, "o_tbus1_data", 2048'(o_tbus1_data), BUS_WIDTH);

  // cores, with no node enabled
  reset_expect_zero(step, "o_core_scan_in", 2048'(o_core_scan_in), NUM_NODES * CHANNELS);
  reset_expect_zero(step, "o_core_scan_en", 2048'(o_core_scan_en), NUM_NODES);
  reset_expect_zero(step, "o_core_shift_en", 2048'(o_core_shift_en), NUM_NODES);
  reset_expect_zero(step, "o_core_capture_req", 2048'(o_core_capture_req), NUM_NODES);

  // memories held by the load, which has not shifted the chain yet
  reset_expect_zero(step, "o_mem_ready", 2048'(o_mem_ready), NUM_MEMS);
  reset_expect_zero(step, "o_mem_ce", 2048'(o_mem_ce), NUM_MEMS);
  reset_expect(step, "o_mem_we", 2048'(o_mem_we), cycle == 0 ? '0 : '1, NUM_MEMS);
  reset_expect_zero(step, "o_mem_addr", 2048'(o_mem_addr), NUM_MEMS * MEM_ADDR_W);
  reset_expect_zero(step, "o_mem_wdata", 2048'(o_mem_wdata), NUM_MEMS * MEM_DATA_W);
  reset_expect_zero(step, "o_mem_row_en", 2048'(o_mem_row_en), NUM_MEMS * 2);
  reset_expect_zero(step, "o_mem_row", 2048'(o_mem_row), NUM_MEMS * 2 * ROW_W);
  reset_expect_zero(step, "o_mem_io_en", 2048'(o_mem_io_en), NUM_MEMS * 2);
  reset_expect_zero(step, "o_mem_io", 2048'(o_mem_io), NUM_MEMS * 2 * IO_W);

  // OTP, up to the load's first read
  reset_expect(step, "o_otp_req", 2048'(o_otp_req), 2048'(cycle == RESET_FIRST_OTP_READ), 1);
  reset_expect_zero(step, "o_otp_we", 2048'(o_otp_we), 1);
  reset_expect_zero(step, "o_otp_addr", 2048'(o_otp_addr), OTP_ADDR_W);
  reset_expect_zero(step, "o_otp_wdata", 2048'(o_otp_wdata), OTP_DATA_W);

  // AXI manager
  reset_check_axi_constants(step);
  if (!reset_ist_started) begin
    reset_expect_zero(step, "o_axi_arvalid", 2048'(o_axi_arvalid), 1);
    reset_expect_zero(step, "o_axi_awvalid", 2048'(o_axi_awvalid), 1);
    reset_expect_zero(step, "o_axi_wvalid", 2048'(o_axi_wvalid), 1);
    reset_expect(step, "o_axi_rready", 2048'(o_axi_rready), 2048'(IST_EN), 1);
    reset_expect_zero(step, "o_axi_araddr", 2048'(o_axi_araddr), AXI_ADDR_W);
    reset_expect_zero(step, "o_axi_arlen", 2048'(o_axi_arlen), 8);
    reset_expect_zero(step, "o_axi_awaddr", 2048'(o_axi_awaddr), AXI_ADDR_W);
    reset_expect_zero(step, "o_axi_awlen", 2048'(o_axi_awlen), 8);
    reset_expect_zero(step, "o_axi_wlast", 2048'(o_axi_wlast), 1);
  end
  reset_expect(step, "o_axi_bready", 2048'(o_axi_bready), 2048'(IST_EN), 1);
  if (o_axi_wvalid === 1'b0) reset_expect_zero(step, "o_axi_wdata", 2048'(o_axi_wdata), AXI_DATA_W);

  // APB and interrupt. Registers hold their reset values in cycle 0.
  reset_expect(step, "o_apb_pready", 2048'(o_apb_pready), 2048'(1), 1);
  if (!(i_apb_psel && i_apb_penable)) begin
    reset_expect_zero(step, "o_apb_pslverr", 2048'(o_apb_pslverr), 1);
  end
  if (cycle == 0) reset_check_prdata(step, 1'b1);
  if (!reset_irq_enabled) reset_expect_zero(step, "o_irq", 2048'(o_irq), 1);
endfunction

// WATCH
// Samples on the falling edge, where reset_before tells whether the last
// rising edge sampled i_rst_n low.
bit reset_watch_on = 1'b0;
bit reset_window_open = 1'b0;
int reset_window_cycle = 0;
int reset_low_cycles = 0;  // cycles checked against "In reset"
int reset_any_cycles = 0;  // cycles with i_rst_n low before the first edge that samples it
int reset_after_cycles = 0;  // cycles checked against "From cycle 0"
int reset_tck_rises = 0;  // rising TCK edges since the release
logic reset_tck_before = 1'b0;
string reset_step = "reset";

always @(negedge clk) begin : reset_watch
  string step;
  if (reset_watch_on) begin
    if (i_rst_n === 1'b0 && reset_before) begin
      step = $sformatf("cycle %0d, %s, in reset", bus_cycle, reset_step);
      reset_check_in_reset(step, reset_low_cycles > 0);
      reset_low_cycles++;
      reset_window_open = 1'b1;
      reset_window_cycle = 0;
      reset_tck_rises = 0;
    end else if (i_rst_n === 1'b0) begin
      reset_check_any_cycle($sformatf("cycle %0d, %s, i_rst_n low before its first edge",
                                      bus_cycle, reset_step));
      reset_any_cycles++;
    end else if (reset_window_open) begin
      if (i_tck === 1'b1 && reset_tck_before === 1'b0) reset_tck_rises++;
      reset_tap_shift_possible = reset_tck_rises >= 4;
      step = $sformatf("cycle %0d after %s", reset_window_cycle, reset_step);
      reset_check_after(step, reset_window_cycle);
      reset_after_cycles++;
      reset_window_cycle++;
      if (reset_window_cycle > RESET_WINDOW) reset_window_open = 1'b0;
    end
  end else begin
    reset_window_open = 1'b0;
  end
  reset_tck_before = i_tck;
end

// TAP RESET WATCH
// The fall of i_trst_n may pass through both synchronizer flops, so o_tdo_en
// is checked from the third cycle after the pin falls. The TAP reaches
// Shift-IR or Shift-DR at the fourth rising TCK edge after the release at the
// earliest.
localparam int TRST_REPAIR_BITS = NUM_MEMS * (4 + 2 * ROW_W + 2 * IO_W);

bit trst_watch_on = 1'b0;
bit trst_restart = 1'b0;  // the chain SIB was open, so the load restarts
logic [NUM_MEMS-1:0] trst_ready;  // o_mem_ready before the TAP reset
logic [2047:0] trst_repair;  // repair ports in the cycle after the fall
longint trst_fall = -1;  // cycle in which the i_trst_n pin fell
longint trst_rise = -1;
int trst_tck_rises = 0;
int trst_checked_cycles = 0;
logic trst_tck_before = 1'b0;

function automatic logic [2047:0] trst_repair_ports(); /*verilator no_inline_task*/
  return 2048'({o_mem_row_en, o_mem_row, o_mem_io_en, o_mem_io});
endfunction

always @(negedge i_trst_n) begin
  trst_fall = bus_cycle;
  trst_rise = -1;
  trst_tck_rises = 0;
end

always @(posedge i_trst_n) trst_rise = bus_cycle;

always @(negedge clk) begin : trst_watch
  string step;
  if (trst_watch_on && trst_fall >= 0) begin
    step = $sformatf("cycle %0d, %0d after i_trst_n fell%s", bus_cycle, bus_cycle - trst_fall,
                     trst_rise >= 0 ? $sformatf(", %0d after it rose", bus_cycle - trst_rise) : "");
    if (trst_rise >= 0 && i_tck === 1'b1 && trst_tck_before === 1'b0) trst_tck_rises++;
    if (bus_cycle >= trst_fall + 3 && trst_tck_rises < 4) begin
      reset_expect_zero(step, "o_tdo_en", 2048'(o_tdo_en), 1);
    end
    if (o_tdo_en === 1'b0) reset_expect_zero(step, "o_tdo (o_tdo_en 0)", 2048'(o_tdo), 1);
    if (trst_restart) begin
      // No TCK edge shifts the chain, and the restarted load has no word yet.
      if (bus_cycle == trst_fall + 1) trst_repair = trst_repair_ports();
      if (bus_cycle == trst_fall + RESET_FIRST_OTP_READ) begin
        $display("repair ports %s zero before the restarted load's first word",
                 trst_repair_ports() == '0 ? "are" : "are not");
      end
      if (bus_cycle > trst_fall + 1 && bus_cycle <= trst_fall + RESET_FIRST_OTP_READ) begin
        reset_expect_zero(step, "o_mem_ready", 2048'(o_mem_ready), NUM_MEMS);
        reset_expect_zero(step, "o_otp_req (restarted load)", 2048'(o_otp_req), 1);
        reset_expect(step, "repair ports", trst_repair_ports(), trst_repair, TRST_REPAIR_BITS);
      end
    end else begin
      reset_expect(step, "o_mem_ready", 2048'(o_mem_ready), 2048'(trst_ready), NUM_MEMS);
      reset_expect_zero(step, "o_otp_req", 2048'(o_otp_req), 1);
    end
    trst_checked_cycles++;
  end
  trst_tck_before = i_tck;
end
