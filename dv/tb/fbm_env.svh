// Fail-entry capture on the pins and in the buffer, checked against the March simulator.

// MARCH SIMULATOR ENTRIES
import "DPI-C" function int march_entry_count(input int mem);
import "DPI-C" function int march_entry_word(input int mem, input int index, input int part);

localparam logic [11:0] FBM_SYNC = 12'h5A3;
localparam int FBM_PIN_WORDS = 8;
localparam int FBM_BEATS = 4;
localparam int FBM_ENTRY_BYTES = 16;
localparam int FBM_PIN_CYCLES = 8;  // the plan's pin time of one entry
localparam int FBM_HOLD_LIMIT = 23;  // longest wait for an entry register on the pins
localparam int FBM_ERROR_PRINTS = 10;

typedef logic [127:0] fbm_entry_t;

// STATUS SEGMENT
localparam int FBM_EMPTY = 0;

function automatic int fbm_uploaded(logic [1023:0] status); /*verilator no_inline_task*/
  return int'(status[16:1]);
endfunction

function automatic int fbm_dropped(logic [1023:0] status); /*verilator no_inline_task*/
  return int'(status[32:17]);
endfunction

// ENTRIES
function automatic fbm_entry_t fbm_model_entry(int m, int index); /*verilator no_inline_task*/
  fbm_entry_t entry;
  for (int p = 0; p < 4; p++) entry[32*p+:32] = 32'(march_entry_word(m, index, p));
  return entry;
endfunction

function automatic int fbm_entry_memory(fbm_entry_t entry); /*verilator no_inline_task*/
  return SLOTS_PER_CONTROLLER * int'(entry[13:12]) + int'(entry[16:14]);
endfunction

function automatic string fbm_entry_text(fbm_entry_t entry); /*verilator no_inline_task*/
  return $sformatf(
      "{sync %h controller %0d slot %0d element %0d operation %0d row %0d column %0d bits %h%s}",
      entry[11:0],
      entry[13:12],
      entry[16:14],
      entry[20:17],
      entry[23:21],
      entry[34:24],
      entry[37:35],
      entry[127:64],
      entry[63:38] != '0 ? " reserved bits set" : ""
  );
endfunction

// Model entries of the controllers in mask
function automatic int fbm_model_total(int mask); /*verilator no_inline_task*/
  int total = 0;
  for (int m = 0; m < MEMORIES; m++) begin
    if (mask[m/SLOTS_PER_CONTROLLER]) total += march_entry_count(m);
  end
  return total;
endfunction

// CAPTURED ENTRIES
// Per memory, in arrival order. The cycle is that of an entry's last word on
// the pins, or its index in the buffer.
fbm_entry_t fbm_entries[MEMORIES][$];
longint fbm_entry_cycle[MEMORIES][$];
int fbm_errors = 0;

function automatic void fbm_error(string msg); /*verilator no_inline_task*/
  fbm_errors++;
  if (fbm_errors <= FBM_ERROR_PRINTS) tb_error(msg);
  else if (fbm_errors == FBM_ERROR_PRINTS + 1) tb_error("further fail-entry errors not printed");
endfunction

function automatic void fbm_clear_got(); /*verilator no_inline_task*/
  for (int m = 0; m < MEMORIES; m++) begin
    fbm_entries[m].delete();
    fbm_entry_cycle[m].delete();
  end
endfunction

