// Tests that also run on the synthesized or routed netlist. They reach the design
// through its ports only.

// RESET FROM X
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

task automatic gate_check_outputs(input int cycle); /*verilator no_inline_task*/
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
endtask

// The testbench holds i_rst_n low from power-up for ten cycles before any test
// starts, so the design comes out of reset from unknown register values. The
// reset watch checks every output against the reset table from power-up, the
// rows gated by i_rst_n itself already before the first clock edge.
localparam int GATE_POWER_UP_CYCLES = 10;

initial begin : gate_power_up
  string name;
  if ($value$plusargs("TEST=%s", name) && name == "gate_reset_x") begin
    reset_step = "the reset from power-up";
    reset_watch_on = 1'b1;
    #1;
    reset_check_any_cycle("power-up, before the first clock edge");
    reset_any_cycles++;
  end
end

task automatic test_gate_reset_x(); /*verilator no_inline_task*/
  while (reset_window_open) @(negedge clk);
  reset_watch_on = 1'b0;
  if (reset_any_cycles != 1 || reset_low_cycles != GATE_POWER_UP_CYCLES ||
      reset_after_cycles != RESET_WINDOW + 1) begin
    tb_error($sformatf("%0d, %0d and %0d cycles checked, expected 1, %0d and %0d",
                       reset_any_cycles, reset_low_cycles, reset_after_cycles,
                       GATE_POWER_UP_CYCLES, RESET_WINDOW + 1));
  end
  $display("checked %0d output bits in %0d cycles of reset and %0d after it", reset_checked_bits,
           reset_low_cycles, reset_after_cycles);
endtask

// FUSE IMAGE AND CHAIN
// Three memories of each controller, a skip record after the first two, and a
// second record for the first memory, which must win
function automatic void gate_fuse_image(); /*verilator no_inline_task*/
  int slots[$];
  int mems[$];
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) slots.push_back(j);
  for (int c = 0; c < CONTROLLERS; c++) begin
    slots.shuffle();
    for (int k = 0; k < 3; k++) mems.push_back(SLOTS_PER_CONTROLLER * c + slots[k]);
  end
  mems.shuffle();
  fuse_image_clear();
  foreach (mems[i]) begin
    if (i == 2) void'(fuse_image_append_skip());
    void'(fuse_image_append(mems[i], longint'(fuse_random_value(mems[i], $urandom_range(15, 1)))));
  end
  void'(fuse_image_append(mems[0], longint'(fuse_random_value(mems[0], $urandom_range(15, 1)))));
  $display("fuse image: %0d records over %0d bits, memory %0d recorded twice", mems.size() + 2,
           fuse_image_cursor(), mems[0]);
endfunction

// The repair chain as the C decoder builds it from the last parsed image
function automatic logic [1023:0] gate_decoded_chain(); /*verilator no_inline_task*/
  logic [1023:0] chain = '0;
  for (int w = 0; w < 32; w++) chain[32*w+:32] = 32'(fuse_chain_word(w));
  return chain & seg_mask(CHAIN_SLOT);
endfunction

// GATED SHIFT
// Configuration segments of the global slot, two nodes, a controller, a fault
// FIFO, three collars and the loader
function automatic void gate_config_slots(output int slots[$]); /*verilator no_inline_task*/
  slots = '{
      GLOBAL_SLOT,
      1 + 2 * 2,
      1 + 2 * 7,
      ctrl_config_slot(1),
      fifo_config_slot(0),
      collar_config_slot(3),
      collar_config_slot(12),
      collar_config_slot(23),
      LOADER_CONFIG_SLOT
  };
endfunction

// Two writes of every open configuration segment, a random value and then its
// complement, each scan reading back what the one before wrote
task automatic gate_config_rounds(input string step); /*verilator no_inline_task*/
  seg_array_t wvalues;
  seg_array_t rvalues;
  seg_array_t expected;
  for (int round = 0; round < 2; round++) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      expected[s] = seg_expected(s);
      if (!seg_is_config(s)) wvalues[s] = '0;
      else if (!net_sib_open[s]) wvalues[s] = net_config[s];
      else if (round == 1) wvalues[s] = ~net_config[s] & seg_mask(s);
      else wvalues[s] = setup_random_value(s);
    end
    net_rw_all(wvalues, rvalues);
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (net_sib_open[s] && seg_is_config(s)) begin
        setup_check_fields(s, rvalues[s], expected[s], $sformatf("%s, write %0d", step, round));
      end
    end
  end
  setup_read_all($sformatf("%s, read-back", step));
endtask

