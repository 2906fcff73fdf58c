// Test-access lock tests.

localparam logic [63:0] AUTH_ID_A = 64'h0D15_EA5E_2026_0001;
localparam logic [63:0] AUTH_ID_B = 64'h0D15_EA5E_2026_00B7;

// PRESENT VECTORS
task automatic test_auth_present_vectors(); /*verilator no_inline_task*/
  int failures;
  failures = auth_present_selftest();
  if (failures != 0) tb_error($sformatf("%0d PRESENT vectors failed in the C model", failures));
endtask

// A BYPASS register: one bit that captures 0
task automatic auth_expect_bypass(input logic [3:0] code, input string step); /*verilator no_inline_task*/
  logic [63:0] din;
  logic [63:0] dout;
  tap_ir(code);
  din = {$urandom(), $urandom()};
  tap_dr_short(16, din, dout);
  if (dout[0] !== 1'b0 || dout[15:1] !== din[14:0]) begin
    tb_error($sformatf("%s: IR %b shifted out %h for %h, expected BYPASS", step, code,
                       dout[15:0], din[15:0]));
  end
endtask

// A short sequence that must end without error: open node 0's configuration,
// write it, wait, read it back.
int auth_ist_end;

task automatic auth_ist_launch(input int wait_cycles_in_run); /*verilator no_inline_task*/
  seg_array_t values;
  int none[$];
  ist_prepare();
  values = net_shift_back_values();
  values[1] = 1024'($urandom()) & seg_mask(1) & ~1024'(1);
  void'(ist_put_open('{1}, 1'b0));
  void'(ist_put_access(values, 1'b0));
  void'(ist_put_wait(wait_cycles_in_run));
  void'(ist_put_open(none, 1'b0));
  auth_ist_end = ist_put_end();
  ist_load(32'h0001_0000, 32'h0002_0000);
  ist_start();
endtask

task automatic auth_ist_finish(input string step); /*verilator no_inline_task*/
  bit done;
  ist_wait(20000, done);
  if (done) ist_check_end(0, auth_ist_end, 0);
  else tb_error($sformatf("%s: the sequence did not end", step));
  ist_finish_checks();
endtask

