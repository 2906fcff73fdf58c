// Resets in mid-traffic: every output against the reset tables, and an access on every port in
// the first cycles after each reset.

// RELEASE TIMING
// An event starts at a falling edge in cycle X. i_rst_n is first sampled low
// at the end of X + 1 and rises at the edge that ends X + hold, so cycle 0 of
// the specification, the first with i_rst_n high, is X + hold + 1.
localparam int RESET_PIN_WORDS = 60;
localparam int RESET_LOAD_LIMIT = 20_000;

longint reset_cycle0 = 0;

// Cycles with i_rst_n low, from +RESET_HOLD or drawn. Two is the shortest
// reset that gives BUILD its reset value.
function automatic int reset_hold(); /*verilator no_inline_task*/
  int hold;
  if ($value$plusargs("RESET_HOLD=%d", hold)) return hold;
  return $urandom_range(8, 2);
endfunction

// FIRST-CYCLE ACCESSES
// The first rising TCK edge that the TAP can take is one in cycle 1. A
// discarded edge in cycle 0 is followed by TMS 1, 0, 0, which reaches
// Shift-DR only if it was taken.
task automatic reset_first_tap(input bit edge_in_cycle0); /*verilator no_inline_task*/
  i_tms = 1'b0;
  if (edge_in_cycle0) begin
    wait_until_cycle(reset_cycle0);
    i_tck = 1'b1;
    repeat (tck_half) @(negedge clk);
    i_tck = 1'b0;
    reset_tck(1'b1);
    reset_tck(1'b0);
    reset_tck(1'b0);
    i_tms = 1'b0;
    repeat (4) @(negedge clk);
    if (o_tdo_en !== 1'b0) begin
      tb_error($sformatf("%s: o_tdo_en %b, the TCK edge in cycle 0 was taken", reset_step, o_tdo_en
               ));
    end
    tap_state = TAP_IDLE;
  end else begin
    wait_until_cycle(reset_cycle0);
    tap_rise_next();
  end
  setup_check_idcode($sformatf("IDCODE after the first TCK edge, %s", reset_step));
endtask

task automatic reset_tck(input bit tms); /*verilator no_inline_task*/
  i_tms = tms;
  repeat (tck_half) @(negedge clk);
  i_tck = 1'b1;
  repeat (tck_half) @(negedge clk);
  i_tck = 1'b0;
endtask

// Valid words on both pin pairs from cycle 0. The pin-bus enable is 0, so
// the block takes none, and the stream model, loaded once the reset has
// cleared it, expects no word back and no node activity.
task automatic reset_first_pins(); /*verilator no_inline_task*/
  int warnings;
  bus_stream.delete();
  bus1_stream.delete();
  stream_append_ignored(RESET_PIN_WORDS);
  repeat (RESET_PIN_WORDS) bus1_stream.push_back({1'b1, 1'b0, BUS_WIDTH'($urandom())});
  seg_building = 0;
  bus_start = reset_cycle0;
  bus_playing = 1'b1;
  wait_until_cycle(reset_cycle0);
  model_load_stream(bus_start);
  warnings = stream_predict(0);
  if (warnings != 0) tb_error($sformatf("stream model: %0d warnings", warnings));
  bus_returned.delete();
  bus1_returned.delete();
  node_check = 1'b1;
  bus_check = 1'b1;
  wait_until_cycle(bus_start + RESET_PIN_WORDS + spec_latency(0) + 4);
  bus_playing = 1'b0;
  if (bus_returned.size() != 0 || bus1_returned.size() != 0) begin
    tb_error($sformatf("%s: %0d and %0d words returned on the pin pairs from ignored words",
                       reset_step, bus_returned.size(), bus1_returned.size()));
  end
endtask

// Late OTP read data, every core's acknowledge and scan outputs, and a nonce,
// from the last cycle in reset through cycle 1. The block must ignore all of
// them.
task automatic reset_first_ignored(); /*verilator no_inline_task*/
  wait_until_cycle(reset_cycle0 - 1);
  force u_dut.i_otp_rvalid = 1'b1;
  force u_dut.i_otp_rdata = '1;
  force u_dut.i_core_capture_ack = '1;
  force u_dut.i_core_scan_out = '1;
  force u_dut.i_auth_nonce_valid = 1'b1;
  force u_dut.i_auth_nonce = '1;
  repeat (3) @(negedge clk);
  release u_dut.i_otp_rvalid;
  release u_dut.i_otp_rdata;
  release u_dut.i_core_capture_ack;
  release u_dut.i_core_scan_out;
  release u_dut.i_auth_nonce_valid;
  release u_dut.i_auth_nonce;
endtask

// System reads on every memory from cycle 0. The load holds the memories,
// so none may reach its macro until o_mem_ready rises, and the first ready
// cycle passes the request on.
task automatic reset_first_sys(); /*verilator no_inline_task*/
  wait_until_cycle(reset_cycle0 - 1);
  gate_ready_seen = '0;
  gate_ready_watch = 1'b1;
  repair_sys_watch = 1'b1;
endtask

// RESET EVENT
// Holds i_rst_n low for hold cycles with the watch on and makes the
// first-cycle accesses. Returns once the pin words have drained.
task automatic reset_event(input int hold, input string step, input bit edge_in_cycle0); /*verilator no_inline_task*/
  reset_step = step;
  reset_low_cycles = 0;
  reset_any_cycles = 0;
  reset_after_cycles = 0;
  reset_watch_on = 1'b1;
  @(negedge clk);
  reset_cycle0 = bus_cycle + hold + 1;
  $display("%s: i_rst_n low for %0d cycles, cycle 0 is %0d", step, hold, reset_cycle0);
  fork
    sys_reset(hold);
    reset_first_tap(edge_in_cycle0);
    reset_first_pins();
    reset_first_ignored();
    reset_first_sys();
  join
  wait_until_cycle(reset_cycle0 + RESET_WINDOW + 1);
  reset_watch_on = 1'b0;
  if (reset_any_cycles != 1 || reset_low_cycles != hold - 1 ||
      reset_after_cycles != RESET_WINDOW + 1) begin
    tb_error($sformatf("%s: %0d, %0d and %0d cycles checked, expected 1 before the first edge, %s",
                       step, reset_any_cycles, reset_low_cycles, reset_after_cycles,
                       $sformatf("%0d in reset and %0d after it", hold - 1, RESET_WINDOW + 1)));
  end
endtask

// An APB transfer in its access phase through the reset completes in cycle 0.
task automatic reset_apb_through(input bit write, input string name, input logic [31:0] wdata,
                                 output logic [31:0] rdata); /*verilator no_inline_task*/
  logic slverr;
  wait_cycles(1);
  apb_transfer(write, reg_addr(name), wdata, -1, rdata, slverr);
  if (apb_done_cycle != reset_cycle0 || slverr !== 1'b0) begin
    tb_error($sformatf("APB %s of %s through the reset completed in cycle %0d, pslverr %b, %s %0d",
                       write ? "write" : "read", name, apb_done_cycle, slverr,
                       "expected cycle 0 at", reset_cycle0));
  end
endtask

// The load that the reset started, against the C decoder
task automatic reset_check_load(input string step); /*verilator no_inline_task*/
  mem_wait_ready(RESET_LOAD_LIMIT);
  repair_sys_stop();
  gate_ready_watch = 1'b0;
  if (gate_ready_seen !== '1) begin
    tb_error($sformatf("%s: first ready cycle seen for %b", step, gate_ready_seen));
  end
  repair_load();
endtask

// I_RST_N IN A FUSE LOAD
task automatic reset_in_load(); /*verilator no_inline_task*/
  int waited;
  int reads;
  logic [31:0] word;
  logic [31:0] expected;
  repair_init();
  gate_fuse_image();
  model_to_otp();
  sys_reset(5);

  // a read outstanding in the middle of the load
  reads = u_otp.read_count;
  waited = 0;
  while (!(u_otp.read_count >= reads + 6 && u_otp.read_pending) && waited < RESET_LOAD_LIMIT) begin
    @(negedge clk);
    waited++;
  end
  if (o_mem_ready !== '0) tb_error($sformatf("o_mem_ready %b during the load", o_mem_ready));
  $display("reset after %0d OTP reads of the load, one outstanding: %b",
           u_otp.read_count - reads, u_otp.read_pending);
  reset_ist_started = 1'b0;
  reset_irq_enabled = 1'b0;
  fork
    reset_event(reset_hold(), "i_rst_n in a fuse load", 1'b0);
    reset_apb_through(1'b0, "BUILD", '0, word);
  join
  expected = reset_build_value();
  if (word !== expected) tb_error($sformatf("BUILD read %h through the reset, expected %h", word,
                                            expected));
  reset_check_load("load after a reset in a load");
endtask

// I_RST_N IN A MARCH, A PLAY, A READ BURST, AN APB WRITE AND A TAP SCAN
task automatic reset_in_traffic(); /*verilator no_inline_task*/
  int nodes[$] = '{2, 5};
  logic [BUS_WIDTH-1:0] played[$];
  logic [BUS_WIDTH-1:0] idle[$];
  logic [4095:0] dout;
  logic [31:0] word;
  logic [31:0] enable;
  int waited;

  // nodes, then a March of one group per memory on controller 0
  net_random_cores(20);
  net_random_layout(nodes, 8, 0);
  node_apply();
  for (int m = 0; m < SLOTS_PER_CONTROLLER; m++) begin
    plan_enable[m] = 1'b1;
    plan_group[m]  = m;
  end
  mem_configure(0);
  mem_start(0);
  $display("March started in cycle %0d", bus_cycle);

  // the sequencer plays a pattern set and idle words
  ist_prepare(16, 80);
  u_axi_mem.ready_in_reset = 1'b1;
  stream_reset_words();
  put_pattern_set(6, 50, 1'b1);
  stream_spread(0);
  stream_fill_expected();
  played.delete();
  foreach (bus_stream[i]) played.push_back(bus_stream[i].data);
  idle_words(1500, idle);
  foreach (idle[i]) played.push_back(idle[i]);
  void'(ist_put_play(played));
  void'(ist_put_end());
  ist_load(32'h0005_0000, 32'h0006_0000);
  tap_ir(IR_IDCODE);
  bus_returned.delete();
  ist_start();

  // an IDCODE scan left in Shift-DR while the PLAY runs
  tap_dr_begin(13, setup_random_bits(), dout);
  waited = 0;
  while (bus_returned.size() < 40 && waited < RESET_LOAD_LIMIT) begin
    @(negedge clk);
    waited++;
  end
  reg_expect("IST_STATUS", reg_put("IST_STATUS.busy", 1), 0, reg_put("IST_STATUS.busy", 1));
  reg_expect("BIST_STATUS", reg_put("BIST_STATUS.busy", 1), 0, reg_put("BIST_STATUS.busy", 1));

  // the reset with a read burst outstanding and an APB write in its access phase
  waited = 0;
  while (u_axi_mem.reads.size() == 0 && waited < 1000) begin
    @(negedge clk);
    waited++;
  end
  if (u_axi_mem.reads.size() == 0) tb_error("no read burst outstanding");
  if (o_mem_ready[SLOTS_PER_CONTROLLER-1:0] !== '0) begin
    tb_error($sformatf("o_mem_ready %b, the March on controller 0 has ended", o_mem_ready));
  end
  $display("reset with %0d read bursts outstanding and %0d words returned",
           u_axi_mem.reads.size(), bus_returned.size());
  enable = reg_put("IRQ_ENABLE.ist_done", 1) | reg_put("IRQ_ENABLE.bist_done", 1);
  reset_ist_started = 1'b0;
  reset_irq_enabled = 1'b1;
  fork
    reset_event(reset_hold(), "i_rst_n in a March, a PLAY and a TAP scan", 1'b1);
    reset_apb_through(1'b1, "IRQ_ENABLE", enable, word);
  join

  // everything stopped, the write of cycle 0 taken, and the load runs again
  reg_expect("IRQ_ENABLE", enable);
  reg_write("IRQ_ENABLE", 0);
  reset_check_load("load after a reset in a March");
  reg_expect("IST_STATUS", 0);
  reg_expect("BIST_STATUS", 0, 0);
  ist_finish_checks();
  u_axi_mem.ready_in_reset = 1'b0;

  // a small pattern set from the pins
  net_random_cores(20);
  net_random_layout(nodes, 8, 0);
  node_apply();
  pinbus_set(1'b1);
  stream_reset_words();
  put_pattern_set(3, 50, 1'b1);
  stream_spread(10);
  stream_fill_expected();
  stream_run();
endtask

// I_RST_N WITH WRITE RESPONSES HELD, AND A RUN STARTED IN CYCLE 0
// The start is an APB write held through the reset, so the run fetches from
// the reset program address 0 and writes its result block there.
task automatic reset_in_writes(); /*verilator no_inline_task*/
  int held_command;
  int end_command;
  logic [31:0] word;
  bit done;
  tap_reset();
  ist_prepare(8, 80);
  ist_start_held(32'h0007_0000, 32'h0008_0000, held_command);
  if (u_axi_mem.responses.size() == 0) tb_error("no write response held");

  ist_program_reset();
  void'(ist_put_wait(4));
  end_command = ist_put_end();
  foreach (ist_program[i]) u_axi_mem.write_word(32'(4 * i), ist_program[i]);
  u_axi_mem.set_read_window('0, 32'(4 * ist_program.size() + FETCH_AHEAD_BYTES));
  u_axi_mem.set_write_window('0, 32'd8);
  u_axi_mem.b_hold_until = -1;
  ist_prog_addr = '0;
  ist_result_addr = '0;
  reset_ist_started = 1'b1;
  reset_irq_enabled = 1'b0;
  fork
    reset_event(reset_hold(), "i_rst_n with write responses held", 1'b0);
    reset_apb_through(1'b1, "IST_CTRL", reg_put("IST_CTRL.start", 1), word);
  join
  ist_wait(IST_WAIT_LIMIT, done);
  ist_check_end(0, end_command, 0);
  ist_finish_checks();
  foreach (u_axi_mem.read_log[i]) begin
    if (u_axi_mem.read_log[i].cycle >= reset_cycle0) begin
      $display("first read burst of the run taken in cycle %0d after the reset",
               u_axi_mem.read_log[i].cycle - reset_cycle0);
      break;
    end
  end
  reset_check_load("load after a reset with write responses held");
endtask

task automatic test_reset_sys(); /*verilator no_inline_task*/
  tck_half = 2;
  reset_in_load();
  reset_in_traffic();
  reset_in_writes();
  $display("checked %0d output bits in and after the resets", reset_checked_bits);
endtask

// I_TRST_N IN A SETUP SCAN
// After the TAP reset, TMS 1, 0, 0 reaches Shift-DR only from Run-Test/Idle,
// so o_tdo_en staying 0 shows that the TAP left the reset in
// Test-Logic-Reset. The edges come three cycles after the pin rises, when the
// synchronized reset has risen.
task automatic trst_release_check(input string step); /*verilator no_inline_task*/
  i_tms = 1'b0;
  repeat (3) @(negedge clk);
  reset_tck(1'b1);
  reset_tck(1'b0);
  reset_tck(1'b0);
  i_tms = 1'b0;
  repeat (4) @(negedge clk);
  if (o_tdo_en !== 1'b0) begin
    tb_error($sformatf("%s: o_tdo_en %b after TMS 1, 0, 0, the TAP was not in Test-Logic-Reset",
                       step, o_tdo_en));
  end
  tap_state = TAP_IDLE;
  setup_check_idcode($sformatf("IDCODE after %s", step));
endtask

// TCK edges with TMS 0 while the pin is low, which the TAP must ignore, then
// the release
task automatic trst_pulse(input int cycles); /*verilator no_inline_task*/
  fork
    tap_trst(cycles);
    begin
      wait (i_trst_n === 1'b0);
      repeat (3) @(negedge clk);
      while (i_trst_n === 1'b0) begin
        i_tck = 1'b1;
        repeat (2) @(negedge clk);
        i_tck = 1'b0;
        if (i_trst_n === 1'b0) repeat (2) @(negedge clk);
      end
    end
  join
  i_tck = 1'b0;
endtask

// An APB read while the TAP is in reset, which must complete at once
task automatic trst_apb(); /*verilator no_inline_task*/
  logic [31:0] word;
  logic [31:0] expected;
  logic slverr;
  wait (i_trst_n === 1'b0);
  wait_cycles(2);
  apb_read(reg_addr("BUILD"), word, slverr);
  expected = reset_build_value() & ~reg_put("BUILD.latency", 32'hFF);
  expected |= reg_put("BUILD.latency", 32'(spec_pair_latency(0)));
  if (slverr !== 1'b0 || word !== expected || apb_done_cycle > trst_fall + 6) begin
    tb_error($sformatf("BUILD read %h, pslverr %b, in cycle %0d during the TAP reset from %0d", word,
                       slverr, apb_done_cycle, trst_fall));
  end
endtask

task automatic test_reset_trst(); /*verilator no_inline_task*/
  int nodes[$] = '{3, 6};
  int cut;
  int slice;
  int reads;
  longint trst_cycle;
  logic [4095:0] dout;
  logic pinbus;
  tck_half = 2;
  setup_wait_load_done();
  tap_reset();

  // pin words to two nodes, the chain SIB open and a setup scan left in Shift-DR
  net_random_cores(20);
  net_random_layout(nodes, 8, 0);
  net_print_layout();
  node_apply();
  pinbus_set(1'b1);
  net_open({CHAIN_SLOT});
  stream_reset_words();
  put_pattern_set(32, 50, 1'b1);
  stream_spread(0);
  stream_fill_expected();

  // Words up to the cut are taken. The pins carry gaps while the enable
  // clears, and words that must be ignored from nine cycles after the cut.
  slice = 0;
  while (slice < slice_word.size() - 1 && word_entry[slice_word[slice]] < 500) slice++;
  cut = word_entry[slice_word[slice]+geo_words/2];
  for (int i = cut; i < bus_stream.size(); i++) bus_stream[i] = {1'b0, 1'b0, bus_stream[i].data};
  for (int i = cut + 9; i < bus_stream.size(); i++) bus_stream[i].pin_valid = 1'b1;
  stream_append_ignored(200);
  stream_launch();
  trst_cycle = run_start + cut + 2;
  $display("pin words from cycle %0d, gaps from cycle %0d, i_trst_n falls in cycle %0d", run_start,
           run_start + cut, trst_cycle + 1);
  net_scan_abort($urandom_range(20, 60), setup_random_bits(), dout);
  if (bus_cycle >= trst_cycle) tb_error("the setup scan ends after the planned TAP reset");
  wait_until_cycle(trst_cycle);

  // the TAP reset, which restarts the load
  reads = u_otp.read_count;
  u_otp.expect_restart();
  trst_restart = 1'b1;
  trst_checked_cycles = 0;
  trst_watch_on = 1'b1;
  fork
    trst_pulse($urandom_range(12, 4));
    trst_apb();
  join
  trst_release_check("i_trst_n in a setup scan with the chain SIB open");
  fork
    repair_expect_reload(reads, "load restarted by i_trst_n");
    stream_finish();
  join
  trst_watch_on = 1'b0;
  pinbus_get(pinbus);
  if (pinbus !== 1'b0) tb_error("pin-bus enable set after i_trst_n");
  net_open('{2 + 2 * nodes[0], 2 + 2 * nodes[1]});
  node_check_status();
  net_close();

  // a March on controller 2 and a scan of its status left in Shift-DR
  mem_init();
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
    plan_enable[2*SLOTS_PER_CONTROLLER+j] = 1'b1;
    plan_group[2*SLOTS_PER_CONTROLLER+j]  = j;
  end
  mem_configure(2);
  mem_start(2);
  net_scan_abort($urandom_range(5, 40), setup_random_bits(), dout);
  trst_ready = o_mem_ready;
  if (trst_ready[2*SLOTS_PER_CONTROLLER+:SLOTS_PER_CONTROLLER] !== '0) begin
    tb_error($sformatf("o_mem_ready %b, the March on controller 2 is not running", o_mem_ready));
  end
  trst_restart = 1'b0;
  trst_watch_on = 1'b1;
  fork
    trst_pulse($urandom_range(12, 4));
    trst_apb();
  join
  trst_release_check("i_trst_n in a setup scan during a March");
  trst_watch_on = 1'b0;
  mem_open({ctrl_status_slot(2), fifo_status_slot(2)});
  mem_drain(2);
  mem_check_run(2, 1'b0);
  $display("checked %0d cycles of the TAP resets, %0d output bits", trst_checked_cycles,
           reset_checked_bits);
endtask

// DISPATCH
task automatic run_reset_test(input string name, output bit found); /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "reset_sys": test_reset_sys();
    "reset_trst": test_reset_trst();
    default: found = 1'b0;
  endcase
endtask