task automatic test_gate_gated_shift(); /*verilator no_inline_task*/
  int slots[$];
  int reads;
  logic [1023:0] value;
  logic [1023:0] written;
  tck_half = 2;
  setup_wait_load_done();
  tap_reset();

  // configuration segments
  gate_config_slots(slots);
  net_open(slots);
  gate_config_rounds("configuration");
  net_close();
  tap_ir(IR_IDCODE);
  setup_check_idcode("IDCODE with every SIB closed");
  tap_ir(IR_SETUP);
  net_open(slots);
  setup_read_all("configuration held while closed");
  net_close();

  // a fuse image from the C encoder, loaded by a reset
  repair_init();
  gate_fuse_image();
  model_to_otp();
  sys_reset(5);
  repair_load();

  // every memory's shadow value against the C decoder, then a new chain
  net_open({CHAIN_SLOT});
  setup_expect_ready('0, "chain SIB open");
  written = setup_random_value(CHAIN_SLOT);
  seg_rw(CHAIN_SLOT, written, value);
  setup_check_fields(CHAIN_SLOT, value, gate_decoded_chain(), "chain after the load");
  chain_check_ports(written);
  seg_read(CHAIN_SLOT, value);
  setup_check_fields(CHAIN_SLOT, value, written, "chain read-back");

  // the chain and the short configuration segments in one path
  net_open({1 + 2 * 7, fifo_config_slot(0), collar_config_slot(23), LOADER_CONFIG_SLOT,
            CHAIN_SLOT});
  gate_config_rounds("configuration and chain");
  chain_check_ports(net_config[CHAIN_SLOT]);

  // Closing the chain SIB at Update-DR releases the memories and starts no load.
  reads = u_otp.read_count;
  net_close();
  wait_cycles(2);
  setup_expect_ready('1, "chain SIB closed at Update-DR");
  chain_check_ports(net_config[CHAIN_SLOT]);
  if (u_otp.read_count != reads) begin
    tb_error($sformatf("%0d OTP reads after the chain SIB closed at Update-DR",
                       u_otp.read_count - reads));
  end
endtask

// RESET IN MID-TRAFFIC
localparam int GATE_RESET_HOLD = 8;
localparam int GATE_TRAFFIC_LIMIT = 20_000;

bit gate_watch_on = 1'b0;
int gate_watch_cycle = 0;
int gate_reset_cycles = 0;
bit gate_ready_watch = 1'b0;
logic [NUM_MEMS-1:0] gate_ready_seen;

// Every control output known on each falling edge while the watch is on. The
// reset watch checks the values of the reset table.
initial begin : gate_watch
  forever begin
    wait (gate_watch_on);
    @(negedge clk);
    if (!gate_watch_on) continue;
    gate_check_outputs(gate_watch_cycle);
    if (i_rst_n === 1'b0 && reset_before) gate_reset_cycles++;
    gate_watch_cycle++;
  end
end

// A system request in the first cycle with o_mem_ready high is taken.
always @(posedge clk) begin : gate_first_ready
  if (gate_ready_watch && i_rst_n === 1'b1 && !reset_before) begin
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (!gate_ready_seen[m] && o_mem_ready[m] === 1'b1) begin
        gate_ready_seen[m] = 1'b1;
        if (o_mem_ce[m] !== i_sys_ce[m] || o_mem_we[m] !== i_sys_we[m] ||
            o_mem_addr[m] !== i_sys_addr[m]) begin
          tb_error($sformatf(
                   "memory %0d in its first ready cycle: ce %b we %b addr %h, %s %b %b %h",
                   m,
                   o_mem_ce[m],
                   o_mem_we[m],
                   o_mem_addr[m],
                   "system request",
                   i_sys_ce[m],
                   i_sys_we[m],
                   i_sys_addr[m]
                   ));
        end
      end
    end
  end
end

function automatic logic [31:0] gate_build_value(); /*verilator no_inline_task*/
  return reg_put("BUILD.ist_en", 32'(IST_EN)) | reg_put("BUILD.bira_en", 32'(BIRA_EN)) |
      reg_put("BUILD.compare_en", 32'(COMPARE_EN)) | reg_put("BUILD.lbist_en", 32'(LBIST_EN)) |
      reg_put("BUILD.auth_en", 32'(AUTH_EN)) | reg_put("BUILD.fbm_en", 32'(FBM_EN)) |
      reg_put("BUILD.sched_en", 32'(SCHED_EN)) | reg_put("BUILD.segments", 32'(BUS_SEGMENTS == 2)) |
      reg_put("BUILD.latency", 32'(spec_latency(0)));
endfunction

task automatic test_gate_reset_traffic(); /*verilator no_inline_task*/
  int nodes[$] = '{1, 4, 6};
  logic [BUS_WIDTH-1:0] played[$];
  logic [BUS_WIDTH-1:0] idle[$];
  logic [4095:0] dout;
  logic [31:0] word;
  logic slverr;
  longint release_cycle;
  int pattern_words;
  int waited;
  tck_half = 2;

  // a fuse image that every reset of the test loads
  repair_init();
  gate_fuse_image();
  model_to_otp();
  sys_reset(5);
  repair_load();

  // nodes, then a March of one group per memory on controller 0
  net_random_cores(20);
  net_random_layout(nodes, 8, 0);
  net_print_layout();
  node_apply();
  for (int m = 0; m < SLOTS_PER_CONTROLLER; m++) begin
    plan_enable[m] = 1'b1;
    plan_group[m]  = m;
  end
  mem_configure(0);
  mem_start(0);

  // the sequencer plays a pattern set and idle words on lane 0
  ist_prepare(16, 80);
  u_axi_mem.ready_in_reset = 1'b1;
  stream_reset_words();
  put_pattern_set(8, 50, 1'b1);
  stream_spread(0);
  stream_fill_expected();
  foreach (bus_stream[i]) played.push_back(bus_stream[i].data);
  pattern_words = played.size();
  idle_words(2000, idle);
  foreach (idle[i]) played.push_back(idle[i]);
  void'(ist_put_play(played));
  void'(ist_put_end());
  ist_load(32'h0003_0000, 32'h0004_0000);
  tap_ir(IR_IDCODE);
  bus_returned.delete();
  ist_start();

  // an IDCODE scan left in Shift-DR while the pattern set returns
  tap_dr_begin(20, setup_random_bits(), dout);
  if (dout[19:0] !== IDCODE_VALUE[19:0]) begin
    tb_error($sformatf("IDCODE bits 19:0 read %h, expected %h", dout[19:0], IDCODE_VALUE[19:0]));
  end
  waited = 0;
  while (bus_returned.size() < pattern_words / 2 && waited < GATE_TRAFFIC_LIMIT) begin
    @(negedge clk);
    waited++;
  end
  if (bus_returned.size() < pattern_words / 2) begin
    tb_error($sformatf("%0d of %0d pattern words returned", bus_returned.size(), pattern_words));
  end
  reg_expect("IST_STATUS", reg_put("IST_STATUS.busy", 1), 0, reg_put("IST_STATUS.busy", 1));
  reg_expect("BIST_STATUS", reg_put("BIST_STATUS.busy", 1), 0, reg_put("BIST_STATUS.busy", 1));
  $display("reset after %0d returned words, o_tdo_en %b", bus_returned.size(), o_tdo_en);

  // i_rst_n, with system reads on every memory from its first sampled cycle
  gate_watch_cycle = 0;
  gate_reset_cycles = 0;
  gate_watch_on = 1'b1;
  reset_step = "i_rst_n in mid-traffic";
  reset_low_cycles = 0;
  reset_any_cycles = 0;
  reset_after_cycles = 0;
  reset_ist_started = 1'b0;
  reset_irq_enabled = 1'b0;
  reset_watch_on = 1'b1;
  i_tms = 1'b0;
  fork
    sys_reset(GATE_RESET_HOLD);
    begin
      wait (reset_before === 1'b1);
      @(negedge clk);
      gate_ready_seen = '0;
      gate_ready_watch = 1'b1;
      repair_sys_watch = 1'b1;
    end
  join
  release_cycle = bus_cycle;
  node_check = 1'b1;
  bus_check = 1'b1;

  // an APB read and a TCK edge in the first cycle after the reset, both taken
  fork
    begin
      apb_transfer(1'b0, reg_addr("BUILD"), '0, release_cycle + 2, word, slverr);
      if (apb_done_cycle != release_cycle + 2) begin
        tb_error($sformatf("APB read with its access in cycle %0d completed in cycle %0d",
                           release_cycle + 2, apb_done_cycle));
      end
      if (slverr !== 1'b0 || word !== gate_build_value()) begin
        tb_error($sformatf("BUILD %h pslverr %b after the reset, expected %h", word, slverr,
                           gate_build_value()));
      end
    end
    begin
      @(negedge clk);
      tap_rise_next();
      setup_check_idcode("IDCODE from the first cycle after the reset");
    end
  join

  // the table's values up to cycle RESET_WINDOW after the reset
  while (reset_window_open) @(negedge clk);
  reset_watch_on = 1'b0;
  if (reset_any_cycles != 1 || reset_low_cycles != GATE_RESET_HOLD - 1 ||
      reset_after_cycles != RESET_WINDOW + 1) begin
    tb_error($sformatf("%0d, %0d and %0d cycles checked against the reset table, %s %0d and %0d",
                       reset_any_cycles, reset_low_cycles, reset_after_cycles, "expected 1,",
                       GATE_RESET_HOLD - 1, RESET_WINDOW + 1));
  end

  // the load ends with the C decoder's content
  mem_wait_ready();
  repair_sys_stop();
  gate_ready_watch = 1'b0;
  gate_watch_on = 1'b0;
  if (gate_ready_seen !== '1) tb_error($sformatf("first ready cycle seen for %b", gate_ready_seen));
  if (gate_reset_cycles < GATE_RESET_HOLD - 1) begin
    tb_error($sformatf("reset values checked in %0d cycles, the reset lasted %0d",
                       gate_reset_cycles, GATE_RESET_HOLD));
  end
  $display("checked %0d output bits over %0d cycles, %0d of them in reset", gate_checked_bits,
           gate_watch_cycle, gate_reset_cycles);
  repair_load();
  repair_check_chain();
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

// DISPATCH
task automatic run_gate_test(input string name, output bit found); /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "gate_reset_x": test_gate_reset_x();
    "gate_gated_shift": test_gate_gated_shift();
    "gate_reset_traffic": test_gate_reset_traffic();
    default: found = 1'b0;
  endcase
endtask
