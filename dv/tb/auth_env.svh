// Test-access lock environment: nonce source, AUTH register access and the station's key.

// C MODEL
import "DPI-C" function int auth_present_selftest();
import "DPI-C" function longint unsigned auth_encrypt(
  input longint unsigned key_hi,
  input longint unsigned key_lo,
  input longint unsigned challenge
);
import "DPI-C" function longint unsigned auth_derive_key(
  input longint unsigned master_hi,
  input longint unsigned master_lo,
  input longint unsigned identity,
  input int half
);

// AUTH DATA REGISTER
localparam int AUTH_BITS = 72;
localparam int AUTH_READY_BIT = 3;
localparam int AUTH_STATE_LSB = 4;
localparam int AUTH_FAILURES_LSB = 6;
localparam int AUTH_FIELD_LSB = 8;
localparam int AUTH_CIPHER_CYCLES = 33;  // from the nonce taken to ready
localparam int AUTH_MAX_FAILURES = 3;

localparam logic [2:0] AUTH_CMD_NONE = 3'd0;
localparam logic [2:0] AUTH_CMD_CHALLENGE = 3'd1;
localparam logic [2:0] AUTH_CMD_IDENTITY = 3'd2;
localparam logic [2:0] AUTH_CMD_VERIFY = 3'd3;
localparam logic [2:0] AUTH_CMD_RELOCK = 3'd4;

localparam int AUTH_OPEN = 0;
localparam int AUTH_LOCKED = 1;
localparam int AUTH_LOCKED_OUT = 2;

// APB REGISTERS
// Addresses and fields as the specification gives them, so that these tests do
// not depend on the C header, which the register-header test checks.
localparam logic [11:0] AUTH_STATUS_ADDR = 12'h048;
localparam logic [11:0] AUTH_CTRL_ADDR = 12'h04C;
localparam logic [11:0] BUILD_ADDR = 12'h000;
localparam int BUILD_AUTH_EN_BIT = 4;

typedef struct packed {
  logic [63:0] field;
  logic [1:0] failures;
  logic [1:0] state;
  logic ready;
  logic [2:0] command;
} auth_dr_t;

// STATION KEY
// The station derives each device key from its identity and a master key.
localparam logic [127:0] AUTH_MASTER_KEY = 128'h5EC2_E7A1_0B5E_4D1C_93F0_2A6B_7C88_D104;

function automatic logic [127:0] auth_device_key(logic [63:0] identity); /*verilator no_inline_task*/
  logic [127:0] key;
  key[127:64] = auth_derive_key(AUTH_MASTER_KEY[127:64], AUTH_MASTER_KEY[63:0], identity, 1);
  key[63:0] = auth_derive_key(AUTH_MASTER_KEY[127:64], AUTH_MASTER_KEY[63:0], identity, 0);
  return key;
endfunction

function automatic logic [63:0] auth_response(logic [127:0] key, logic [63:0] challenge); /*verilator no_inline_task*/
  return auth_encrypt(key[127:64], key[63:0], challenge);
endfunction

// NONCE SOURCE
// Valid rises a set number of cycles after the request, never, or is held
// high with a new nonce every cycle. Pins change on the falling edge. Every
// nonce is drawn from the test's seed, so two runs of one test see the same ones.
typedef enum int {
  NONCE_DELAY,
  NONCE_NEVER,
  NONCE_ALWAYS
} nonce_mode_t;

longint auth_take_cycle = -1;
logic [63:0] auth_taken_nonce = 'x;
int auth_takes = 0;
nonce_mode_t auth_nonce_mode = NONCE_DELAY;
int auth_nonce_delay = 3;  // cycles from the request's first cycle to valid
bit auth_nonce_noise = 1'b1;  // random valid while the request is low
logic [63:0] auth_nonce_seed = 64'h0;
int auth_nonce_base = 0;  // nonces count from the takes before this point
int auth_request_age = -1;  // cycles the request has been high, -1 while low

always @(negedge clk) begin : nonce_source
  logic request;
  request = o_auth_nonce_req === 1'b1 && i_rst_n === 1'b1;
  auth_request_age = request ? auth_request_age + 1 : -1;
  i_auth_nonce_valid = 1'b0;
  case (auth_nonce_mode)
    NONCE_DELAY: begin
      if (request) i_auth_nonce_valid = auth_request_age >= auth_nonce_delay;
      else if (auth_nonce_noise) i_auth_nonce_valid = 1'($urandom());
    end
    NONCE_ALWAYS: i_auth_nonce_valid = 1'b1;
    default: ;
  endcase
  i_auth_nonce = auth_encrypt(auth_nonce_seed, 64'h4E4F_4E43_45,
                              {32'(auth_takes - auth_nonce_base), 32'(auth_request_age)});