function automatic void fbm_take(fbm_entry_t entry, longint cycle, string where); /*verilator no_inline_task*/
  int m;
  if (entry[11:0] !== FBM_SYNC || entry[13:12] == 2'd3 || $isunknown(entry)) begin
    fbm_error($sformatf("%s: no entry, %s", where, fbm_entry_text(entry)));
    return;
  end
  m = fbm_entry_memory(entry);
  fbm_entries[m].push_back(entry);
  fbm_entry_cycle[m].push_back(cycle);
endfunction

// PINS
// Pin words are recorded from the configuration write on. While the segment
// shifts and just after its update they are unspecified, so quiet is set then.
bit fbm_pin_capture = 1'b0;
bit fbm_pin_quiet = 1'b0;
bus_word_t fbm_pin_words[$];

always @(posedge clk) begin : fbm_pin_monitor
  if (fbm_pin_capture && !fbm_pin_quiet && i_rst_n === 1'b1 && !reset_before) begin
    if (o_tbus_valid === 1'b1) begin
      fbm_pin_words.push_back('{bus_cycle, o_tbus_data});
    end else if (o_tbus_valid !== 1'b0 || o_tbus_data !== '0) begin
      fbm_error($sformatf("cycle %0d: o_tbus_valid %b o_tbus_data %h between entries", bus_cycle,
                          o_tbus_valid, o_tbus_data));
    end
  end
end

// Frames the recorded words in groups of eight, each in eight consecutive
// cycles with the sync field in word 0. With whole set, a partial entry at
// the end is an error.
function automatic void fbm_frame_pins(bit whole); /*verilator no_inline_task*/
  fbm_entry_t entry;
  int count = fbm_pin_words.size();
  if (whole && count % FBM_PIN_WORDS != 0) begin
    fbm_error($sformatf("%0d words on the pins, not a whole number of entries", count));
  end
  for (int i = 0; i + FBM_PIN_WORDS <= count; i += FBM_PIN_WORDS) begin
    for (int k = 0; k < FBM_PIN_WORDS; k++) begin
      entry[16*k+:16] = fbm_pin_words[i+k].data;
      if (fbm_pin_words[i+k].cycle != fbm_pin_words[i].cycle + k) begin
        fbm_error($sformatf("pin entry %0d: word %0d in cycle %0d, word 0 in cycle %0d",
                            i / FBM_PIN_WORDS, k, fbm_pin_words[i+k].cycle,
                            fbm_pin_words[i].cycle));
      end
    end
    fbm_take(entry, fbm_pin_words[i+FBM_PIN_WORDS-1].cycle,
             $sformatf("pin entry %0d (cycle %0d)", i / FBM_PIN_WORDS, fbm_pin_words[i].cycle));
  end
endfunction

// The net library's checks of the returned stream are off while entries may
// reach the pins.
function automatic void fbm_pins_begin(); /*verilator no_inline_task*/
  bus_check = 1'b0;
  node_check = 1'b0;
  fbm_errors = 0;
  fbm_clear_got();
  fbm_pin_words.delete();
  fbm_pin_capture = 1'b1;
endfunction

function automatic void fbm_pins_end(bit whole); /*verilator no_inline_task*/
  fbm_pin_capture = 1'b0;
  fbm_frame_pins(whole);
endfunction

// BUFFER
// Reads count entries from the buffer and checks that the next one was not
// written.
function automatic void fbm_read_buffer(logic [31:0] base, int count); /*verilator no_inline_task*/
  fbm_entry_t entry;
  logic [31:0] addr;
  for (int k = 0; k < count; k++) begin
    for (int b = 0; b < FBM_BEATS; b++) begin
      addr = base + 32'(FBM_ENTRY_BYTES * k + 4 * b);
      if (!u_axi_mem.word_written(addr)) fbm_error($sformatf("buffer word %h not written", addr));
      entry[32*b+:32] = u_axi_mem.read_word(addr);
    end
    fbm_take(entry, k, $sformatf("buffer entry %0d at %h", k, base + 32'(FBM_ENTRY_BYTES * k)));
  end
  addr = base + 32'(FBM_ENTRY_BYTES * count);
  if (u_axi_mem.word_written(addr)) fbm_error($sformatf("buffer entry %0d at %h written", count, addr));
endfunction

// COMPARISON
// Each memory's entries against the model's, in order. With exact, every model
// entry of the controllers in mask must be there, otherwise the entries of
// each memory are the start of the model's. Memories of other controllers
// have none. Returns the number of entries.
function automatic int fbm_compare(int mask, bit exact); /*verilator no_inline_task*/
  int total = 0;
  for (int m = 0; m < MEMORIES; m++) begin
    int expected = march_entry_count(m);
    int shown = 0;
    if (!mask[m/SLOTS_PER_CONTROLLER]) begin
      if (fbm_entries[m].size() != 0) begin
        fbm_error($sformatf("memory %0d: %0d entries, its controller is not diagnosed", m,
                            fbm_entries[m].size()));
      end
      continue;
    end
    if ((exact && fbm_entries[m].size() != expected) || fbm_entries[m].size() > expected) begin
      fbm_error($sformatf("memory %0d: %0d entries, the model gives %0d", m, fbm_entries[m].size(),
                          expected));
    end
    for (int i = 0; i < fbm_entries[m].size() && i < expected && shown < 5; i++) begin
      fbm_entry_t model = fbm_model_entry(m, i);
      if (fbm_entries[m][i] !== model) begin
        fbm_error($sformatf("memory %0d entry %0d is %s, expected %s", m, i,
                            fbm_entry_text(fbm_entries[m][i]), fbm_entry_text(model)));
        shown++;
      end
    end
    total += fbm_entries[m].size();
    if (expected > 0) $display("memory %0d: %0d entries, model %0d", m, fbm_entries[m].size(), expected);
  end
  return total;
endfunction

// SETUP ACCESS
function automatic logic [1023:0] fbm_config_value(int diagnose, bit target, int limit); /*verilator no_inline_task*/
  logic [1023:0] value = '0;
  value[2:0]  = 3'(diagnose);
  value[3]    = target;
  value[19:4] = 16'(limit);
  return value;
endfunction

// Writes the configuration, which starts a diagnosis run, and checks that the
// status segment then shows an empty unit with both counts 0.
task automatic fbm_config_write(input int diagnose, input bit target, input int limit); /*verilator no_inline_task*/
  int slots[$];
  int none[$];
  logic [1023:0] status;
  slots.push_back(FBM_CONFIG_SLOT);
  slots.push_back(FBM_STATUS_SLOT);
  fbm_pin_quiet = 1'b1;
  mem_open(slots);
  mem_seg_write(FBM_CONFIG_SLOT, fbm_config_value(diagnose, target, limit));
  mem_seg_read(FBM_STATUS_SLOT, status);
  mem_open(none);
  wait_cycles(4);
  fbm_pin_quiet = 1'b0;
  if (status[FBM_EMPTY] !== 1'b1 || fbm_uploaded(status) != 0 || fbm_dropped(status) != 0) begin
    tb_error($sformatf("fail-bitmap status after the configuration write: empty %b uploaded %0d dropped %0d",
                       status[FBM_EMPTY], fbm_uploaded(status), fbm_dropped(status)));
  end
endtask

task automatic fbm_read_status(output logic [1023:0] status); /*verilator no_inline_task*/
  int slots[$];
  int none[$];
  slots.push_back(FBM_STATUS_SLOT);
  mem_open(slots);
  mem_seg_read(FBM_STATUS_SLOT, status);
  mem_open(none);
endtask

task automatic fbm_expect_status(input int uploaded, input int dropped, input string step); /*verilator no_inline_task*/
  logic [1023:0] status;
  fbm_read_status(status);
  $display("%s: fail-bitmap status empty %b uploaded %0d dropped %0d", step, status[FBM_EMPTY],
           fbm_uploaded(status), fbm_dropped(status));
  if (status[FBM_EMPTY] !== 1'b1 || fbm_uploaded(status) != uploaded ||
      fbm_dropped(status) != dropped) begin
    tb_error($sformatf("%s: fail-bitmap status empty %b uploaded %0d dropped %0d, expected 1 %0d %0d",
                       step, status[FBM_EMPTY], fbm_uploaded(status), fbm_dropped(status), uploaded,
                       dropped));
  end
endtask

// DIAGNOSIS WRITER
logic [31:0] fbm_base;
int fbm_size;

task automatic fbm_axi_prepare(input int latency_max = 16, input int ready_percent = 70); /*verilator no_inline_task*/
  u_axi_mem.clear();
  u_axi_mem.set_random(latency_max, ready_percent);
  u_axi_mem.checking = 1'b1;
endtask

// Clears the counts, then sets base and size with the writer disabled, as
// software must, and enables it.
task automatic fbm_writer(input logic [31:0] base, input int size, input bit enable); /*verilator no_inline_task*/
  fbm_base = base;
  fbm_size = size;
  u_axi_mem.set_buffer_window(base, base + 32'(FBM_ENTRY_BYTES * size));
  reg_write("FBM_CTRL", reg_put("FBM_CTRL.enable", 1));
  reg_write("FBM_CTRL", 0);
  reg_write("FBM_BASE", base);
  reg_write("FBM_SIZE", size);
  reg_write("FBM_CTRL", reg_put("FBM_CTRL.enable", enable));
endtask

task automatic fbm_expect_writer(input int written, input int dropped, input bit overflow,
                                 input bit error, input bit enable, input string step); /*verilator no_inline_task*/
  logic [31:0] status;
  logic [31:0] word;
  reg_read("FBM_WRITTEN", word);
  if (reg_get(word, "FBM_WRITTEN.entries") != written) begin
    tb_error($sformatf("%s: FBM_WRITTEN %h, expected %0d", step, word, written));
  end
  reg_read("FBM_DROPPED", word);
  if (reg_get(word, "FBM_DROPPED.entries") != dropped) begin
    tb_error($sformatf("%s: FBM_DROPPED %h, expected %0d", step, word, dropped));
  end
  reg_read("FBM_CTRL", word);
  if (reg_get(word, "FBM_CTRL.enable") != enable) begin
    tb_error($sformatf("%s: FBM_CTRL %h, expected enable %0d", step, word, enable));
  end
  reg_read("FBM_STATUS", status);
  if (reg_get(status, "FBM_STATUS.overflow") != overflow ||
      reg_get(status, "FBM_STATUS.error") != error || reg_get(status, "FBM_STATUS.busy") != 0 ||
      reg_get(status, "FBM_STATUS.empty") != 1) begin
    tb_error($sformatf("%s: FBM_STATUS %h, expected overflow %0d error %0d, not busy, empty", step,
                       status, overflow, error));
  end
  $display("%s: %0d entries written, %0d dropped", step, written, dropped);
endtask

// WRITER BURSTS
// Every write burst from its address handshake to its response, in order,
// with those into the buffer window marked as entries. The writer keeps at
// most one entry in flight, so a buffer address offered while an entry burst
// still waits for its response is an error. The responses of the entry bursts
// are what FBM_WRITTEN must follow.
localparam int FBM_COUNT_LAG = 4;  // cycles from a response to its count on APB

bit fbm_burst_entry[$];
int fbm_entry_open = 0;  // entry bursts between address and response
bit fbm_burst_reported = 1'b0;
longint fbm_entry_okay_cycle[$];

always @(posedge clk) begin : fbm_writer_monitor
  if (i_rst_n !== 1'b1) begin
    fbm_burst_entry.delete();
    fbm_entry_open = 0;
    fbm_burst_reported = 1'b0;
  end else begin
    if (i_axi_bvalid === 1'b1 && o_axi_bready === 1'b1) begin
      if (fbm_burst_entry.size() == 0) begin
        fbm_error($sformatf("cycle %0d: write response with no burst open", bus_cycle));
      end else begin
        if (fbm_burst_entry[0]) begin
          fbm_entry_open--;
          if (i_axi_bresp == 2'b00) fbm_entry_okay_cycle.push_back(bus_cycle);
        end
        void'(fbm_burst_entry.pop_front());
      end
    end
    if (o_axi_awvalid === 1'b1 && u_axi_mem.in_buffer(o_axi_awaddr, int'(o_axi_awlen))) begin
      if (fbm_entry_open != 0 && !fbm_burst_reported) begin
        fbm_error($sformatf("cycle %0d: entry burst at %h offered before the last one's response",
                            bus_cycle, o_axi_awaddr));
        fbm_burst_reported = 1'b1;
      end
    end
    if (o_axi_awvalid === 1'b1 && i_axi_awready === 1'b1) begin
      fbm_burst_entry.push_back(u_axi_mem.in_buffer(o_axi_awaddr, int'(o_axi_awlen)));
      if (fbm_burst_entry[$]) fbm_entry_open++;
      fbm_burst_reported = 1'b0;
    end
  end
end

// FBM_WRITTEN as read in a cycle: never ahead of the OKAY responses to the
// entry bursts before it, and behind them by at most FBM_COUNT_LAG cycles
function automatic void fbm_check_written(int written, longint cycle, string step); /*verilator no_inline_task*/
  int answered = 0;
  int settled = 0;
  foreach (fbm_entry_okay_cycle[i]) begin
    if (fbm_entry_okay_cycle[i] <= cycle) answered++;
    if (fbm_entry_okay_cycle[i] <= cycle - FBM_COUNT_LAG) settled++;
  end
  if (written > answered || written < settled) begin
    fbm_error($sformatf("%s: FBM_WRITTEN %0d in cycle %0d, %0d entry bursts answered by then, %0d by %0d cycles before",
                        step, written, cycle, answered, settled, FBM_COUNT_LAG));
  end
endfunction

// RUNS WITH ANALYSIS
// Predicts controller c's run and gives the analysis model its records, for a
// start that follows at once.
task automatic fbm_predict(input int c); /*verilator no_inline_task*/
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
    int m = SLOTS_PER_CONTROLLER * c + j;
    if (shk_tb.plan_enable[m]) bira_model_start(c, j, longint'(repair_value[m]));
  end
  if (march_run(c) < 0) tb_error($sformatf("March simulator refused controller %0d's run", c));
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
    int m = SLOTS_PER_CONTROLLER * c + j;
    mem_model_clear_log(m);
    for (int i = 0; i < march_record_count(m); i++) bira_model_record(c, march_record(m, i));
  end
  net_chain_locked = 1'b1;
endtask

// Starts every controller in mask in one Update-DR, so that they run in step.
task automatic fbm_start_together(input int mask); /*verilator no_inline_task*/
  int slots[$];
  seg_array_t wvalues;
  seg_array_t rvalues;
  repair_sync();
  for (int c = 0; c < CONTROLLERS; c++) begin
    if (!mask[c]) continue;
    fbm_predict(c);
    slots.push_back(ctrl_status_slot(c));
  end
  mem_open(slots);
  wvalues = net_shift_back_values();
  for (int c = 0; c < CONTROLLERS; c++) begin
    if (mask[c]) wvalues[ctrl_status_slot(c)] = 1024'(1) << shk_tb.CTRL_START;
  end
  mem_rw_all(wvalues, rvalues);
endtask

// The analysis results of every controller in mask against the model
task automatic fbm_finish_together(input int mask); /*verilator no_inline_task*/
  for (int c = 0; c < CONTROLLERS; c++) if (mask[c]) repair_finish(c);
  for (int c = 0; c < CONTROLLERS; c++) if (mask[c]) bira_check(c);
endtask

// TIMING
// First and last access cycle of memory m in its log
task automatic fbm_span(input int m, output longint first, output longint last); /*verilator no_inline_task*/
  longint cycles[$];
  pause_cycles(m, cycles);
  first = cycles.size() > 0 ? cycles[0] : -1;
  last  = cycles.size() > 0 ? cycles[$] : -1;
endtask

// Longest stop of memory m's accesses beyond the gaps of the quiet run that
// pause_take_quiet recorded
task automatic fbm_longest_pause(input int m, output longint longest); /*verilator no_inline_task*/
  longint cycles[$];
  pause_cycles(m, cycles);
  longest = 0;
  if (cycles.size() - 1 != pause_quiet_gap.size()) begin
    tb_error($sformatf("memory %0d: %0d accesses, %0d in the quiet run", m, cycles.size(),
                       pause_quiet_gap.size() + 1));
    return;
  end
  for (int i = 0; i + 1 < cycles.size(); i++) begin
    longint extra = cycles[i+1] - cycles[i] - pause_quiet_gap[i];
    if (extra > longest) longest = extra;
  end
endtask

// Longest wait of a failing read's record for its entry register, for memory m
// at read latency 1 alone in its group. A read stays at compare until the next
// access issues, and its record can be taken from the cycle after that. A stop
// behind a read ends when the record of the latest failing read before it is
// taken, so where a write follows the failing read the stop is one cycle
// shorter than the wait. A stop behind a write or before any failing read is
// an error, because no waiting record can cause it.
task automatic fbm_longest_wait(input int m, output longint longest); /*verilator no_inline_task*/
  longint cycles[$];
  longint waited;
  int failed = -1;
  int stray = 0;
  pause_cycles(m, cycles);
  longest = 0;
  if (cycles.size() != march_access_count(m) || cycles.size() - 1 != pause_quiet_gap.size()) begin
    tb_error($sformatf("memory %0d: %0d accesses, %0d in the model and %0d in the quiet run", m,
                       cycles.size(), march_access_count(m), pause_quiet_gap.size() + 1));
    return;
  end
  for (int k = 1; k < cycles.size(); k++) begin
    if (k >= 2 && !march_access_write(m, k - 2) && march_access_fail(m, k - 2) != 0) failed = k - 2;
    if (cycles[k] - cycles[k-1] == pause_quiet_gap[k-1]) continue;
    if (failed < 0 || march_access_write(m, k - 1)) begin
      if (stray < 5) begin
        tb_error($sformatf("memory %0d: access %0d in cycle %0d, %0d cycles after a %s, with no record waiting",
                           m, k, cycles[k], cycles[k] - cycles[k-1],
                           march_access_write(m, k - 1) ? "write" : "read"));
      end
      stray++;
      continue;
    end
    waited = cycles[k] - cycles[failed+1] - 1;
    if (waited > longest) longest = waited;
  end
endtask
