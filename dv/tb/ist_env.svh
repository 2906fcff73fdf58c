// APB driver, register map from the C header, and sequencer program helpers.

// REGISTER MAP
// Offsets and field positions come from include/shk_regs.h through the C
// file, so the tests and the header cannot drift apart. A name the header
// does not give returns -1.
import "DPI-C" function int regs_offset(
  input string name,
  input int index
);
import "DPI-C" function int regs_field_lsb(input string name);
import "DPI-C" function int regs_field_width(input string name);
import "DPI-C" function int regs_key();

function automatic logic [11:0] reg_addr(string name, int index = 0); /*verilator no_inline_task*/
  int offset;
  offset = regs_offset(name, index);
  if (offset < 0) begin
    tb_error($sformatf("register %s[%0d] is not in the header", name, index));
    return 12'hFFC;
  end
  return 12'(offset);
endfunction

// Field value within a register word, by the header's position and width
function automatic logic [31:0] reg_get(logic [31:0] word, string field); /*verilator no_inline_task*/
  int lsb;
  int width;
  lsb   = regs_field_lsb(field);
  width = regs_field_width(field);
  if (lsb < 0 || width <= 0) begin
    tb_error($sformatf("field %s is not in the header", field));
    return 'x;
  end
  return (word >> lsb) & ((64'd1 << width) - 1);
endfunction

function automatic logic [31:0] reg_put(string field, logic [31:0] value); /*verilator no_inline_task*/
  int lsb;
  int width;
  lsb   = regs_field_lsb(field);
  width = regs_field_width(field);
  if (lsb < 0 || width <= 0) begin
    tb_error($sformatf("field %s is not in the header", field));
    return '0;
  end
  return 32'((64'(value) & ((64'd1 << width) - 1)) << lsb);
endfunction

// APB DRIVER
// Signals change at the falling edge, as every other pin of the testbench,
// and a monitor takes pready, prdata and pslverr at the rising edge that
// ends the access cycle.
int apb_idle_cycles = 0;  // idle cycles before each transfer
int apb_timeout = 4000;  // cycles in the access phase before the driver gives up
bit apb_random_side = 1'b0;  // random pstrb on writes and random pprot
time apb_end_time = -1;
longint apb_done_cycle = -1;  // access cycle of the last completed transfer
bit apb_completed = 1'b0;
logic [31:0] apb_sampled_rdata;
logic apb_sampled_slverr;

always @(posedge clk) begin : apb_monitor
  if (i_apb_psel && i_apb_penable && o_apb_pready === 1'b1 && !apb_completed) begin
    apb_completed = 1'b1;
    apb_sampled_rdata = o_apb_prdata;
    apb_sampled_slverr = o_apb_pslverr;
    apb_done_cycle = bus_cycle;
  end
end

// access_cycle places the access phase in a given cycle, or -1 for the next free one.
task automatic apb_transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            input longint access_cycle, output logic [31:0] rdata,
                            output logic slverr); /*verilator no_inline_task*/
  int waited;
  if (access_cycle >= 0) begin
    @(negedge clk);
    while (bus_cycle < access_cycle - 1) @(negedge clk);
    if (bus_cycle != access_cycle - 1) begin
      tb_error($sformatf("APB access in cycle %0d is late", access_cycle));
    end
  end else begin
    if ($time != apb_end_time) @(negedge clk);
    repeat (apb_idle_cycles) @(negedge clk);
  end

  // setup phase
  i_apb_psel = 1'b1;
  i_apb_penable = 1'b0;
  i_apb_pwrite = write;
  i_apb_paddr = addr;
  i_apb_pwdata = write ? wdata : 32'($urandom());
  i_apb_pstrb = !write ? 4'h0 : apb_random_side ? 4'($urandom()) : 4'hF;
  i_apb_pprot = apb_random_side ? 3'($urandom()) : 3'b000;
  @(negedge clk);

  // access phase
  i_apb_penable = 1'b1;
  apb_completed = 1'b0;
  waited = 0;
  do begin
    @(negedge clk);
    waited++;
  end while (!apb_completed && waited < apb_timeout);
  rdata  = apb_sampled_rdata;
  slverr = apb_sampled_slverr;
  if (!apb_completed) begin
    tb_error($sformatf(
             "APB %s of %h: no pready in %0d cycles", write ? "write" : "read", addr, waited));
    slverr = 1'bx;
  end
  i_apb_psel = 1'b0;
  i_apb_penable = 1'b0;
  apb_end_time = $time;
endtask

task automatic apb_write(input logic [11:0] addr, input logic [31:0] data, output logic slverr); /*verilator no_inline_task*/
  logic [31:0] rdata;
  apb_transfer(1'b1, addr, data, -1, rdata, slverr);
endtask

task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output logic slverr); /*verilator no_inline_task*/
  apb_transfer(1'b0, addr, '0, -1, data, slverr);
endtask

// Accesses that must not fail
task automatic reg_write(input string name, input logic [31:0] data, input int index = 0); /*verilator no_inline_task*/
  logic slverr;
  apb_write(reg_addr(name, index), data, slverr);
  if (slverr !== 1'b0) tb_error($sformatf("write of %s[%0d]: pslverr %b", name, index, slverr));
endtask

task automatic reg_read(input string name, output logic [31:0] data, input int index = 0); /*verilator no_inline_task*/
  logic slverr;
  apb_read(reg_addr(name, index), data, slverr);
  if (slverr !== 1'b0) tb_error($sformatf("read of %s[%0d]: pslverr %b", name, index, slverr));
  if ($isunknown(data)) tb_error($sformatf("read of %s[%0d]: %h", name, index, data));
endtask

task automatic reg_expect(input string name, input logic [31:0] expected, input int index = 0,
                          input logic [31:0] care = '1); /*verilator no_inline_task*/
  logic [31:0] data;
  reg_read(name, data, index);
  if (((data ^ expected) & care) !== '0) begin
    tb_error($sformatf(
             "%s[%0d] reads %h, expected %h (compared bits %h)", name, index, data, expected, care
             ));
  end
endtask

// PROGRAM BUILDING
localparam logic [3:0] CMD_END = 4'd0;
localparam logic [3:0] CMD_SCAN = 4'd1;
localparam logic [3:0] CMD_PLAY = 4'd2;
localparam logic [3:0] CMD_WAIT = 4'd3;
localparam logic [3:0] CMD_WAIT_DONE = 4'd4;
localparam int SCAN_MAX_BITS = 4096;
localparam int FETCH_AHEAD_BYTES = 128;

typedef struct {
  int first_word;  // first recorded data word of the scan
  int bits;  // shifts
  int length;  // path length at its Capture-DR
  logic [NET_MARKER_BITS-1:0] marker;  // bits shifted in first, out after the path
  bit open[NUM_SLOTS];  // SIBs at its Capture-DR
  seg_value_t expected[NUM_SLOTS];  // configuration segments as captured
} ist_scan_t;

logic [31:0] ist_program[$];
int ist_recorded_words;
ist_scan_t ist_scans[$];
bit ist_open[NUM_SLOTS];  // SIBs as the program leaves them

function automatic void ist_program_reset(); /*verilator no_inline_task*/
  ist_program.delete();
  ist_scans.delete();
  ist_recorded_words = 0;
  foreach (ist_open[s]) ist_open[s] = 1'b0;
endfunction

// Each put returns the word index of the command header.
function automatic int ist_put_word(logic [31:0] word); /*verilator no_inline_task*/
  ist_program.push_back(word);
  return ist_program.size() - 1;
endfunction

function automatic int ist_put_end(); /*verilator no_inline_task*/
  return ist_put_word({CMD_END, 28'd0});
endfunction

function automatic int ist_put_wait(int cycles); /*verilator no_inline_task*/
  return ist_put_word({CMD_WAIT, 28'(cycles)});
endfunction

function automatic int ist_put_wait_done(int mask, int timeout); /*verilator no_inline_task*/
  return ist_put_word({CMD_WAIT_DONE, 1'b0, 3'(mask), 24'(timeout)});
endfunction

function automatic int ist_put_scan_bits(logic [SCAN_MAX_BITS-1:0] bits, int n, bit record); /*verilator no_inline_task*/
  int header;
  header = ist_put_word({CMD_SCAN, record, 11'd0, 16'(n)});
  for (int w = 0; w < (n + 31) / 32; w++) void'(ist_put_word(bits[32*w+:32]));
  if (record) ist_recorded_words += (n + 31) / 32;
  return header;
endfunction

// Bus word 2k is the low half of payload word k. An odd count leaves
// random padding in the last high half.
function automatic int ist_put_play(logic [BUS_WIDTH-1:0] words[$]); /*verilator no_inline_task*/
  int header;
  logic [31:0] payload;
  header = ist_put_word({CMD_PLAY, 4'd0, 24'(words.size())});
  for (int k = 0; k < (words.size() + 1) / 2; k++) begin
    payload[15:0]  = words[2*k];
    payload[31:16] = 2 * k + 1 < words.size() ? words[2*k+1] : 16'($urandom());
    void'(ist_put_word(payload));
  end
  return header;
endfunction

// One SCAN over the path the program has opened, built like the TAP
// library's scans: open segments take wvalues, every SIB takes new_open, and
// marker bits shifted in first must leave right after the path. The setup
// model follows the configuration writes at once. Returns the index of the
// scan in ist_scans, or -1 without record.
function automatic int ist_put_scan(seg_array_t wvalues, slot_flags_t new_open, bit record); /*verilator no_inline_task*/
  logic [SCAN_MAX_BITS-1:0] image;
  logic [SCAN_MAX_BITS-1:0] bits;
  ist_scan_t scan;
  int position;
  int width;

  image = '0;
  position = 0;
  for (int s = 0; s < NUM_SLOTS; s++) begin
    scan.open[s] = ist_open[s];
    scan.expected[s] = 'x;
    image[position] = new_open[s];
    position++;
    if (ist_open[s]) begin
      width = seg_width(s);
      if (seg_is_config(s)) scan.expected[s] = seg_expected(s);
      for (int b = 0; b < width; b++) image[position+b] = wvalues[s][b];
      position += width;
    end
  end
  scan.length = position;
  scan.marker = NET_MARKER_BITS'($urandom());
  scan.bits = position + NET_MARKER_BITS;
  scan.first_word = ist_recorded_words;
  bits = (image << NET_MARKER_BITS) | SCAN_MAX_BITS'(scan.marker);
  void'(ist_put_scan_bits(bits, scan.bits, record));

  for (int s = 0; s < NUM_SLOTS; s++) begin
    if (ist_open[s] && seg_is_config(s)) net_model_set(s, wvalues[s]);
  end
  for (int s = 0; s < NUM_SLOTS; s++) ist_open[s] = new_open[s] && s != CHAIN_SLOT;
  if (!record) return -1;
  ist_scans.push_back(scan);
  return ist_scans.size() - 1;
endfunction

// Opens exactly the listed slots, shifting every open configuration segment
// back unchanged.
function automatic int ist_put_open(int slots[$], bit record); /*verilator no_inline_task*/
  slot_flags_t new_open;
  foreach (new_open[s]) new_open[s] = 1'b0;
  foreach (slots[i]) new_open[slots[i]] = 1'b1;
  return ist_put_scan(net_shift_back_values(), new_open, record);
endfunction

// A scan that leaves the SIBs as they are
function automatic int ist_put_access(seg_array_t wvalues, bit record); /*verilator no_inline_task*/
  slot_flags_t keep;
  foreach (keep[s]) keep[s] = ist_open[s];
  return ist_put_scan(wvalues, keep, record);
endfunction

function automatic slot_flags_t ist_flags(int slots[$]); /*verilator no_inline_task*/
  slot_flags_t flags;
  foreach (flags[s]) flags[s] = 1'b0;
  foreach (slots[i]) flags[slots[i]] = 1'b1;
  return flags;
endfunction

// RUNNING
logic [31:0] ist_prog_addr = 32'h0001_0000;
logic [31:0] ist_result_addr = 32'h0002_0000;
longint ist_start_cycle;
longint ist_done_cycle;

// Writes the program into system memory and sets the address windows that
// the fetches and the result writes must keep to.
function automatic void ist_load(logic [31:0] prog_addr, logic [31:0] result_addr,
                                 int result_words = -1); /*verilator no_inline_task*/
  longint prog_end;
  longint limit;
  ist_prog_addr   = prog_addr;
  ist_result_addr = result_addr;
  foreach (ist_program[i]) u_axi_mem.write_word(prog_addr + 32'(4 * i), ist_program[i]);
  prog_end = longint'(prog_addr) + 4 * ist_program.size();
  limit = prog_end + FETCH_AHEAD_BYTES;
  if (limit > (((prog_end - 1) | 64'hFFF) + 1)) limit = ((prog_end - 1) | 64'hFFF) + 1;
  u_axi_mem.set_read_window(prog_addr, 32'(limit));
  if (result_words < 0) result_words = 2 + ist_recorded_words;
  u_axi_mem.set_write_window(result_addr, result_addr + 32'(4 * result_words));
  u_axi_mem.forget_words(result_addr, result_words);
endfunction

task automatic ist_start(); /*verilator no_inline_task*/
  reg_write("IST_PROG_ADDR", ist_prog_addr);
  reg_write("IST_RESULT_ADDR", ist_result_addr);
  reg_write("IST_CTRL", reg_put("IST_CTRL.start", 1));
  ist_start_cycle = apb_done_cycle;
endtask

// Polls IST_STATUS until the run is done. Returns 0 after the limit.
task automatic ist_wait(input int limit, output bit done); /*verilator no_inline_task*/
  logic [31:0] status;
  longint give_up;
  give_up = bus_cycle + limit;
  done = 1'b0;
  while (bus_cycle < give_up) begin
    reg_read("IST_STATUS", status);
    if (reg_get(status, "IST_STATUS.busy") == 0 && reg_get(status, "IST_STATUS.done") == 1) begin
      done = 1'b1;
      break;
    end
    wait_cycles(6);
  end
  ist_done_cycle = bus_cycle;
  if (!done) tb_error($sformatf("sequencer not done %0d cycles after its start", limit));
endtask

function automatic logic [31:0] ist_result_word(int index); /*verilator no_inline_task*/
  return u_axi_mem.read_word(ist_result_addr + 32'(4 * index));
endfunction

function automatic logic [31:0] ist_command_addr(int index); /*verilator no_inline_task*/
  return ist_prog_addr + 32'(4 * index);
endfunction

// The end of a run: IST_STATUS, the result header, ist_done and the
// interrupt, which is then cleared. A write error may lose the header, so
// check_header is 0 for it.
task automatic ist_check_end(input int error, input int command, input int recorded,
                             input bit check_header = 1'b1); /*verilator no_inline_task*/
  logic [31:0] status;
  logic [31:0] word;
  logic [31:0] enable;
  logic [31:0] expected_addr;
  expected_addr = command < 0 ? ist_prog_addr : ist_command_addr(command);
  reg_read("IST_STATUS", status);
  if (reg_get(
          status, "IST_STATUS.busy"
      ) != 0 || reg_get(
          status, "IST_STATUS.done"
      ) != 1 || reg_get(
          status, "IST_STATUS.error"
      ) != error) begin
    tb_error($sformatf("IST_STATUS %h, expected done with error %0d", status, error));
  end
  if (check_header) begin
    word = ist_result_word(0);
    if (!u_axi_mem.word_written(ist_result_addr)) begin
      tb_error("result word 0 was not written");
    end else if (word[7:0] != 8'(error) || word[8] !== 1'b1 || word[31:16] != 16'(recorded) ||
                 word[15:9] !== '0) begin
      tb_error(
          $sformatf(
          "result word 0 is %h, expected error %0d, done, %0d recorded words", word, error, recorded
          ));
    end
    word = ist_result_word(1);
    if (!u_axi_mem.word_written(ist_result_addr + 4)) begin
      tb_error("result word 1 was not written");
    end else if (word !== expected_addr) begin
      tb_error($sformatf("result word 1 is %h, expected the command at %h", word, expected_addr));
    end
  end
  reg_read("IRQ_STATUS", word);
  reg_read("IRQ_ENABLE", enable);
  if (reg_get(word, "IRQ_STATUS.ist_done") != 1)
    tb_error($sformatf("IRQ_STATUS %h without ist_done", word));
  if (o_irq !== ((word & enable & 32'hF) != 0)) begin
    tb_error($sformatf("o_irq %b with IRQ_STATUS %h and IRQ_ENABLE %h", o_irq, word, enable));
  end
  reg_write("IRQ_STATUS", reg_put("IRQ_STATUS.ist_done", 1));
  reg_read("IRQ_STATUS", word);
  if (reg_get(word, "IRQ_STATUS.ist_done") != 0) tb_error("ist_done stays set after its W1C");
  wait_cycles(1);
  if (o_irq !== ((word & enable & 32'hF) != 0)) begin
    tb_error($sformatf("o_irq %b after the W1C, IRQ_STATUS %h IRQ_ENABLE %h", o_irq, word, enable));
  end
endtask

// RECORDED SCANS
function automatic logic ist_recorded_bit(int first_word, int bit_index); /*verilator no_inline_task*/
  logic [31:0] word;
  word = ist_result_word(2 + first_word + bit_index / 32);
  return word[bit_index%32];
endfunction

// Splits a recorded scan into its segments and checks the SIBs, the path
// length and every configuration segment captured.
function automatic void ist_scan_values(int index, output seg_array_t rvalues); /*verilator no_inline_task*/
  ist_scan_t scan;
  int position;
  int width;
  logic value;
  scan = ist_scans[index];
  position = 0;
  for (int s = 0; s < NUM_SLOTS; s++) begin
    rvalues[s] = 'x;
    value = ist_recorded_bit(scan.first_word, position);
    if (value !== scan.open[s]) begin
      tb_error($sformatf(
               "recorded scan %0d: SIB of slot %0d captured %b, expected %b",
               index,
               s,
               value,
               scan.open[s]
               ));
    end
    position++;
    if (scan.open[s]) begin
      width = seg_width(s);
      rvalues[s] = '0;
      for (int b = 0; b < width; b++)
      rvalues[s][b] = ist_recorded_bit(scan.first_word, position + b);
      position += width;
      if (seg_is_config(s) && rvalues[s] !== scan.expected[s]) begin
        tb_error($sformatf(
                 "recorded scan %0d: %s read %h, expected %h",
                 index,
                 seg_name(
                     s
                 ),
                 rvalues[s],
                 scan.expected[s]
                 ));
      end
    end
  end
  for (int k = 0; k < NET_MARKER_BITS; k++) begin
    if (ist_recorded_bit(scan.first_word, scan.length + k) !== scan.marker[k]) begin
      tb_error($sformatf("recorded scan %0d: path is not %0d bits long", index, scan.length));
      break;
    end
  end
endfunction

// CORE OUTPUT TRACE
// The sequencer's word timing is known only afterwards, so the core outputs
// are recorded and compared with the stream model once the run is over.
typedef struct packed {
  logic [NUM_NODES-1:0] scan_en;
  logic [NUM_NODES-1:0] shift_en;
  logic [NUM_NODES-1:0] request;
  logic [NUM_NODES-1:0][CHANNELS-1:0] scan_in;
} core_sample_t;

core_sample_t ist_trace[$];
longint ist_trace_first;
bit ist_tracing = 1'b0;

always @(posedge clk) begin : core_trace
  if (ist_tracing) begin
    if (ist_trace.size() == 0) ist_trace_first = bus_cycle;
    ist_trace.push_back({o_core_scan_en, o_core_shift_en, o_core_capture_req, o_core_scan_in});
  end
end

task automatic ist_trace_start(); /*verilator no_inline_task*/
  ist_trace.delete();
  bus_returned.delete();
  foreach (shifts_before[n]) shifts_before[n] = node_shifts[n];
  ist_tracing = 1'b1;
endtask

// Feeds the words that came back to the stream model, each at its pin cycle,
// then compares the trace, the shift and capture counts and the returned
// words with what was played.
task automatic ist_stream_check(input logic [BUS_WIDTH-1:0] played[$], input int latency); /*verilator no_inline_task*/
  longint first;
  longint last;
  int next;
  int warnings;
  int errors;
  longint expected;
  core_sample_t sample;
  longint cycle;

  ist_tracing = 1'b0;
  if (bus_returned.size() != played.size()) begin
    tb_error($sformatf("%0d bus words returned, %0d played", bus_returned.size(), played.size()));
  end
  foreach (bus_returned[i]) begin
    if (i < played.size() && bus_returned[i].data !== played[i]) begin
      tb_error($sformatf("returned word %0d is %h, played %h", i, bus_returned[i].data, played[i]));
      break;
    end
  end
  if (bus_returned.size() == 0) return;

  first = bus_returned[0].cycle - latency;
  last  = bus_returned[$].cycle - latency;
  stream_clear();
  next = 0;
  for (longint c = first; c <= last; c++) begin
    if (next < bus_returned.size() && bus_returned[next].cycle - latency == c) begin
      stream_add(c, 1, int'(bus_returned[next].data));
      next++;
    end else begin
      stream_add(c, 0, 0);
    end
  end
  warnings = stream_predict(0);
  if (warnings != 0) tb_error($sformatf("stream model: %0d warnings", warnings));

  errors = 0;
  foreach (ist_trace[i]) begin
    cycle  = ist_trace_first + i;
    sample = ist_trace[i];
    for (int n = 0; n < NUM_NODES && errors < BUS_ERROR_PRINTS; n++) begin
      expected = stream_expect_node(n, cycle);
      if ((expected[1:0] != 2'd2 && sample.scan_en[n] !== expected[0]) ||
          (expected[3:2] != 2'd2 && sample.request[n] !== expected[2]) ||
          sample.shift_en[n] !== expected[4] ||
          (expected[4] && sample.scan_in[n] !== expected[20:5])) begin
        errors++;
        tb_error($sformatf(
                 "cycle %0d: node %0d scan_en %b request %b shift %b scan_in %h, expected %0d %0d %b %h",
                 cycle,
                 n,
                 sample.scan_en[n],
                 sample.request[n],
                 sample.shift_en[n],
                 sample.scan_in[n],
                 expected[1:0],
                 expected[3:2],
                 expected[4],
                 expected[20:5]
                 ));
      end
    end
  end
  for (int n = 0; n < NUM_NODES; n++) begin
    if (node_shifts[n] - shifts_before[n] != stream_shift_count(n)) begin
      tb_error($sformatf(
               "node %0d shifted %0d times, expected %0d",
               n,
               node_shifts[n] - shifts_before[n],
               stream_shift_count(
                   n
               )
               ));
    end
    if (core_collision(n)) tb_error($sformatf("node %0d shifted in a capture cycle", n));
    if (core_captures(n) != stream_core_captures(n)) begin
      tb_error(
          $sformatf(
          "core %0d captured %0d times, expected %0d", n, core_captures(n), stream_core_captures(n)
          ));
    end
  end
endtask
