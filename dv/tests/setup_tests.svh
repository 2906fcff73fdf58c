// TAP and setup-network tests.

typedef struct {
  string name;
  int lsb;
  int width;
} setup_field_t;

// FIELDS
function automatic void setup_fields(input int slot, output setup_field_t fields[$]); /*verilator no_inline_task*/
  seg_kind_t kind;
  fields.delete();
  kind = seg_kind(slot);
  case (kind)
    SEG_GLOBAL: begin
      fields.push_back('{"words", 0, 4});
      fields.push_back('{"mask_words", 4, 4});
      fields.push_back('{"slices", 8, 16});
      fields.push_back('{"latency", 24, 8});
      fields.push_back('{"ist_en", 32, 1});
      fields.push_back('{"bira_en", 33, 1});
      fields.push_back('{"compare_en", 34, 1});
    end
    SEG_NODE_CONFIG: begin
      fields.push_back('{"enable", 0, 1});
      fields.push_back('{"compare", 1, 1});
      fields.push_back('{"channels", 2, 4});
      fields.push_back('{"offset", 6, 8});
      fields.push_back('{"mask_offset", 14, 8});
      fields.push_back('{"shift_length", 22, 16});
      fields.push_back('{"window", 38, 8});
    end
    SEG_CTRL_CONFIG: begin
      for (int e = 0; e < 16; e++) fields.push_back('{$sformatf("element[%0d]", e), 16 * e, 16});
      fields.push_back('{"last", 256, 4});
      fields.push_back('{"background", 260, 2});
      fields.push_back('{"fast_row", 262, 1});
      fields.push_back('{"xor_mask", 263, 14});
    end
    SEG_FIFO_CONFIG: begin
      fields.push_back('{"log_only", 0, 1});
      fields.push_back('{"select", 1, 3});
    end
    SEG_COLLAR_CONFIG: begin
      fields.push_back('{"enable", 0, 1});
      fields.push_back('{"group", 1, 3});
      fields.push_back('{"latency2", 4, 1});
    end
    SEG_LOADER_CONFIG: fields.push_back('{"program_enable", 0, 1});
    SEG_FBM_CONFIG: begin
      fields.push_back('{"diagnose", 0, 3});
      fields.push_back('{"target", 3, 1});
      fields.push_back('{"limit", 4, 16});
    end
    SEG_SCHED_CONFIG: begin
      for (int m = 0; m < NUM_MEMS; m++) fields.push_back('{$sformatf("collar_weight[%0d]", m), 4 * m, 4});
      for (int n = 0; n < NUM_NODES; n++) begin
        fields.push_back('{$sformatf("core_weight[%0d]", n), 96 + 4 * n, 4});
      end
      fields.push_back('{"budget", 128, 9});
      fields.push_back('{"enable", 137, 1});
    end
    SEG_BUS_CONFIG: begin
      fields.push_back('{"parallel", 0, 1});
      fields.push_back('{"words", 1, 4});
      fields.push_back('{"mask_words", 5, 4});
      fields.push_back('{"slices", 9, 16});
      fields.push_back('{"latency", 25, 8});
    end
    SEG_SCHED_STATUS: begin
      fields.push_back('{"cancel", 0, 1});
      fields.push_back('{"total", 1, 9});
      fields.push_back('{"waiting", 10, 4});
      fields.push_back('{"running", 14, 4});
      fields.push_back('{"refused", 18, 4});
    end
    SEG_LOADER_STATUS: begin
      fields.push_back('{"apply", 0, 1});
      fields.push_back('{"program", 1, 1});
      fields.push_back('{"load_busy", 2, 1});
      fields.push_back('{"load_done", 3, 1});
      fields.push_back('{"load_error", 4, 1});
      fields.push_back('{"apply_busy", 5, 1});
      fields.push_back('{"program_busy", 6, 1});
      fields.push_back('{"program_done", 7, 1});
      fields.push_back('{"program_error", 8, 3});
      fields.push_back('{"fuse_used", 11, 11});
      fields.push_back('{"unfused", 22, 24});
    end
    default: begin
      for (int m = 0; m < NUM_MEMS; m++) begin
        fields.push_back('{$sformatf("memory %0d shadow", m), spec_shadow_offset(m),
                         spec_shadow_bits(m)});
      end
    end
  endcase
endfunction

function automatic logic [63:0] setup_slice(logic [1023:0] value, int lsb, int width); /*verilator no_inline_task*/
  logic [63:0] slice = '0;
  for (int b = 0; b < width; b++) slice[b] = value[lsb+b];
  return slice;
endfunction

// Field list of every slot, built once
setup_field_t setup_field_table[NUM_SLOTS][$];

initial begin : setup_field_lists
  for (int s = 0; s < NUM_SLOTS; s++) setup_fields(s, setup_field_table[s]);
end

// Compares field by field and names each field that differs.
function automatic void setup_check_fields(int slot, logic [1023:0] got, logic [1023:0] expected,
                                           string step); /*verilator no_inline_task*/
  setup_field_t fields[$];
  string name;
  logic [63:0] got_field;
  logic [63:0] expected_field;
  fields = setup_field_table[slot];
  foreach (fields[i]) begin
    got_field = setup_slice(got, fields[i].lsb, fields[i].width);
    expected_field = setup_slice(expected, fields[i].lsb, fields[i].width);
    if (got_field !== expected_field) begin
      name = seg_name(slot);
      tb_error($sformatf(
               "%s: %s field %s reads 'h%0h, expected 'h%0h",
               step,
               name,
               fields[i].name,
               got_field,
               expected_field
               ));
    end
  end
endfunction

// HELPERS
function automatic void setup_step(string text); /*verilator no_inline_task*/
  $display("[%0t] %s", $time, text);
endfunction

function automatic logic [1023:0] setup_random_value(int slot); /*verilator no_inline_task*/
  logic [1023:0] value;
  for (int i = 0; i < 32; i++) value[32*i+:32] = $urandom();
  return value & seg_mask(slot);
endfunction

function automatic logic [4095:0] setup_random_bits(); /*verilator no_inline_task*/
  logic [4095:0] value;
  for (int i = 0; i < 128; i++) value[32*i+:32] = $urandom();
  return value;
endfunction

// Every memory is released once the power-on load has ended.
task automatic setup_wait_load_done(); /*verilator no_inline_task*/
  int cycles = 0;
  while (o_mem_ready !== '1 && cycles < 5000) begin
    @(posedge clk);
    cycles++;
  end
  if (o_mem_ready !== '1) begin
    tb_error($sformatf(
             "o_mem_ready is %b 5000 cycles after reset, the load did not end", o_mem_ready));
  end
endtask

function automatic void setup_expect_ready(logic [NUM_MEMS-1:0] expected, string step); /*verilator no_inline_task*/
  if (o_mem_ready !== expected) begin
    tb_error($sformatf("%s: o_mem_ready is %b, expected %b", step, o_mem_ready, expected));
  end
endfunction

function automatic void setup_expect_length(int expected, string step); /*verilator no_inline_task*/
  if (net_path_length() != expected) begin
    tb_error($sformatf(
             "%s: the test expects a %0d-bit path where the model has %0d",
             step,
             expected,
             net_path_length()
             ));
  end
endfunction

// IDCODE read with the bits shifted in behind it
task automatic setup_check_idcode(string step); /*verilator no_inline_task*/
  logic [63:0] din;
  logic [63:0] dout;
  din = {$urandom(), $urandom()};
  tap_dr_short(64, din, dout);
  if (dout[31:0] !== IDCODE_VALUE) begin
    tb_error($sformatf("%s: IDCODE read %h, expected %h", step, dout[31:0], IDCODE_VALUE));
  end
  if (dout[63:32] !== din[31:0]) begin
    tb_error($sformatf(
             "%s: IDCODE register is not 32 bits, bits 63:32 out %h, shifted in %h",
             step,
             dout[63:32],
             din[31:0]
             ));
  end
endtask

task automatic setup_check_bypass(string step); /*verilator no_inline_task*/
  logic [63:0] din;
  logic [63:0] dout;
  din = {$urandom(), $urandom()};
  tap_dr_short(33, din, dout);
  if (dout[0] !== 1'b0) tb_error($sformatf("%s: BYPASS captured %b, expected 0", step, dout[0]));
  if (dout[32:1] !== din[31:0]) begin
    tb_error($sformatf("%s: BYPASS delay wrong, out %h, shifted in %h", step, dout[32:1], din[31:0]
             ));
  end
endtask

// Opens the slots, reads every open configuration segment and checks each
// field against the model.
task automatic setup_read_all(string step); /*verilator no_inline_task*/
  seg_array_t expected;
  seg_array_t rvalues;
  for (int s = 0; s < NUM_SLOTS; s++) expected[s] = seg_expected(s);
  net_rw_all(net_shift_back_values(), rvalues);
  for (int s = 0; s < NUM_SLOTS; s++) begin
    if (net_sib_open[s] && seg_is_config(s)) setup_check_fields(s, rvalues[s], expected[s], step);
  end
endtask

// IDCODE AND BYPASS
task automatic setup_idcode_bypass_test(); /*verilator no_inline_task*/
  int rates[2] = '{2, 4};
  logic [63:0] ir_out;
  logic [3:0] code;
  foreach (rates[r]) begin
    tck_half = rates[r];
    $display("TCK = clk/%0d", 2 * tck_half);
    tap_reset();
    setup_check_idcode("IDCODE after Test-Logic-Reset");

    // eight-bit IR scan, which loads BYPASS
    tap_ir_scan(8, {56'd0, IR_BYPASS, 4'b0110}, ir_out);
    if (ir_out[3:0] !== IR_CAPTURE_VALUE) begin
      tb_error($sformatf("IR captured %b, expected %b", ir_out[3:0], IR_CAPTURE_VALUE));
    end
    if (ir_out[7:4] !== 4'b0110) begin
      tb_error($sformatf("IR is not 4 bits, bits 7:4 out %b, expected 0110", ir_out[7:4]));
    end
    setup_check_bypass("BYPASS 1111");

    tap_ir(IR_IDCODE);
    setup_check_idcode("IDCODE instruction");

    for (int c = 0; c < 16; c++) begin
      code = 4'(c);
      if (code == IR_IDCODE || code == IR_SETUP || code == IR_PINBUS) continue;
      if (code == IR_AUTH && AUTH_EN) continue;
      tap_ir(code);
      setup_check_bypass($sformatf("unused code %b", code));
    end

    tap_reset();
    setup_check_idcode("IDCODE after a second Test-Logic-Reset");
  end
endtask

// CONFIGURATION READ-BACK
task automatic setup_readback_test(); /*verilator no_inline_task*/
  int slots[$];
  seg_array_t wvalues;
  seg_array_t rvalues;
  seg_array_t expected;
  tck_half = 2;
  tap_reset();

  for (int s = 0; s < NUM_SLOTS; s++) begin
    if (seg_is_config(s) && seg_built(s) && s != LOADER_CONFIG_SLOT && s != CHAIN_SLOT) begin
      slots.push_back(s);
    end
  end
  net_open(slots);
  setup_expect_length(NUM_SLOTS + 35 + 8 * 46 + 3 * (277 + 4 + 8 * 5) + (LBIST_EN ? 80 : 0) +
                      (FBM_EN ? 20 : 0) + (SCHED_EN ? 138 : 0) + (BUS_SEGMENTS == 2 ? 33 : 0),
                      "every configuration open");

  // three rounds: random, its complement and random again
  for (int round = 0; round < 3; round++) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      expected[s] = seg_expected(s);
      if (round == 1) wvalues[s] = ~net_config[s] & seg_mask(s);
      else wvalues[s] = setup_random_value(s);
    end
    net_rw_all(wvalues, rvalues);
    foreach (slots[i]) begin
      setup_check_fields(slots[i], rvalues[slots[i]], expected[slots[i]],
                         round == 0 ? "reset value" : $sformatf("write round %0d", round));
    end
    setup_read_all($sformatf("read-back after write round %0d", round + 1));
  end

  net_close();
  setup_expect_length(NUM_SLOTS, "all closed");
endtask

// LOADER SEGMENTS
task automatic setup_readback_loader_test(); /*verilator no_inline_task*/
  logic [1023:0] value;
  logic [1023:0] expected;
  tck_half = 2;
  setup_wait_load_done();
  tap_reset();
  net_open({LOADER_CONFIG_SLOT, LOADER_STATUS_SLOT});

  // blank fuse: the list ends at bit 0 without error
  seg_read(LOADER_STATUS_SLOT, value);
  expected = '0;
  expected[3] = 1'b1;
  setup_check_fields(LOADER_STATUS_SLOT, value, expected, "after the load of a blank fuse");

  seg_read(LOADER_CONFIG_SLOT, value);
  setup_check_fields(LOADER_CONFIG_SLOT, value, '0, "reset value");
  seg_write(LOADER_CONFIG_SLOT, 1);
  seg_read(LOADER_CONFIG_SLOT, value);
  setup_check_fields(LOADER_CONFIG_SLOT, value, 1, "after writing 1");
  seg_write(LOADER_CONFIG_SLOT, 0);
  seg_read(LOADER_CONFIG_SLOT, value);
  setup_check_fields(LOADER_CONFIG_SLOT, value, 0, "after writing 0");

  net_close();
endtask

// TDO TIMING
bit setup_tdo_monitor = 1'b0;
int setup_tdo_changes = 0;

always @(o_tdo or o_tdo_en) begin
  if (setup_tdo_monitor) begin
    setup_tdo_changes++;
    if (i_tck !== 1'b0) begin
      tb_error($sformatf("o_tdo %b o_tdo_en %b changed while TCK is %b", o_tdo, o_tdo_en, i_tck));
    end
  end
end

task automatic setup_tdo_timing_test(); /*verilator no_inline_task*/
  int rates[2] = '{8, 2};
  logic [1023:0] value;
  setup_tdo_monitor = 1'b1;
  tap_sample_early  = 1'b1;
  foreach (rates[r]) begin
    tck_half = rates[r];
    $display("TCK = clk/%0d", 2 * tck_half);
    tap_reset();
    setup_check_idcode("IDCODE");
    tap_ir(IR_BYPASS);
    setup_check_bypass("BYPASS");
    net_open({GLOBAL_SLOT, 1, 17});
    seg_write(1, setup_random_value(1));
    seg_write(17, setup_random_value(17));
    seg_read(1, value);
    seg_read(17, value);
    setup_read_all("read-back");
    net_close();
  end
  setup_tdo_monitor = 1'b0;
  tap_sample_early  = 1'b0;
  if (setup_tdo_changes < 100) begin
    tb_error($sformatf("the TDO monitor saw only %0d changes", setup_tdo_changes));
  end
endtask

// SIBS AND TAP OWNERSHIP
task automatic setup_sib_owner_test(); /*verilator no_inline_task*/
  int   open_length;
  logic pinbus;
  tck_half = 2;
  tap_reset();
  net_open({GLOBAL_SLOT, 1, 21});
  open_length = NUM_SLOTS + 35 + 46 + 5;
  setup_expect_length(open_length, "opened under SETUP");
  seg_write(1, setup_random_value(1));
  seg_write(21, setup_random_value(21));

  // pin-bus enable 0
  tap_ir(IR_PINBUS);
  pinbus_get(pinbus);
  tap_ir(IR_SETUP);
  setup_expect_length(open_length, "SETUP, PINBUS, SETUP with the pin-bus enable 0");
  setup_read_all("SETUP, PINBUS, SETUP with the pin-bus enable 0");

  tap_ir(IR_IDCODE);
  tap_ir(IR_SETUP);
  setup_expect_length(NUM_SLOTS, "SETUP, IDCODE, SETUP with the pin-bus enable 0");
  net_open({GLOBAL_SLOT, 1, 21});
  setup_read_all("reopened after IDCODE");

  // pin-bus enable 1
  pinbus_set(1'b1);
  tap_ir(IR_SETUP);
  setup_expect_length(open_length, "pin-bus enable set");
  setup_read_all("pin-bus enable set");
  tap_ir(IR_PINBUS);
  tap_ir(IR_SETUP);
  setup_expect_length(open_length, "SETUP, PINBUS, SETUP with the pin-bus enable 1");
  setup_read_all("SETUP, PINBUS, SETUP with the pin-bus enable 1");
  tap_ir(IR_IDCODE);
  tap_ir(IR_SETUP);
  setup_expect_length(open_length, "SETUP, IDCODE, SETUP with the pin-bus enable 1");
  setup_read_all("SETUP, IDCODE, SETUP with the pin-bus enable 1");
  tap_ir(IR_BYPASS);
  tap_ir(IR_SETUP);
  setup_expect_length(open_length, "SETUP, BYPASS, SETUP with the pin-bus enable 1");
  setup_read_all("SETUP, BYPASS, SETUP with the pin-bus enable 1");

  // clearing the enable keeps ownership while the instruction is PINBUS
  pinbus_set(1'b0);
  tap_ir(IR_SETUP);
  setup_expect_length(open_length, "pin-bus enable cleared under PINBUS");
  setup_read_all("pin-bus enable cleared under PINBUS");
  tap_ir(IR_BYPASS);
  tap_ir(IR_SETUP);
  setup_expect_length(NUM_SLOTS, "SETUP, BYPASS, SETUP with the pin-bus enable 0");
  net_open({1});
  setup_read_all("node 0 configuration after the ownership changes");
  net_close();
endtask

// TAP RESET
task automatic setup_trst_test(); /*verilator no_inline_task*/
  int reads;
  logic [4095:0] din;
  logic [4095:0] dout;
  logic [1023:0] value;
  logic pinbus;
  int shifts;
  tck_half = 2;
  setup_wait_load_done();
  tap_reset();

  // TRST in mid-scan with the pin-bus enable set
  pinbus_set(1'b1);
  net_open({1, CHAIN_SLOT});
  setup_expect_ready('0, "chain SIB open");
  seg_write(1, setup_random_value(1));
  seg_write(CHAIN_SLOT, setup_random_value(CHAIN_SLOT));
  shifts = $urandom_range(20, 60);
  $display("TRST after %0d shifts", shifts);
  din = setup_random_bits();
  reads = u_otp.read_count;
  net_scan_abort(shifts, din, dout);
  tap_trst(3);

  // IDCODE access from the first cycle after the synchronized release, while
  // the restarted load holds every memory
  fork
    repair_expect_reload(reads, "load restarted by TRST");
    begin
      tap_rise_next();
      setup_check_idcode("IDCODE right after TRST");
    end
  join
  pinbus_get(pinbus);
  if (pinbus !== 1'b0) tb_error("pin-bus enable still set after TRST");

  // partly shifted configuration, and the chain back at the fuse content
  tap_ir(IR_SETUP);
  setup_expect_length(NUM_SLOTS, "SETUP after TRST");
  net_open({1, CHAIN_SLOT});
  seg_read(1, value);
  setup_check_fields(1, value, seg_expected(1), "node 0 configuration after TRST in mid-scan");
  seg_read(CHAIN_SLOT, value);
  setup_check_fields(CHAIN_SLOT, value, seg_expected(CHAIN_SLOT),
                     "repair chain after TRST in mid-scan");
  chain_check_ports(net_config[CHAIN_SLOT]);
  net_close();
  wait_cycles(2);
  setup_expect_ready('1, "chain SIB closed");

  // Test-Logic-Reset by TMS
  pinbus_set(1'b1);
  net_open({CHAIN_SLOT});
  setup_expect_ready('0, "chain SIB open");
  seg_write(CHAIN_SLOT, setup_random_value(CHAIN_SLOT));
  reads = u_otp.read_count;
  tap_reset();
  repair_expect_reload(reads, "load restarted by Test-Logic-Reset");
  pinbus_get(pinbus);
  if (pinbus !== 1'b0) tb_error("pin-bus enable still set after Test-Logic-Reset");
  tap_ir(IR_SETUP);
  net_close();
  setup_expect_length(NUM_SLOTS, "SETUP after Test-Logic-Reset");
endtask

// SYSTEM RESET
task automatic setup_reset_test(); /*verilator no_inline_task*/
  int slots[$] = '{GLOBAL_SLOT, 1, 3, 17, 19, 21};
  logic [4095:0] din;
  logic [4095:0] dout;
  logic [1023:0] value;
  logic pinbus;
  tck_half = 2;
  setup_wait_load_done();
  tap_reset();

  pinbus_set(1'b1);
  net_open({slots, CHAIN_SLOT});
  foreach (slots[i]) seg_write(slots[i], setup_random_value(slots[i]));
  seg_write(CHAIN_SLOT, setup_random_value(CHAIN_SLOT));
  din = setup_random_bits();
  setup_step("scan stopped in Shift-DR");
  net_scan_abort($urandom_range(10, 200), din, dout);

  // reset in mid-scan, then an access in the first cycle after it
  i_tms = 1'b0;
  setup_step("reset");
  sys_reset(10);
  // The DUT first samples i_rst_n high one edge after the release, so TCK
  // rises in the cycle after that edge.
  @(negedge clk);
  tap_rise_next();
  setup_step("IDCODE access");
  setup_check_idcode("IDCODE right after reset");
  pinbus_get(pinbus);
  if (pinbus !== 1'b0) tb_error("pin-bus enable still set after reset");

  tap_ir(IR_SETUP);
  setup_step("configuration after reset");
  setup_expect_length(NUM_SLOTS, "SETUP after reset");
  net_open(slots);
  setup_read_all("reset value after a reset in mid-scan");

  setup_wait_load_done();
  chain_check_ports('0);
  net_open({CHAIN_SLOT});
  seg_read(CHAIN_SLOT, value);
  setup_check_fields(CHAIN_SLOT, value, '0, "repair chain after reset and a blank load");
  net_close();
endtask

// REPAIR CHAIN
bit setup_ready_watch = 1'b0;

always @(posedge clk) begin
  if (setup_ready_watch && o_mem_ready !== '0) begin
    tb_error($sformatf("o_mem_ready is %b while the chain SIB is open", o_mem_ready));
  end
end

task automatic setup_chain_test(); /*verilator no_inline_task*/
  logic [1023:0] value;
  logic [1023:0] previous;
  logic [1023:0] expected;
  tck_half = 2;
  setup_wait_load_done();
  chain_check_ports('0);
  tap_reset();

  net_open({CHAIN_SLOT});
  setup_expect_length(NUM_SLOTS + seg_width(CHAIN_SLOT), "chain SIB open");
  setup_ready_watch = 1'b1;
  for (int round = 0; round < 3; round++) begin
    value = setup_random_value(CHAIN_SLOT);
    expected = seg_expected(CHAIN_SLOT);
    seg_rw(CHAIN_SLOT, value, previous);
    setup_check_fields(CHAIN_SLOT, previous, expected, $sformatf("chain before write %0d", round));
    chain_check_ports(value);
    seg_read(CHAIN_SLOT, previous);
    setup_check_fields(CHAIN_SLOT, previous, value, $sformatf("chain read-back %0d", round));
  end

  // closing the SIB releases the memories and keeps the repairs
  setup_ready_watch = 1'b0;
  net_close();
  wait_cycles(2);
  setup_expect_ready('1, "chain SIB closed");
  chain_check_ports(value);
endtask

// TAP PAUSE AND EMPTY SCANS
// Pause-IR and Pause-DR in mid-scan, Exit2 back to Shift and on to Update,
// and a SETUP scan without a shift, which updates each SIB with its own
// captured state and each command bit with the 0 it captured.
task automatic setup_ir_pause_check(int pause_at, logic [3:0] code); /*verilator no_inline_task*/
  logic [63:0] din;
  logic [63:0] dout;
  din = {$urandom(), $urandom()};
  din[7:4] = code;
  tap_pause_at = pause_at;
  tap_ir_scan(8, din, dout);
  if (dout[3:0] !== IR_CAPTURE_VALUE || dout[7:4] !== din[3:0]) begin
    tb_error($sformatf(
             "IR scan paused after %0d shifts: out %b, expected %b then %b",
             pause_at,
             dout[7:0],
             IR_CAPTURE_VALUE,
             din[3:0]
             ));
  end
endtask

// Paused and unpaused reads of the open path must agree, and both must
// match the model.
task automatic setup_paused_read(int pause_at, string step); /*verilator no_inline_task*/
  seg_array_t paused;
  seg_array_t plain;
  tap_pause_at = pause_at;
  net_rw_all(net_shift_back_values(), paused);
  net_rw_all(net_shift_back_values(), plain);
  for (int s = 0; s < NUM_SLOTS; s++) begin
    if (net_sib_open[s] && paused[s] !== plain[s]) begin
      tb_error($sformatf(
               "%s: %s read %h paused after %0d shifts, %h without a pause",
               step,
               seg_name(
                   s
               ),
               paused[s],
               pause_at,
               plain[s]
               ));
    end
  end
endtask

task automatic setup_tap_pause_test(); /*verilator no_inline_task*/
  int slots[$] = '{GLOBAL_SLOT, 1, 7, 19, LOADER_STATUS_SLOT};
  seg_array_t wvalues;
  seg_array_t rvalues;
  logic [4095:0] dout;
  logic [1023:0] status_before;
  logic [1023:0] status_after;
  logic [31:0] word;
  int length;
  tck_half = 2;
  setup_wait_load_done();
  tap_reset();

  // instruction scans
  setup_step("Pause-IR");
  setup_ir_pause_check(5, IR_IDCODE);
  setup_check_idcode("IR scan paused after five shifts");
  setup_ir_pause_check(0, IR_BYPASS);
  setup_check_bypass("IR scan paused before the first shift");
  setup_ir_pause_check(8, IR_IDCODE);
  setup_check_idcode("IR scan paused after the last shift, Exit2-IR to Update-IR");
  tap_pause_at = IR_BITS;
  tap_ir(IR_BYPASS);
  setup_check_bypass("four-bit IR scan through Exit2-IR to Update-IR");
  tap_pause_at = 1;
  tap_ir(IR_IDCODE);
  tap_pause_at = 17;
  setup_check_idcode("IDCODE paused after 17 shifts");

  // data scans of the setup network
  setup_step("Pause-DR under SETUP");
  tap_ir(IR_SETUP);
  tap_pause_at = 40;
  net_open(slots);
  length = net_path_length() + NET_MARKER_BITS;
  for (int round = 0; round < 3; round++) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      wvalues[s] = seg_is_config(s) ? setup_random_value(s) : '0;
    end
    tap_pause_at = $urandom_range(length - 1, 1);
    $display("write paused after %0d of %0d shifts", tap_pause_at, length);
    net_rw_all(wvalues, rvalues);
    setup_paused_read($urandom_range(length - 1, 1), $sformatf("round %0d", round));
  end
  setup_paused_read(0, "paused before the first shift");
  setup_paused_read(length, "paused after the last shift, Exit2-DR to Update-DR");
  setup_read_all("read-back after the paused scans");

  // A refused Program leaves 1 in the command bit's shift flop. The empty
  // scan must capture 0 over it and request nothing.
  setup_step("SETUP scan without a shift");
  seg_write(LOADER_STATUS_SLOT, 2);
  wait_cycles(20);
  seg_read(LOADER_STATUS_SLOT, status_before);
  if (status_before[7] !== 1'b1 || status_before[10:8] !== 3'd4) begin
    tb_error(
        $sformatf(
        "Program without program_enable: loader status %h, expected done, error 4", status_before));
  end
  reg_write("IRQ_STATUS", reg_put("IRQ_STATUS.fuse_done", 1));
  reg_expect("IRQ_STATUS", 0, 0, reg_put("IRQ_STATUS.fuse_done", 1));
  tap_dr(0, '0, dout);
  wait_cycles(20);
  reg_expect("IRQ_STATUS", 0, 0, reg_put("IRQ_STATUS.fuse_done", 1));
  setup_read_all("after the scan without a shift");
  seg_read(LOADER_STATUS_SLOT, status_after);
  if (status_after !== status_before) begin
    tb_error(
        $sformatf(
        "loader status %h after the scan without a shift, %h before", status_after, status_before));
  end

  // an empty scan through Pause-DR, and one with every SIB closed
  tap_pause_at = 0;
  tap_dr(0, '0, dout);
  setup_read_all("after the empty scan through Pause-DR");
  net_close();
  tap_dr(0, '0, dout);
  setup_expect_length(NUM_SLOTS, "all closed");
  net_close();
  tap_ir(IR_BYPASS);
endtask

// BUILD OPTIONS
task automatic setup_build_test(bit ist, bit bira, bit compare); /*verilator no_inline_task*/
  logic [1023:0] value;
  tck_half = 2;
  if (IST_EN != ist || BIRA_EN != bira || COMPARE_EN != compare || PIPE_STAGES != 0) begin
    tb_error($sformatf(
             "the testbench was built with IST_EN %0d BIRA_EN %0d COMPARE_EN %0d PIPE_STAGES %0d",
             IST_EN,
             BIRA_EN,
             COMPARE_EN,
             PIPE_STAGES
             ));
  end
  tap_reset();
  net_open({GLOBAL_SLOT, 1, 19});

  seg_read(GLOBAL_SLOT, value);
  if (value[31:24] !== 8'd10) tb_error($sformatf("latency reads %0d, expected 10", value[31:24]));
  if (value[34:32] !== {compare, bira, ist}) begin
    tb_error($sformatf("build options read %b, expected %b", value[34:32], {compare, bira, ist}));
  end

  seg_write(1, 2);
  seg_read(1, value);
  if (value[1] !== compare)
    tb_error($sformatf("node 0 compare reads %b after writing 1", value[1]));
  seg_write(1, 0);

  seg_write(19, 0);
  seg_read(19, value);
  if (value[0] !== log_only_fixed()) begin
    tb_error($sformatf("fault FIFO 0 log_only reads %b after writing 0", value[0]));
  end
  net_close();
endtask

// DISPATCH
task automatic run_setup_test(input string name, output bit found); /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "setup_idcode_bypass": setup_idcode_bypass_test();
    "setup_readback": setup_readback_test();
    "setup_readback_loader": setup_readback_loader_test();
    "setup_tdo_timing": setup_tdo_timing_test();
    "setup_sib_owner": setup_sib_owner_test();
    "setup_trst": setup_trst_test();
    "setup_reset": setup_reset_test();
    "setup_chain": setup_chain_test();
    "setup_tap_pause": setup_tap_pause_test();
    "setup_build_ist0": setup_build_test(1'b0, 1'b1, 1'b1);
    "setup_build_bira0": setup_build_test(1'b1, 1'b0, 1'b1);
    "setup_build_cmp0": setup_build_test(1'b1, 1'b1, 1'b0);
    default: found = 1'b0;
  endcase
endtask