end

// NONCE MONITOR
// A nonce is taken at the end of a cycle with request and valid both high.
longint auth_request_rise = -1;  // first cycle of the latest request
bit auth_request_before = 1'b0;
bit auth_taken_before = 1'b0;

always @(posedge clk) begin : nonce_monitor
  if (i_rst_n !== 1'b1) begin
    auth_request_before = 1'b0;
    auth_taken_before = 1'b0;
  end else begin
    if ($isunknown(o_auth_nonce_req) && bus_cycle > 2) begin
      tb_error($sformatf("cycle %0d: o_auth_nonce_req is %b", bus_cycle, o_auth_nonce_req));
    end
    if (auth_taken_before && o_auth_nonce_req === 1'b1) begin
      tb_error($sformatf("cycle %0d: o_auth_nonce_req still high after its nonce was taken",
                         bus_cycle));
    end
    if (o_auth_nonce_req === 1'b1 && !auth_request_before) auth_request_rise = bus_cycle;
    auth_taken_before = o_auth_nonce_req === 1'b1 && i_auth_nonce_valid === 1'b1;
    if (auth_taken_before) begin
      auth_take_cycle = bus_cycle;
      auth_taken_nonce = i_auth_nonce;
      auth_takes++;
    end
    auth_request_before = o_auth_nonce_req === 1'b1;
  end
end

// The request is low in every cycle that samples the system reset, and the
// one after.
always @(posedge clk) begin : nonce_reset_check
  if (reset_before && bus_cycle > 2 && o_auth_nonce_req !== 1'b0) begin
    tb_error($sformatf("cycle %0d: o_auth_nonce_req %b during i_rst_n", bus_cycle,
                       o_auth_nonce_req));
  end
end

// TCK FOLLOWER
// Follows the TAP controller from its pins, to time other events against the
// rising TCK edge that enters Update-DR. It counts in the clk cycle in which
// the pin rose.
typedef enum logic [3:0] {
  TAPF_RESET,
  TAPF_IDLE,
  TAPF_SELECT_DR,
  TAPF_CAPTURE_DR,
  TAPF_SHIFT_DR,
  TAPF_EXIT1_DR,
  TAPF_PAUSE_DR,
  TAPF_EXIT2_DR,
  TAPF_UPDATE_DR,
  TAPF_SELECT_IR,
  TAPF_CAPTURE_IR,
  TAPF_SHIFT_IR,
  TAPF_EXIT1_IR,
  TAPF_PAUSE_IR,
  TAPF_EXIT2_IR,
  TAPF_UPDATE_IR
} tap_follow_t;

tap_follow_t auth_tap_state = TAPF_RESET;
longint auth_update_dr_pin = -1;  // cycle of the latest edge into Update-DR
longint auth_exit1_dr_pin = -1;
int auth_update_dr_count = 0;
int auth_exit1_dr_count = 0;

function automatic tap_follow_t tap_follow_next(tap_follow_t state, logic tms); /*verilator no_inline_task*/
  case (state)
    TAPF_RESET: return tms ? TAPF_RESET : TAPF_IDLE;
    TAPF_IDLE: return tms ? TAPF_SELECT_DR : TAPF_IDLE;
    TAPF_SELECT_DR: return tms ? TAPF_SELECT_IR : TAPF_CAPTURE_DR;
    TAPF_CAPTURE_DR: return tms ? TAPF_EXIT1_DR : TAPF_SHIFT_DR;
    TAPF_SHIFT_DR: return tms ? TAPF_EXIT1_DR : TAPF_SHIFT_DR;
    TAPF_EXIT1_DR: return tms ? TAPF_UPDATE_DR : TAPF_PAUSE_DR;
    TAPF_PAUSE_DR: return tms ? TAPF_EXIT2_DR : TAPF_PAUSE_DR;
    TAPF_EXIT2_DR: return tms ? TAPF_UPDATE_DR : TAPF_SHIFT_DR;
    TAPF_UPDATE_DR: return tms ? TAPF_SELECT_DR : TAPF_IDLE;
    TAPF_SELECT_IR: return tms ? TAPF_RESET : TAPF_CAPTURE_IR;
    TAPF_CAPTURE_IR: return tms ? TAPF_EXIT1_IR : TAPF_SHIFT_IR;
    TAPF_SHIFT_IR: return tms ? TAPF_EXIT1_IR : TAPF_SHIFT_IR;
    TAPF_EXIT1_IR: return tms ? TAPF_UPDATE_IR : TAPF_PAUSE_IR;
    TAPF_PAUSE_IR: return tms ? TAPF_EXIT2_IR : TAPF_PAUSE_IR;
    TAPF_EXIT2_IR: return tms ? TAPF_UPDATE_IR : TAPF_SHIFT_IR;
    default: return tms ? TAPF_SELECT_DR : TAPF_IDLE;
  endcase
endfunction

always @(posedge i_tck or negedge i_trst_n or negedge i_rst_n) begin : tap_follower
  if (!i_trst_n || !i_rst_n) begin
    auth_tap_state <= TAPF_RESET;
  end else begin
    auth_tap_state <= tap_follow_next(auth_tap_state, i_tms);
    if (tap_follow_next(auth_tap_state, i_tms) == TAPF_UPDATE_DR) begin
      auth_update_dr_pin <= bus_cycle;
      auth_update_dr_count <= auth_update_dr_count + 1;
    end
    if (tap_follow_next(auth_tap_state, i_tms) == TAPF_EXIT1_DR) begin
      auth_exit1_dr_pin <= bus_cycle;
      auth_exit1_dr_count <= auth_exit1_dr_count + 1;
    end
  end
end

// Waits for the next edge into Exit1-DR and returns the cycle of the Update-DR
// edge that the driver gives one TCK period later.
task automatic auth_next_update_pin(output longint update_pin); /*verilator no_inline_task*/
  int count;
  count = auth_exit1_dr_count;
  wait (auth_exit1_dr_count != count);
  update_pin = auth_exit1_dr_pin + 2 * tck_half;
endtask

// AUTH ACCESS
auth_dr_t auth_last;  // the latest capture

task automatic auth_scan(input logic [2:0] command, input logic [63:0] field,
                         output auth_dr_t captured); /*verilator no_inline_task*/
  logic [4095:0] din;
  logic [4095:0] dout;
  auth_dr_t word;
  if (tap_ir_model != IR_AUTH) tap_ir(IR_AUTH);
  word = '0;
  word.command = command;
  word.field = field;
  word.ready = 1'($urandom());
  word.state = 2'($urandom());
  word.failures = 2'($urandom());
  din = 4096'(word);
  tap_dr(AUTH_BITS, din, dout);
  captured = dout[AUTH_BITS-1:0];
  auth_last = captured;
endtask

function automatic string auth_text(auth_dr_t value); /*verilator no_inline_task*/
  return $sformatf("state %0d failures %0d ready %b field %h command %0d", value.state,
                   value.failures, value.ready, value.field, value.command);
endfunction

// Checks a capture. A negative expectation is not compared, and field is
// compared only when check_field is set.
function automatic void auth_expect(auth_dr_t value, int state, int failures, int ready,
                                    logic [63:0] field, bit check_field, string step); /*verilator no_inline_task*/
  bit bad;
  bad = $isunknown(value[7:0]) || value.command !== AUTH_CMD_NONE;
  if (state >= 0 && value.state !== 2'(state)) bad = 1'b1;
  if (failures >= 0 && value.failures !== 2'(failures)) bad = 1'b1;
  if (ready >= 0 && value.ready !== 1'(ready)) bad = 1'b1;
  if (check_field && value.field !== field) bad = 1'b1;
  if (bad) begin
    tb_error($sformatf("%s: AUTH captured %s, expected state %0d failures %0d ready %0d%s", step,
                       auth_text(value), state, failures, ready,
                       check_field ? $sformatf(" field %h", field) : ""));
  end
endfunction

task automatic auth_read(output auth_dr_t value); /*verilator no_inline_task*/
  auth_scan(AUTH_CMD_NONE, 64'($urandom()), value);
endtask

task automatic auth_check(input int state, input int failures, input int ready, input string step); /*verilator no_inline_task*/
  auth_dr_t value;
  auth_read(value);
  auth_expect(value, state, failures, ready, '0, 1'b0, step);
endtask

// Requests a challenge and waits for ready, which must rise exactly 33 cycles
// after the nonce is taken. Returns the nonce the source handed over.
task automatic auth_challenge(output logic [63:0] challenge, input int limit = 4000); /*verilator no_inline_task*/
  auth_dr_t value;
  int takes;
  longint issued;
  takes = auth_takes;
  auth_scan(AUTH_CMD_CHALLENGE, 64'($urandom()), value);
  issued = bus_cycle;
  while (auth_takes == takes && bus_cycle < issued + limit) @(negedge clk);
  if (auth_takes == takes) begin
    tb_error($sformatf("no nonce taken %0d cycles after the new-challenge command", limit));
    challenge = 'x;
    return;
  end
  challenge = auth_taken_nonce;
  auth_expect_ready_edge(auth_take_cycle);
endtask

// AUTH_STATUS.ready around t + 33, read over APB. A register read may show the
// value of its setup cycle, so the reads keep one cycle away from the edge.
task automatic auth_expect_ready_edge(input longint taken); /*verilator no_inline_task*/
  logic [31:0] status;
  auth_status_at(taken + AUTH_CIPHER_CYCLES - 2, status);
  if (status[4] !== 1'b0) begin
    tb_error($sformatf("ready %b in cycle %0d, nonce taken in cycle %0d", status[4],
                       taken + AUTH_CIPHER_CYCLES - 2, taken));
  end
  auth_status_at(taken + AUTH_CIPHER_CYCLES + 1, status);
  if (status[4] !== 1'b1) begin
    tb_error($sformatf("ready %b in cycle %0d, nonce taken in cycle %0d", status[4],
                       taken + AUTH_CIPHER_CYCLES + 1, taken));
  end
endtask

// AUTH_STATUS read with its access phase in a given cycle, or the next free one
task automatic auth_status_at(input longint cycle, output logic [31:0] status); /*verilator no_inline_task*/
  logic slverr;
  if (cycle >= 0 && bus_cycle >= cycle - 1) begin
    tb_error($sformatf("AUTH_STATUS read for cycle %0d comes too late", cycle));
    cycle = -1;
  end
  apb_transfer(1'b0, AUTH_STATUS_ADDR, '0, cycle, status, slverr);
  if (slverr !== 1'b0 || $isunknown(status)) begin
    tb_error($sformatf("AUTH_STATUS read %h with pslverr %b", status, slverr));
  end
endtask

task automatic auth_status_expect(input int state, input int failures, input int ready,
                                  input string step); /*verilator no_inline_task*/
  logic [31:0] status;
  auth_status_at(-1, status);
  if (status[31:5] !== '0 || status[1:0] !== 2'(state) || status[3:2] !== 2'(failures) ||
      (ready >= 0 && status[4] !== 1'(ready))) begin
    tb_error($sformatf("%s: AUTH_STATUS %h, expected state %0d failures %0d ready %0d", step,
                       status, state, failures, ready));
  end
endtask

// Verify with a given response. Returns the capture of the scan after it,
// taken at once.
task automatic auth_verify(input logic [63:0] response, output auth_dr_t after); /*verilator no_inline_task*/
  auth_dr_t value;
  int settle;
  settle = tap_settle_cycles;
  tap_settle_cycles = 0;
  auth_scan(AUTH_CMD_VERIFY, response, value);
  auth_read(after);
  tap_settle_cycles = settle;
endtask

// APB RELOCK
task automatic auth_apb_relock(input longint cycle = -1); /*verilator no_inline_task*/
  logic [31:0] rdata;
  logic slverr;
  if (cycle >= 0 && bus_cycle >= cycle - 1) tb_error($sformatf("relock for cycle %0d is late", cycle));
  apb_transfer(1'b1, AUTH_CTRL_ADDR, 32'h1, cycle, rdata, slverr);
  if (slverr !== 1'b0) tb_error($sformatf("AUTH_CTRL write: pslverr %b", slverr));
endtask

// The TAP model follows an entry into the locked state: the enable clears and
// the TAP owns nothing, so an owned network closes.
function automatic void auth_model_locked(); /*verilator no_inline_task*/
  if (tap_owns()) net_close_all();
  tap_pinbus_model = 1'b0;
endfunction

// POWER-UP
// Sets the lock pins and resets the block. The device key is the station's
// derivation unless a key is given.
logic [127:0] auth_key;
logic [63:0] auth_identity;

task automatic auth_power_up(input bit enable, input logic [63:0] identity,
                             input logic [127:0] key = '0, input bit own_key = 1'b0); /*verilator no_inline_task*/
  auth_identity = identity;
  auth_key = own_key ? key : auth_device_key(identity);
  tap_settle_cycles = 4;

  // The lock pins are static, so they change only while i_rst_n is low.
  fork
    sys_reset(6);
    begin
      @(posedge clk);
      @(negedge clk);
      i_auth_enable = enable;
      i_auth_id = identity;
      i_auth_key = auth_key;
    end
  join
  wait_cycles(2);
  setup_wait_load_done();
endtask

// Reads the identity, derives the key, takes a challenge and answers it.
// The device must then be open.
task automatic auth_unlock(input string step); /*verilator no_inline_task*/
  auth_dr_t value;
  logic [63:0] challenge;
  logic [127:0] key;
  auth_scan(AUTH_CMD_IDENTITY, 64'($urandom()), value);
  auth_read(value);
  if (value.field !== auth_identity) begin
    tb_error($sformatf("%s: identity read %h, expected %h", step, value.field, auth_identity));
  end
  key = auth_device_key(value.field);
  auth_challenge(challenge);
  auth_read(value);
  auth_expect(value, -1, -1, 1, challenge, 1'b1, {step, ", challenge ready"});
  auth_verify(auth_response(key, challenge), value);
  auth_expect(value, AUTH_OPEN, 0, 0, challenge, 1'b1, {step, ", right after the verify"});
endtask

// PIN STREAM
// Counting words on the pins with every node deselected, so each returns
// unchanged after the idle latency. The bus model is off meanwhile.
function automatic void auth_pins_start(int words); /*verilator no_inline_task*/
  bus_check = 1'b0;
  node_check = 1'b0;
  bus_stream.delete();
  for (int i = 0; i < words; i++) bus_stream.push_back({1'b1, 1'b1, 16'(16'hA000 + i)});
  bus_returned.delete();
  bus_start = bus_cycle + 2;
  bus_playing = 1'b1;
endfunction

// Words on the pins up to cycle last_taken must have returned, and none from
// cycle first_ignored on.
task automatic auth_pins_check(input longint last_taken, input longint first_ignored,
                               input string step); /*verilator no_inline_task*/
  int latency;
  longint pin;
  bit seen[$];
  latency = spec_latency(net_selected_nodes());
  wait_until_cycle(bus_start + bus_stream.size() + latency + 4);
  bus_playing = 1'b0;
  foreach (bus_stream[i]) seen.push_back(1'b0);
  foreach (bus_returned[r]) begin
    pin = bus_returned[r].cycle - latency;
    if (pin < bus_start || pin >= bus_start + bus_stream.size() ||
        bus_returned[r].data !== bus_stream[pin-bus_start].data) begin
      tb_error($sformatf("%s: word %h returned in cycle %0d matches no word on the pins", step,
                         bus_returned[r].data, bus_returned[r].cycle));
      continue;
    end
    seen[pin-bus_start] = 1'b1;
    if (pin >= first_ignored) begin
      tb_error($sformatf("%s: the word on the pins in cycle %0d was taken, the lock acts from %0d",
                         step, pin, first_ignored));
    end
  end
  foreach (seen[i]) begin
    if (bus_start + i <= last_taken && !seen[i]) begin
      tb_error($sformatf("%s: the word on the pins in cycle %0d was not taken", step,
                         bus_start + i));
    end
  end
  bus_returned.delete();
endtask

// Words on the pins that must be ignored, in a range that the sequencer words
// of these tests never use, so a taken pin word stands out in the returned stream.
function automatic void auth_pins_ignored_start(int words); /*verilator no_inline_task*/
  bus_check = 1'b0;
  node_check = 1'b0;
  bus_stream.delete();
  for (int i = 0; i < words; i++) bus_stream.push_back({1'b1, 1'b0, 16'(16'hA000 + i % 1024)});
  bus_start = bus_cycle + 2;
  bus_playing = 1'b1;
endfunction

function automatic void auth_sequencer_words(int count, output logic [BUS_WIDTH-1:0] words[$]); /*verilator no_inline_task*/
  logic [BUS_WIDTH-1:0] word;
  words.delete();
  repeat (count) begin
    do word = BUS_WIDTH'($urandom()); while (word[15:12] == 4'hA);
    words.push_back(word);
  end
endfunction

// Every word returned so far must be the next word of the PLAY.
function automatic int auth_played_prefix(logic [BUS_WIDTH-1:0] played[$], string step); /*verilator no_inline_task*/
  foreach (bus_returned[i]) begin
    if (i >= played.size() || bus_returned[i].data !== played[i]) begin
      tb_error($sformatf("%s: returned word %0d is %h in cycle %0d, the PLAY has %s", step, i,
                         bus_returned[i].data, bus_returned[i].cycle,
                         i < played.size() ? $sformatf("%h", played[i]) : "no more words"));
      return -1;
    end
  end
  return bus_returned.size();
endfunction

task automatic auth_expect_running(input string step); /*verilator no_inline_task*/
  logic [31:0] status;
  reg_read("IST_STATUS", status);
  if (reg_get(status, "IST_STATUS.busy") != 1) begin
    tb_error($sformatf("%s: IST_STATUS %h, the sequence is no longer running", step, status));
  end
endtask