// LOCKED AFTER RESET
task automatic test_auth_locked(); /*verilator no_inline_task*/
  auth_dr_t value;
  logic [31:0] word;
  logic captured;
  auth_power_up(1'b1, AUTH_ID_A);
  auth_status_expect(AUTH_LOCKED, 0, 0, "after reset");
  auth_check(AUTH_LOCKED, 0, 0, "after reset");
  apb_read(BUILD_ADDR, word, captured);
  if (word[BUILD_AUTH_EN_BIT] !== 1'b1) tb_error($sformatf("BUILD %h without auth_en", word));

  // SETUP and PINBUS are BYPASS, and IDCODE still works
  auth_expect_bypass(IR_SETUP, "locked");
  auth_expect_bypass(IR_PINBUS, "locked");
  tap_ir(IR_IDCODE);
  setup_check_idcode("IDCODE while locked");

  // a 1 written under PINBUS sets nothing, so the pins stay ignored
  tap_ir(IR_PINBUS);
  begin
    logic [63:0] dout;
    tap_dr_short(1, 64'(1), dout);
  end
  tap_pinbus_model = 1'b0;
  auth_pins_start(60);
  auth_pins_check(-1, bus_start, "pins while locked");

  // a running sequence carries on through SETUP and PINBUS scans
  auth_ist_launch(1500);
  wait_cycles(100);
  auth_expect_bypass(IR_SETUP, "locked, sequence running");
  tap_ir(IR_PINBUS);
  begin
    logic [63:0] dout;
    tap_dr_short(1, 64'(1), dout);
  end
  auth_expect_bypass(IR_SETUP, "locked, after PINBUS 1");
  auth_ist_finish("locked");
  auth_check(AUTH_LOCKED, 0, 0, "after the sequence");
endtask

// UNLOCK AT TCK = CLK / 4
// The identity is read while locked, the key derived in the model, and the
// status scanned right after the verify, with no settling cycles between.
task automatic test_auth_unlock(); /*verilator no_inline_task*/
  logic [1023:0] value;
  logic [1023:0] written;
  tck_half = 2;
  auth_nonce_delay = $urandom_range(0, 12);
  auth_power_up(1'b1, AUTH_ID_A);
  auth_unlock("unlock");
  auth_status_expect(AUTH_OPEN, 0, 0, "after the unlock");

  // a SETUP scan
  tap_ir(IR_SETUP);
  net_open({1});
  written = setup_random_value(1);
  seg_write(1, written);
  seg_read(1, value);
  setup_check_fields(1, value, seg_expected(1), "node 0 configuration after the unlock");
  net_close();
  setup_expect_length(NUM_SLOTS, "SETUP after the unlock");

  // the pin bus works too
  pinbus_set(1'b1);
  auth_pins_start(40);
  auth_pins_check(bus_start + 39, bus_start + 40, "pins after the unlock");
  pinbus_set(1'b0);
  auth_check(AUTH_OPEN, 0, 0, "open at the end");
endtask

// UNLISTED COMMANDS
// Codes 5 to 7 at Update-DR act as none. Each capture, the one after the last
// included, must show the lock as it was, and no nonce may be requested.
task automatic auth_unlisted_commands(input int state, input int failures, input int ready,
                                      input logic [63:0] field, input string step); /*verilator no_inline_task*/
  auth_dr_t value;
  longint rise;
  int takes;
  rise = auth_request_rise;
  takes = auth_takes;
  for (int code = AUTH_CMD_RELOCK + 1; code < 8; code++) begin
    auth_scan(3'(code), 64'($urandom()), value);
    auth_expect(value, state, failures, ready, field, 1'b1,
                $sformatf("%s, before command %0d", step, code));
  end
  auth_read(value);
  auth_expect(value, state, failures, ready, field, 1'b1, $sformatf("%s, after command 7", step));
  if (o_auth_nonce_req !== 1'b0 || auth_request_rise != rise || auth_takes != takes) begin
    tb_error($sformatf("%s: commands 5 to 7 requested or took a nonce", step));
  end
endtask

// CHALLENGE REPLACED
// A new-challenge command lands while the previous nonce is being encrypted
// (valid held back until the command's scan reaches Exit1-DR, then held high)
// or while its challenge is ready. The old challenge must be dropped and
// the next nonce become the challenge, which a verify then answers with the
// response to either the new or the old one.
task automatic auth_challenge_again(input bit when_ready, input bit answer_new,
                                    input int failures, input string step); /*verilator no_inline_task*/
  auth_dr_t value;
  logic [63:0] old_challenge;
  logic [63:0] new_challenge;
  longint old_take;
  longint update_pin;
  longint issued;
  int takes;
  nonce_mode_t mode;
  mode = auth_nonce_mode;
  if (when_ready) begin
    auth_challenge(old_challenge);
    old_take = auth_take_cycle;
    takes = auth_takes;
    auth_scan(AUTH_CMD_CHALLENGE, 64'($urandom()), value);
    auth_expect(value, AUTH_LOCKED, failures, 1, old_challenge, 1'b1, {step, ", old challenge"});
  end else begin
    auth_nonce_mode = NONCE_NEVER;
    auth_scan(AUTH_CMD_CHALLENGE, 64'($urandom()), value);
    takes = auth_takes;
    fork
      auth_scan(AUTH_CMD_CHALLENGE, 64'($urandom()), value);
      begin
        auth_next_update_pin(update_pin);
        auth_nonce_mode = NONCE_ALWAYS;
        wait (auth_takes != takes);
        old_take = auth_take_cycle;
        old_challenge = auth_taken_nonce;
        takes = auth_takes;
      end
    join
  end

  // the next nonce
  issued = bus_cycle;
  while (auth_takes == takes && bus_cycle < issued + 4000) @(negedge clk);
  if (auth_takes != takes + 1) begin
    tb_error($sformatf("%s: %0d nonces taken after the second command, expected 1", step,
                       auth_takes - takes));
    auth_nonce_mode = mode;
    return;
  end
  new_challenge = auth_taken_nonce;
  $display("%s: nonces taken in cycles %0d and %0d", step, old_take, auth_take_cycle);
  if (auth_request_rise <= old_take) tb_error($sformatf("%s: no new nonce request", step));
  if (!when_ready && auth_take_cycle - old_take > AUTH_CIPHER_CYCLES) begin
    tb_error($sformatf("%s: nonces taken in cycles %0d and %0d, the command missed the cipher",
                       step, old_take, auth_take_cycle));
  end
  auth_expect_ready_edge(auth_take_cycle);
  auth_read(value);
  auth_expect(value, AUTH_LOCKED, failures, 1, new_challenge, 1'b1, {step, ", new challenge"});

  auth_verify(auth_response(auth_key, answer_new ? new_challenge : old_challenge), value);
  if (answer_new) begin
    auth_expect(value, AUTH_OPEN, 0, 0, new_challenge, 1'b1, {step, ", new response"});
  end else begin
    auth_expect(value, AUTH_LOCKED, failures + 1, 0, new_challenge, 1'b1, {step, ", old response"});
  end
  auth_nonce_mode = mode;
endtask

// FAILURES AND LOCK-OUT
task automatic test_auth_failures(); /*verilator no_inline_task*/
  auth_dr_t value;
  logic [63:0] challenge_a;
  logic [63:0] challenge_c;
  logic [63:0] challenge_d;
  logic [63:0] challenge_e;
  auth_power_up(1'b1, AUTH_ID_B);

  // a verify with no challenge at all
  auth_verify(auth_response(auth_key, 64'h0), value);
  auth_expect(value, AUTH_LOCKED, 1, 0, 64'h0, 1'b1, "verify without a challenge");

  // a wrong response, then the right one on the same challenge
  auth_challenge(challenge_a);
  auth_unlisted_commands(AUTH_LOCKED, 1, 1, challenge_a, "challenge selected");
  auth_scan(AUTH_CMD_IDENTITY, 64'($urandom()), value);
  auth_unlisted_commands(AUTH_LOCKED, 1, 1, auth_identity, "identity selected");
  auth_verify(auth_response(auth_key, challenge_a) ^ (64'd1 << $urandom_range(63)), value);
  auth_expect(value, AUTH_LOCKED, 2, 0, challenge_a, 1'b1, "wrong response");
  auth_status_expect(AUTH_LOCKED, 2, 0, "wrong response");
  auth_verify(auth_response(auth_key, challenge_a), value);
  auth_expect(value, AUTH_LOCKED_OUT, 3, 0, challenge_a, 1'b1, "second verify of one challenge");
  auth_status_expect(AUTH_LOCKED_OUT, 3, 0, "locked out");

  // locked out: a right response fails, and a relock changes nothing
  auth_challenge(challenge_c);
  auth_verify(auth_response(auth_key, challenge_c), value);
  auth_expect(value, AUTH_LOCKED_OUT, 3, 0, challenge_c, 1'b1, "right response, locked out");
  auth_scan(AUTH_CMD_RELOCK, 64'($urandom()), value);
  auth_apb_relock();
  auth_check(AUTH_LOCKED_OUT, 3, 0, "relock while locked out");
  auth_expect_bypass(IR_SETUP, "locked out");

  // i_rst_n restores the attempts; a replayed response then fails
  sys_reset(4);
  wait_cycles(2);
  setup_wait_load_done();
  auth_status_expect(AUTH_LOCKED, 0, 0, "after i_rst_n");
  auth_check(AUTH_LOCKED, 0, 0, "after i_rst_n");
  auth_challenge(challenge_d);
  if (challenge_d === challenge_c) tb_error("the nonce source repeated a nonce");
  auth_verify(auth_response(auth_key, challenge_c), value);
  auth_expect(value, AUTH_LOCKED, 1, 0, challenge_d, 1'b1, "replayed response");
  auth_challenge(challenge_e);
  auth_verify(auth_response(auth_key, challenge_e), value);
  auth_expect(value, AUTH_OPEN, 0, 0, challenge_e, 1'b1, "right response after a failure");
  auth_status_expect(AUTH_OPEN, 0, 0, "open");

  // a verify in the open state has no effect
  auth_verify(64'($urandom()), value);
  auth_expect(value, AUTH_OPEN, 0, 0, challenge_e, 1'b1, "verify while open");

  // a new challenge while one is ready
  auth_scan(AUTH_CMD_RELOCK, 64'($urandom()), value);
  auth_model_locked();
  auth_challenge_again(1'b1, 1'b0, 0, "challenge while ready, old response");
  auth_challenge_again(1'b1, 1'b1, 1, "challenge while ready, new response");
endtask

// NONCE SOURCE
// A slow source: the request stays up, ready stays 0, and the TAP, the
// sequencer and APB carry on. Then a source that holds valid high.
task automatic test_auth_nonce_slow(); /*verilator no_inline_task*/
  auth_dr_t value;
  logic [63:0] challenge;
  longint rise;
  logic [31:0] status;
  int takes;
  auth_nonce_mode = NONCE_DELAY;
  auth_nonce_delay = 3000;
  auth_power_up(1'b1, AUTH_ID_A);
  takes = auth_takes;
  auth_scan(AUTH_CMD_CHALLENGE, 64'($urandom()), value);
  rise = auth_request_rise;
  if (o_auth_nonce_req !== 1'b1) tb_error("no nonce request after the new-challenge command");
  auth_ist_launch(200);
  tap_ir(IR_IDCODE);
  setup_check_idcode("IDCODE while the nonce is pending");
  auth_ist_finish("nonce pending");
  auth_check(AUTH_LOCKED, 0, 0, "nonce pending");
  auth_status_expect(AUTH_LOCKED, 0, 0, "nonce pending");
  if (auth_takes != takes) tb_error("a nonce was taken before the source answered");
  if (o_auth_nonce_req !== 1'b1 || auth_request_rise != rise) begin
    tb_error("the nonce request did not stay high while the source was slow");
  end
  wait (auth_takes != takes);
  if (auth_take_cycle != rise + auth_nonce_delay) begin
    tb_error($sformatf("nonce taken in cycle %0d, valid came in cycle %0d", auth_take_cycle,
                       rise + auth_nonce_delay));
  end
  challenge = auth_taken_nonce;
  auth_expect_ready_edge(auth_take_cycle);
  auth_read(value);
  auth_expect(value, AUTH_LOCKED, 0, 1, challenge, 1'b1, "slow nonce");
  auth_verify(auth_response(auth_key, challenge), value);
  auth_expect(value, AUTH_OPEN, 0, 0, challenge, 1'b1, "verify of the slow nonce");

  // valid always high: the nonce of the request's first cycle is taken
  auth_nonce_mode = NONCE_ALWAYS;
  auth_scan(AUTH_CMD_RELOCK, 64'($urandom()), value);
  auth_model_locked();
  auth_challenge(challenge);
  if (auth_take_cycle != auth_request_rise) begin
    tb_error($sformatf("nonce taken in cycle %0d, the request rose in cycle %0d",
                       auth_take_cycle, auth_request_rise));
  end
  auth_verify(auth_response(auth_key, challenge), value);
  auth_expect(value, AUTH_OPEN, 0, 0, challenge, 1'b1, "verify with valid held high");
  auth_nonce_mode = NONCE_DELAY;

  // a new challenge while the nonce is being encrypted
  auth_scan(AUTH_CMD_RELOCK, 64'($urandom()), value);
  auth_model_locked();
  auth_challenge_again(1'b0, 1'b0, 0, "challenge while encrypting, old response");
  auth_challenge_again(1'b0, 1'b1, 1, "challenge while encrypting, new response");
endtask

// A source that never answers
task automatic test_auth_nonce_none(); /*verilator no_inline_task*/
  auth_dr_t value;
  logic [31:0] status;
  auth_nonce_mode = NONCE_NEVER;
  auth_power_up(1'b1, AUTH_ID_B);
  auth_scan(AUTH_CMD_CHALLENGE, 64'($urandom()), value);
  auth_ist_launch(300);
  auth_ist_finish("nonce never comes");
  repeat (4) begin
    tap_ir(IR_IDCODE);
    setup_check_idcode("IDCODE, no nonce");
    auth_status_expect(AUTH_LOCKED, 0, 0, "no nonce");
  end
  if (o_auth_nonce_req !== 1'b1) tb_error("the nonce request fell with no nonce taken");
  // a second request while one is pending keeps the request up
  auth_scan(AUTH_CMD_CHALLENGE, 64'($urandom()), value);
  auth_expect(value, AUTH_LOCKED, 0, 0, '0, 1'b0, "second request");
  if (o_auth_nonce_req !== 1'b1) tb_error("the nonce request fell after a second request");
  auth_verify(64'($urandom()), value);
  auth_expect(value, AUTH_LOCKED, 1, 0, '0, 1'b0, "verify with the nonce pending");
  auth_nonce_mode = NONCE_DELAY;
endtask

// RELOCK
// By AUTH with the pin-bus enable set (the instruction then AUTH), by APB
// while PINBUS or SETUP is current, and a lock-out. In each case the pins are
// streaming, the chain SIB is open, and afterwards the load runs again, the
// enable reads 0 and a sequence runs.
task automatic auth_relock_case(input int kind, input logic [3:0] instruction); /*verilator no_inline_task*/
  auth_dr_t value;
  longint update_pin;
  longint apb_cycle;
  logic captured;
  int reads;
  string step;
  step = $sformatf("relock %0d under IR %b", kind, instruction);
  auth_unlock(step);
  repair_expect_load();
  repair_sync();
  pinbus_set(1'b1);
  tap_ir(IR_SETUP);
  net_open({1, CHAIN_SLOT});
  seg_write(CHAIN_SLOT, setup_random_value(CHAIN_SLOT));
  if (instruction != IR_SETUP) tap_ir(instruction);
  reads = u_otp.read_count;
  auth_pins_start(400);
  wait_cycles(30);
  if (kind == 0) begin
    fork
      auth_scan(AUTH_CMD_RELOCK, 64'($urandom()), value);
      auth_next_update_pin(update_pin);
    join
    auth_model_locked();
    // the driver's Update-DR edge acts two to three cycles later
    auth_pins_check(update_pin, update_pin + 6, step);
  end else begin
    apb_cycle = bus_cycle + 4;
    auth_apb_relock(apb_cycle);
    auth_model_locked();
    auth_pins_check(apb_cycle, apb_cycle + 3, step);
  end
  repair_expect_reload(reads, step);
  auth_check(AUTH_LOCKED, 0, 0, step);
  auth_status_expect(AUTH_LOCKED, 0, 0, step);
  auth_expect_bypass(IR_PINBUS, step);
  auth_ist_launch(100);
  auth_ist_finish(step);

  // open again: the enable reads 0 and the chain holds the fuse content
  auth_unlock({step, ", unlock again"});
  pinbus_get(captured);
  tap_ir(IR_SETUP);
  net_open({CHAIN_SLOT});
  begin
    logic [1023:0] chain;
    seg_read(CHAIN_SLOT, chain);
  end
  net_close();
  auth_scan(AUTH_CMD_RELOCK, 64'($urandom()), value);
  auth_model_locked();
endtask

task automatic test_auth_relock(); /*verilator no_inline_task*/
  auth_dr_t value;
  logic [63:0] challenge;
  int reads;
  auth_power_up(1'b1, AUTH_ID_A);
  auth_relock_case(0, IR_AUTH);
  auth_relock_case(1, IR_PINBUS);
  auth_relock_case(1, IR_SETUP);
  auth_relock_case(1, IR_BYPASS);

  // lock-out from the locked state: the enable stays 0 and the pins ignored
  auth_pins_start(300);
  repeat (AUTH_MAX_FAILURES) auth_verify(64'($urandom()), value);
  auth_expect(value, AUTH_LOCKED_OUT, 3, 0, '0, 1'b0, "lock-out");
  auth_pins_check(-1, bus_start, "pins while locking out");
  auth_expect_bypass(IR_PINBUS, "locked out");
  auth_ist_launch(100);
  auth_ist_finish("locked out");
endtask

// RELOCK IN THE CYCLE OF A VERIFY
// The APB relock is placed at each cycle from the driver's rising TCK edge into
// Update-DR to six cycles later, which covers the two to three cycles the TAP
// takes. With one failure already counted, the outcomes tell the cycles apart:
// - relock before the verify: the verify finds the TAP locked and fails or opens
// - relock in the verify's cycle: locked, failures still 1, challenge consumed
// - relock after: the verify opened the TAP, so failures is 0, and it is locked again
task automatic test_auth_relock_verify(); /*verilator no_inline_task*/
  auth_dr_t value;
  auth_dr_t after;
  logic [63:0] challenge;
  longint update_pin;
  int outcome[7];
  int same_cycle;
  auth_power_up(1'b1, AUTH_ID_A);
  for (int offset = 0; offset < 7; offset++) begin
    sys_reset(4);
    wait_cycles(2);
    setup_wait_load_done();
    auth_verify(64'($urandom()), value);
    auth_expect(value, AUTH_LOCKED, 1, 0, '0, 1'b0, "failure before the timed verify");
    auth_challenge(challenge);
    fork
      auth_scan(AUTH_CMD_VERIFY, auth_response(auth_key, challenge), value);
      begin
        auth_next_update_pin(update_pin);
        auth_apb_relock(update_pin + offset);
      end
    join
    auth_model_locked();
    auth_read(after);
    if (after.ready !== 1'b0 || after.state !== 2'(AUTH_LOCKED)) begin
      outcome[offset] = after.state === 2'(AUTH_OPEN) && after.failures === 2'd0 ? 0 : -1;
    end else begin
      outcome[offset] = after.failures === 2'd1 ? 1 : after.failures === 2'd0 ? 2 :
          after.failures === 2'd2 ? 0 : -1;
    end
    $display("relock %0d cycles after the Update-DR edge: %s, outcome %0d", offset,
             auth_text(after), outcome[offset]);
    if (outcome[offset] < 0) tb_error($sformatf("offset %0d: %s", offset, auth_text(after)));
  end
  same_cycle = 0;
  for (int offset = 0; offset < 7; offset++) begin
    if (outcome[offset] == 1) same_cycle++;
    if (offset > 0 && outcome[offset] < outcome[offset-1]) begin
      tb_error($sformatf("outcome %0d at offset %0d follows %0d", outcome[offset], offset,
                         outcome[offset-1]));
    end
  end
  if (same_cycle != 1) begin
    tb_error($sformatf("%0d offsets had the relock win over the verify, expected exactly 1",
                       same_cycle));
  end
  if (outcome[0] != 0 || outcome[6] != 2) begin
    tb_error("the offsets do not cover both a relock before and one after the verify");
  end
endtask

// RELOCK AND TRST AFTER PART OF A CHAIN SCAN
// The OTP holds a record for a few memories, and the chain is shifted part-way
// when the network changes master.
task automatic auth_chain_fuse(); /*verilator no_inline_task*/
  fuse_image_clear();
  for (int i = 0; i < 4; i++) begin
    int m = $urandom_range(MEMORIES - 1);
    int rows = spec_row_bits(m);
    int ios = spec_io_bits(m);
    logic [37:0] v;
    v = repair_value_of($urandom_range(3), $urandom_range((1 << rows) - 1),
                        $urandom_range((1 << rows) - 1), $urandom_range(3),
                        $urandom_range((1 << ios) - 1), $urandom_range((1 << ios) - 1));
    void'(fuse_image_append(m, longint'(v)));
  end
  model_to_otp();
endtask

task automatic auth_chain_cut(input int how, input string step); /*verilator no_inline_task*/
  logic [4095:0] din;
  logic [4095:0] dout;
  logic [1023:0] status;
  logic [31:0] fuse_status;
  int reads;
  int shifts;
  tap_ir(IR_SETUP);
  net_open({CHAIN_SLOT});
  shifts = $urandom_range(30, 300);
  for (int w = 0; w < 128; w++) din[32*w+:32] = $urandom();
  reads = u_otp.read_count;
  net_scan_abort(shifts, din, dout);
  $display("%s after %0d shifts of the chain", step, shifts);
  if (how == 0) begin
    tap_trst(3);
  end else begin
    auth_apb_relock();
    auth_model_locked();
  end
  wait_cycles(3);
  reg_read("FUSE_STATUS", fuse_status);
  if (reg_get(fuse_status, "FUSE_STATUS.load_busy") != 1 ||
      reg_get(fuse_status, "FUSE_STATUS.load_done") != 0) begin
    tb_error($sformatf("%s: FUSE_STATUS %h, expected load_busy 1 and load_done 0", step,
                       fuse_status));
  end
  if (o_mem_ready !== '0) tb_error($sformatf("%s: o_mem_ready %b during the load", step, o_mem_ready));
  // the TAP leaves the cut scan through Update-DR, which the lock turns into BYPASS
  if (how != 0) begin
    tap_check_tdo_en = 1'b0;
    tap_reset();
    tap_check_tdo_en = 1'b1;
  end
  repair_expect_reload(reads, step);
  reg_read("FUSE_STATUS", fuse_status);
  if (reg_get(fuse_status, "FUSE_STATUS.load_busy") != 0 ||
      reg_get(fuse_status, "FUSE_STATUS.load_done") != 1) begin
    tb_error($sformatf("%s: FUSE_STATUS %h after the load", step, fuse_status));
  end
  if (how != 0) auth_unlock({step, ", unlock again"});
  loader_read(status);
  loader_check(status, step);
  repair_read_chain(step);
endtask

task automatic test_auth_chain_reload(); /*verilator no_inline_task*/
  auth_chain_fuse();
  auth_power_up(1'b1, AUTH_ID_B);
  repair_expect_load();
  repair_sync();
  auth_unlock("chain");
  repair_read_chain("after the power-on load");
  auth_chain_cut(0, "TRST");
  auth_chain_cut(1, "APB relock");
endtask

// RESETS
task automatic auth_trst_pulse(input int cycles); /*verilator no_inline_task*/
  @(negedge clk);
  i_trst_n = 1'b0;
  repeat (cycles) @(negedge clk);
  i_trst_n = 1'b1;
endtask

task automatic test_auth_resets(); /*verilator no_inline_task*/
  auth_dr_t value;
  logic [63:0] challenge;
  logic [4095:0] din;
  logic [4095:0] dout;
  logic [31:0] status;
  logic slverr;
  longint update_pin;
  longint release_cycle;
  int verified;

  // TRST in mid-session keeps the state, the failures and the challenge
  auth_power_up(1'b1, AUTH_ID_A);
  auth_verify(64'($urandom()), value);
  auth_challenge(challenge);
  tap_ir(IR_AUTH);
  din = '0;
  tap_dr_begin(20, din, dout);
  tap_trst(3);
  tap_rise_next();
  setup_check_idcode("IDCODE in the first cycle after TRST");
  auth_read(value);
  auth_expect(value, AUTH_LOCKED, 1, 1, challenge, 1'b1, "after TRST in mid-scan");
  auth_verify(auth_response(auth_key, challenge), value);
  auth_expect(value, AUTH_OPEN, 0, 0, challenge, 1'b1, "verify after TRST");
  tap_trst(2);
  tap_ir(IR_SETUP);
  setup_expect_length(NUM_SLOTS, "SETUP after TRST while open");
  auth_check(AUTH_OPEN, 0, 0, "TRST while open");

  // i_rst_n in mid-session: locked, counts and challenge cleared, the
  // identity select cleared and the request dropped
  auth_nonce_mode = NONCE_NEVER;
  auth_scan(AUTH_CMD_CHALLENGE, '0, value);
  auth_scan(AUTH_CMD_IDENTITY, '0, value);
  auth_read(value);
  auth_expect(value, AUTH_OPEN, 0, 0, auth_identity, 1'b1, "request pending, identity selected");
  sys_reset(3);
  auth_nonce_mode = NONCE_DELAY;
  release_cycle = bus_cycle;
  fork
    begin
      apb_transfer(1'b0, AUTH_STATUS_ADDR, '0, release_cycle + 2, status, slverr);
      if (status !== 32'(AUTH_LOCKED) || slverr !== 1'b0) begin
        tb_error($sformatf("AUTH_STATUS %h pslverr %b in the first cycle after i_rst_n", status,
                           slverr));
      end
    end
    begin
      // the first TCK edge after the cycle that samples i_rst_n high
      @(negedge clk);
      tap_rise_next();
      setup_check_idcode("IDCODE in the first cycle after i_rst_n");
    end
  join
  if (o_auth_nonce_req !== 1'b0) tb_error("nonce request still up after i_rst_n");
  auth_read(value);
  auth_expect(value, AUTH_LOCKED, 0, 0, '0, 1'b1, "after i_rst_n");
  setup_wait_load_done();

  // TRST and i_rst_n in the cycles around a verify
  verified = 0;
  for (int offset = -2; offset < 6; offset++) begin
    for (int which = 0; which < 2; which++) begin
      auth_challenge(challenge);
      fork
        auth_scan(AUTH_CMD_VERIFY, auth_response(auth_key, challenge), value);
        begin
          auth_next_update_pin(update_pin);
          wait_until_cycle(update_pin + offset);
          if (which == 0) auth_trst_pulse(2);
          else sys_reset(2, 1'b0);
        end
      join
      if (which == 0) begin
        tap_model_trst();
        wait_cycles(4);
        auth_read(value);
        // the verify acted or was cut off, and nothing in between
        if (value.state === 2'(AUTH_OPEN)) begin
          auth_expect(value, AUTH_OPEN, 0, 0, challenge, 1'b1, "TRST after the verify");
          verified++;
          auth_scan(AUTH_CMD_RELOCK, '0, value);
          auth_model_locked();
        end else begin
          auth_expect(value, AUTH_LOCKED, 0, 1, challenge, 1'b1, "TRST before the verify");
        end
      end else begin
        wait_cycles(2);
        auth_read(value);
        auth_expect(value, AUTH_LOCKED, 0, 0, '0, 1'b1, "i_rst_n around a verify");
        setup_wait_load_done();
      end
    end
  end
  $display("%0d of 8 TRST pulses came after the verify", verified);
  if (verified == 0 || verified == 8) tb_error("the TRST pulses do not straddle the verify");

  // i_auth_enable 0 leaves the TAP open; verify and relock do nothing
  auth_power_up(1'b0, AUTH_ID_A);
  auth_check(AUTH_OPEN, 0, 0, "lock disabled");
  auth_scan(AUTH_CMD_RELOCK, '0, value);
  auth_apb_relock();
  auth_verify(64'($urandom()), value);
  auth_expect(value, AUTH_OPEN, 0, 0, '0, 1'b0, "lock disabled, after relock and verify");
  auth_status_expect(AUTH_OPEN, 0, 0, "lock disabled");
  tap_ir(IR_SETUP);
  net_open({1});
  net_close();
  setup_expect_length(NUM_SLOTS, "SETUP with the lock disabled");
endtask

// SECRECY
// One session run under two keys. Every TDO bit and APB value must agree,
// except the verify's outcome: the state and failure fields after it.
typedef struct {
  logic [71:0] value;
  logic [71:0] care;
} auth_trace_t;

auth_trace_t auth_trace[$];
logic [NUM_MEMS-1:0] auth_trace_ready[$];

task automatic auth_trace_add(input logic [71:0] value, input logic [71:0] care); /*verilator no_inline_task*/
  auth_trace.push_back('{value, care});
endtask

task automatic auth_session(input logic [127:0] key, input logic [63:0] answer_key_hi,
                            input logic [63:0] answer_key_lo); /*verilator no_inline_task*/
  auth_dr_t value;
  logic [63:0] challenge;
  logic [63:0] dout;
  logic [31:0] word;
  logic [71:0] after_mask;
  auth_nonce_base = auth_takes;
  auth_power_up(1'b1, AUTH_ID_A, key, 1'b1);
  after_mask = ~72'hF0;
  tap_ir(IR_IDCODE);
  tap_dr_short(64, 64'h0123_4567_89AB_CDEF, dout);
  auth_trace_add(72'(dout), '1);
  auth_scan(AUTH_CMD_IDENTITY, 64'h55, value);
  auth_trace_add(value, '1);
  auth_read(value);
  auth_trace_add(value, '1);
  auth_scan(AUTH_CMD_CHALLENGE, 64'h66, value);
  auth_trace_add(value, '1);
  for (int i = 0; i < 6; i++) begin
    auth_status_at(-1, word);
    auth_trace_add(72'(word), '1);
  end
  auth_read(value);
  auth_trace_add(value, '1);
  challenge = value.field;
  auth_verify(auth_encrypt(answer_key_hi, answer_key_lo, challenge), value);
  auth_trace_add(value, after_mask);
  auth_status_at(-1, word);
  auth_trace_add(72'(word), ~72'hF);
  auth_scan(AUTH_CMD_CHALLENGE, 64'h77, value);
  auth_trace_add(value, after_mask);
  repeat (40) begin
    auth_status_at(-1, word);
    auth_trace_add(72'(word), ~72'hF);
  end
  auth_read(value);
  auth_trace_add(value, after_mask);
  tap_ir(IR_IDCODE);
  tap_dr_short(64, 64'hFEDC_BA98_7654_3210, dout);
  auth_trace_add(72'(dout), '1);
  reg_read("FUSE_STATUS", word);
  auth_trace_add(72'(word), '1);
  reg_read("IRQ_STATUS", word);
  auth_trace_add(72'(word), '1);
endtask

task automatic test_auth_secrecy(); /*verilator no_inline_task*/
  auth_trace_t first[$];
  logic [127:0] key_a;
  logic [127:0] key_b;
  key_a = auth_device_key(AUTH_ID_A);
  key_b = key_a ^ {$urandom(), $urandom(), $urandom(), $urandom()};
  auth_nonce_delay = 5;
  auth_nonce_noise = 1'b0;
  auth_trace.delete();
  auth_session(key_a, key_a[127:64], key_a[63:0]);
  first = auth_trace;
  if (auth_last.state !== 2'(AUTH_OPEN)) tb_error("the session under its own key did not open");
  auth_trace.delete();
  auth_session(key_b, key_a[127:64], key_a[63:0]);
  if (auth_last.state !== 2'(AUTH_LOCKED)) tb_error("the session under another key opened");
  if (first.size() != auth_trace.size()) tb_error("the two sessions differ in length");
  foreach (first[i]) begin
    if (i < auth_trace.size() &&
        ((first[i].value ^ auth_trace[i].value) & first[i].care) !== '0) begin
      tb_error($sformatf("access %0d differs between the keys: %h and %h (compared %h)", i,
                         first[i].value, auth_trace[i].value, first[i].care));
    end
  end
endtask

// BUILD WITHOUT THE LOCK
task automatic test_auth_build_off(); /*verilator no_inline_task*/
  logic [63:0] din;
  logic [63:0] dout;
  logic [31:0] word;
  logic slverr;
  auth_power_up(1'b1, AUTH_ID_A);
  apb_read(BUILD_ADDR, word, slverr);
  if (word[BUILD_AUTH_EN_BIT] !== 1'b0) tb_error($sformatf("BUILD %h with auth_en", word));
  auth_status_expect(0, 0, 0, "AUTH_EN 0");
  auth_expect_bypass(IR_AUTH, "AUTH_EN 0");
  tap_ir(IR_AUTH);
  din = 64'(AUTH_CMD_CHALLENGE);
  tap_dr_short(AUTH_BITS - 8, din, dout);
  auth_apb_relock();
  wait_cycles(4);
  auth_status_expect(0, 0, 0, "AUTH_EN 0 after a relock");
  if (o_auth_nonce_req !== 1'b0) tb_error("o_auth_nonce_req high with AUTH_EN 0");
  tap_ir(IR_SETUP);
  net_open({1});
  seg_write(1, setup_random_value(1));
  net_close();
  setup_expect_length(NUM_SLOTS, "SETUP with AUTH_EN 0");
  pinbus_set(1'b1);
  auth_pins_start(30);
  auth_pins_check(bus_start + 29, bus_start + 30, "pins with AUTH_EN 0");
  pinbus_set(1'b0);
endtask

// UNLOCK AT THE PORTS
// Only the top's ports, so that it runs on a netlist too.
task automatic test_auth_gate(); /*verilator no_inline_task*/
  auth_power_up(1'b1, AUTH_ID_B);
  auth_expect_bypass(IR_SETUP, "locked");
  auth_unlock("unlock at the ports");
  tap_ir(IR_SETUP);
  setup_expect_length(NUM_SLOTS, "SETUP after the unlock");
  net_open({1});
  seg_write(1, setup_random_value(1));
  net_close();
  auth_scan(AUTH_CMD_RELOCK, '0, auth_last);
  auth_model_locked();
  auth_expect_bypass(IR_SETUP, "relocked");
endtask

// OPEN TAP WITH THE PIN-BUS ENABLE 0
// The pins are driven while nothing plays and during a whole PLAY, and only
// the sequencer's words may come back.
task automatic auth_pins_quiet(input string step); /*verilator no_inline_task*/
  auth_pins_start(60);
  auth_pins_check(-1, bus_start, step);
endtask

task automatic auth_open_play(input int words, input logic [31:0] prog_addr, input string step); /*verilator no_inline_task*/
  logic [BUS_WIDTH-1:0] played[$];
  int end_command;
  bit done;
  ist_prepare(16, 80);
  auth_sequencer_words(words, played);
  void'(ist_put_play(played));
  end_command = ist_put_end();
  ist_load(prog_addr, prog_addr + 32'h1000);
  auth_pins_ignored_start(words * 8 + 2000);
  bus_returned.delete();
  ist_start();
  ist_wait(20000, done);
  wait_cycles(spec_latency(0) + 8);
  bus_playing = 1'b0;
  wait_cycles(spec_latency(0) + 4);
  if (done) ist_check_end(0, end_command, 0);
  else tb_error($sformatf("%s: the sequence did not end", step));
  if (auth_played_prefix(played, step) != played.size()) begin
    tb_error($sformatf("%s: %0d words returned, %0d played", step, bus_returned.size(),
                       played.size()));
  end
  ist_finish_checks();
endtask

task automatic test_auth_open_pins(); /*verilator no_inline_task*/
  logic [BUS_WIDTH-1:0] played[$];
  int play_command;
  int returned;
  bit done;
  auth_power_up(1'b1, AUTH_ID_A);
  auth_unlock("open pins");

  // AUTH current, the enable never written
  auth_pins_quiet("open, AUTH current");
  auth_open_play(200, 32'h0005_0000, "open, AUTH current");
  auth_check(AUTH_OPEN, 0, 0, "after the first sequence");

  // the enable written 1, then back to 0
  pinbus_set(1'b1);
  pinbus_set(1'b0);
  auth_pins_quiet("open, PINBUS current, enable written back to 0");
  tap_ir(IR_IDCODE);
  auth_pins_quiet("open, IDCODE current");
  auth_open_play(200, 32'h0005_2000, "open, IDCODE current");

  // PINBUS during a PLAY: the instruction alone takes the network, and the
  // pins are ignored until the enable is written 1
  ist_prepare(16, 80);
  auth_sequencer_words(3000, played);
  play_command = ist_put_play(played);
  void'(ist_put_end());
  ist_load(32'h0005_4000, 32'h0005_8000);
  auth_pins_ignored_start(20000);
  bus_returned.delete();
  ist_start();
  wait (bus_returned.size() >= 100);
  tap_ir(IR_PINBUS);
  wait_cycles(spec_latency(0) + 8);
  bus_playing = 1'b0;
  wait_cycles(spec_latency(0) + 4);
  returned = auth_played_prefix(played, "PINBUS during a PLAY");
  if (returned >= played.size()) tb_error("the whole PLAY came out after PINBUS took the network");
  pinbus_set(1'b1);
  ist_wait(20000, done);
  if (done) ist_check_end(5, play_command, 0);
  if (bus_returned.size() != returned) begin
    tb_error($sformatf("%0d sequencer words returned after PINBUS took the network",
                       bus_returned.size() - returned));
  end
  auth_pins_start(40);
  auth_pins_check(bus_start + 39, bus_start + 40, "open, enable 1 after the preempted PLAY");
  pinbus_set(1'b0);
  tap_ir(IR_IDCODE);
  auth_pins_quiet("open, enable written back to 0 after the preempted PLAY");
  auth_check(AUTH_OPEN, 0, 0, "open at the end");
  ist_finish_checks();
endtask

// RELOCK WHILE A SEQUENCE OWNS THE NETWORK
// A scan-heavy program keeps node and controller configuration segments open
// for its whole run. The TAP is relocked over APB, unlocked again and
// relocked by the AUTH command in mid-run, and every later scan must find the
// SIBs open and the configuration as the program wrote it.
task automatic test_auth_relock_sequence(); /*verilator no_inline_task*/
  seg_array_t values;
  seg_array_t rvalues;
  int scans[$];
  int none[$];
  int end_command;
  bit done;
  auth_power_up(1'b1, AUTH_ID_B);
  auth_unlock("relock sequence");

  ist_prepare(16, 80);
  scans.push_back(ist_put_open('{1, 3, 5, 7, 17}, 1'b1));
  repeat (24) begin
    values = net_shift_back_values();
    for (int slot = 1; slot <= 7; slot += 2) values[slot] = setup_random_value(slot) & ~1024'(1);
    scans.push_back(ist_put_access(values, 1'b1));
    void'(ist_put_wait($urandom_range(60)));
  end
  scans.push_back(ist_put_open(none, 1'b1));
  end_command = ist_put_end();
  ist_load(32'h0007_0000, 32'h0007_8000);
  ist_start();

  // over APB
  wait_cycles($urandom_range(300, 1500));
  auth_expect_running("before the APB relock");
  auth_apb_relock();
  auth_model_locked();
  $display("APB relock in cycle %0d, %0d cycles into the run", apb_done_cycle,
           apb_done_cycle - ist_start_cycle);
  auth_status_expect(AUTH_LOCKED, 0, 0, "APB relock during the sequence");
  auth_expect_bypass(IR_SETUP, "APB relock during the sequence");
  auth_expect_running("after the APB relock");

  // by the AUTH command
  auth_unlock("unlock during the sequence");
  wait_cycles($urandom_range(200));
  auth_scan(AUTH_CMD_RELOCK, 64'($urandom()), auth_last);
  auth_model_locked();
  $display("AUTH relock near cycle %0d, %0d cycles into the run", bus_cycle,
           bus_cycle - ist_start_cycle);
  auth_check(AUTH_LOCKED, 0, 0, "AUTH relock during the sequence");
  auth_expect_running("after the AUTH relock");

  ist_wait(60000, done);
  $display("the run ended %0d cycles after its start", ist_done_cycle - ist_start_cycle);
  if (done) begin
    ist_check_end(0, end_command, ist_recorded_words);
    foreach (scans[i]) ist_scan_values(scans[i], rvalues);
  end
  auth_expect_bypass(IR_SETUP, "after the sequence");
  auth_status_expect(AUTH_LOCKED, 0, 0, "after the sequence");
  ist_finish_checks();
endtask

// DISPATCH
task automatic run_auth_test(input string name, output bit found); /*verilator no_inline_task*/
  found = 1'b1;
  auth_nonce_seed = {$urandom(), $urandom()};
  case (name)
    "auth_present_vectors": test_auth_present_vectors();
    "auth_locked": test_auth_locked();
    "auth_unlock": test_auth_unlock();
    "auth_failures": test_auth_failures();
    "auth_nonce_slow": test_auth_nonce_slow();
    "auth_nonce_none": test_auth_nonce_none();
    "auth_relock": test_auth_relock();
    "auth_relock_verify": test_auth_relock_verify();
    "auth_chain_reload": test_auth_chain_reload();
    "auth_resets": test_auth_resets();
    "auth_secrecy": test_auth_secrecy();
    "auth_build_off": test_auth_build_off();
    "auth_gate": test_auth_gate();
    "auth_open_pins": test_auth_open_pins();
    "auth_relock_sequence": test_auth_relock_sequence();
    default: found = 1'b0;
  endcase
endtask
