// Sequencer and register tests over the AXI memory model and the APB driver.

// COMMON SETUP
localparam int IST_WAIT_LIMIT = 200_000;

bit apb_reset_check = 1'b0;  // pready must be low in reset
longint rst_high_cycle = 0;  // first cycle of the last rise of i_rst_n
longint tck_rises[$];  // cycles in which a rising TCK is first sampled
logic tck_before = 1'b0;
logic irq_trace[$];  // o_irq from cycle irq_trace_first on
longint irq_trace_first;
bit irq_tracing = 1'b0;

always @(posedge clk) begin : ist_monitors
  if (apb_reset_check && !i_rst_n && reset_before && o_apb_pready === 1'b1) begin
    tb_error($sformatf("cycle %0d: o_apb_pready high in reset", bus_cycle));
  end
  if (i_rst_n && reset_before) rst_high_cycle = bus_cycle;
  if (i_tck && !tck_before) tck_rises.push_back(bus_cycle);
  tck_before = i_tck;
  if (irq_tracing) begin
    if (irq_trace.size() == 0) irq_trace_first = bus_cycle;
    irq_trace.push_back(o_irq);
  end
end

task automatic ist_prepare(int latency_max = 20, int ready_percent = 70); /*verilator no_inline_task*/
  u_axi_mem.clear();
  u_axi_mem.set_random(latency_max, ready_percent);
  u_axi_mem.checking = 1'b1;
  apb_reset_check = 1'b1;
  node_check = 1'b0;
  bus_check = 1'b0;
  ist_program_reset();
endtask

task automatic ist_finish_checks(); /*verilator no_inline_task*/
  if (u_axi_mem.protocol_errors != 0) begin
    tb_error($sformatf("%0d AXI protocol errors", u_axi_mem.protocol_errors));
  end
endtask

task automatic ist_run(input logic [31:0] prog_addr, input logic [31:0] result_addr); /*verilator no_inline_task*/
  bit done;
  ist_load(prog_addr, result_addr);
  ist_start();
  ist_wait(IST_WAIT_LIMIT, done);
endtask

function automatic seg_array_t zero_values(); /*verilator no_inline_task*/
  seg_array_t values;
  foreach (values[s]) values[s] = '0;
  return values;
endfunction

// Bus words that are never a control word, so idle nodes and the stream
// model ignore them
function automatic void idle_words(int count, output logic [BUS_WIDTH-1:0] words[$]); /*verilator no_inline_task*/
  logic [BUS_WIDTH-1:0] word;
  words.delete();
  repeat (count) begin
    do word = BUS_WIDTH'($urandom()); while (word[15:4] == CONTROL_SYNC);
    words.push_back(word);
  end
endfunction

function automatic bit returned_prefix(logic [BUS_WIDTH-1:0] played[$]); /*verilator no_inline_task*/
  if (bus_returned.size() > played.size()) return 1'b0;
  foreach (bus_returned[i]) if (bus_returned[i].data !== played[i]) return 1'b0;
  return 1'b1;
endfunction

// SIX-CORE STREAM
// The stream of the bus-efficiency test: nodes 0 to 5 with 16 channels at
// O = 32k, a mask slice before every pattern, S = P, and each clock
// controller within its response limit. Some expected bits are flipped so
// that nodes fail.
task automatic six_core_stream(input int patterns, input int slices, input int flips,
                               output logic [BUS_WIDTH-1:0] played[$]); /*verilator no_inline_task*/
  int lengths[CHANNELS];
  net_deselect_all();
  net_geometry(12, 6, slices);
  for (int k = 0; k < 6; k++) begin
    net_node(k, 1'b1, 16, 32 * k, 16 * k, slices, 7 + 2 * k);
    foreach (lengths[ch]) lengths[ch] = $urandom_range(slices, 1);
    core_setup(k, lengths, $urandom(), $urandom_range(7 + 2 * k, 1), $urandom_range(4, 1));
  end
  stream_set_global(geo_words, geo_mask_words, geo_slices);
  for (int n = 0; n < NUM_NODES; n++) model_node_written(n);
  stream_forget();

  stream_reset_words();
  put_control(OP_START, 1'b1);
  for (int p = 0; p < patterns; p++) begin
    put_mask_slice();
    put_data_slices();
    if (p == patterns - 1) put_control(OP_END, 1'b0);
    else put_control(OP_CAPTURE, 1'b1);
  end
  stream_spread(0);
  stream_fill_expected();
  repeat (flips) begin
    flip_expected($urandom_range(5), $urandom_range(slice_word.size() - 1), $urandom_range(15));
  end
  played.delete();
  foreach (bus_stream[i]) played.push_back(bus_stream[i].data);
endtask

// The sequencer opens and writes the global and node segments, plays the
// stream and reads every node's status into the result block right after
// the PLAY. Returns the measured play rate in bus words per cycle.
task automatic ist_play_six_cores(input int patterns, output real rate); /*verilator no_inline_task*/
  logic [BUS_WIDTH-1:0] played[$];
  seg_array_t wvalues;
  seg_array_t rvalues;
  logic [STATUS_BITS-1:0] status;
  logic [STATUS_BITS-1:0] expected;
  logic [31:0] node_status;
  int status_slots[$];
  int closed_scan;
  int write_scan;
  int status_scan;
  int end_command;
  longint span;

  six_core_stream(patterns, 12, 24, played);
  for (int k = 0; k < 6; k++) status_slots.push_back(2 + 2 * k);

  closed_scan = ist_put_open('{GLOBAL_SLOT, 1, 3, 5, 7, 9, 11}, 1'b1);
  wvalues = net_shift_back_values();
  wvalues[GLOBAL_SLOT] = global_value();
  for (int k = 0; k < 6; k++) wvalues[1+2*k] = node_value(k);
  write_scan = ist_put_scan(wvalues, ist_flags(status_slots), 1'b1);
  void'(ist_put_play(played));
  status_scan = ist_put_access(zero_values(), 1'b1);
  end_command = ist_put_end();

  ist_trace_start();
  ist_run(32'h0004_0F00, 32'h0008_0000);
  ist_stream_check(played, stream_latency());
  ist_check_end(0, end_command, ist_recorded_words);

  ist_scan_values(closed_scan, rvalues);
  ist_scan_values(write_scan, rvalues);
  ist_scan_values(status_scan, rvalues);
  for (int k = 0; k < 6; k++) begin
    status   = rvalues[2+2*k][STATUS_BITS-1:0];
    expected = STATUS_BITS'(stream_status(k));
    $display("node %0d: %s", k, status_text(status));
    if (!status_matches(status, expected)) begin
      tb_error($sformatf(
               "node %0d status %s, expected %s", k, status_text(status), status_text(expected)));
    end
  end

  reg_read("NODE_STATUS", node_status);
  for (int n = 0; n < NUM_NODES; n++) begin
    expected = STATUS_BITS'(stream_status(n));
    if (((reg_get(
            node_status, "NODE_STATUS.fail"
        ) >> n) & 1) != expected[0] || ((reg_get(
            node_status, "NODE_STATUS.overrun"
        ) >> n) & 1) != expected[1] || ((reg_get(
            node_status, "NODE_STATUS.framing"
        ) >> n) & 1) != expected[2] || ((reg_get(
            node_status, "NODE_STATUS.split"
        ) >> n) & 1) != expected[STATUS_SPLIT]) begin
      tb_error($sformatf(
               "NODE_STATUS %h, node %0d expected %s", node_status, n, status_text(expected)));
    end
  end

  span = bus_returned.size() > 0 ? bus_returned[$].cycle - bus_returned[0].cycle + 1 : 1;
  rate = real'(bus_returned.size()) / real'(span);
  $display("played %0d bus words in %0d cycles", bus_returned.size(), span);
endtask

task automatic test_ist_play_stream(); /*verilator no_inline_task*/
  real rate;
  ist_prepare(24, 70);
  reg_write("IRQ_ENABLE", reg_put("IRQ_ENABLE.ist_done", 1));
  ist_play_six_cores(8, rate);
  ist_finish_checks();
endtask

// Read latency fixed at 16 without backpressure: PLAY keeps one word per cycle.
task automatic test_ist_play_rate(); /*verilator no_inline_task*/
  real rate;
  ist_prepare();
  u_axi_mem.set_fixed(16);
  ist_play_six_cores(16, rate);
  $display("METRIC ist_play_rate=%0.4f", rate);
  if (rate < 1.0) tb_error($sformatf("PLAY at read latency 16 gave %0.4f words per cycle", rate));
  ist_finish_checks();
endtask

// MARCH AND WAIT_DONE
// A March on controller 0 started by a SCAN and awaited with WAIT_DONE. A
// stuck cell gives a few fault records, which stay in the fail log and are
// then read and popped over APB. A second run waits for controller 1, which
// never ran, and times out.
task automatic test_ist_march_wait(); /*verilator no_inline_task*/
  seg_array_t wvalues;
  seg_array_t rvalues;
  logic [31:0] word;
  int status_scan;
  int wait_command;
  int end_command;
  int records;
  int timeout;
  logic [7:0] fail;

  mem_init();
  ist_prepare();
  reg_write("IRQ_ENABLE", reg_put("IRQ_ENABLE.ist_done", 1) | reg_put("IRQ_ENABLE.bist_done", 1));
  for (int m = 0; m < 4; m++) plan_enable[m] = 1'b1;
  mem_fault(2, FAULT_STUCK, 3, 5, 1);
  mem_configure(0);
  tap_ir(IR_BYPASS);
  if (march_run(0) < 0) tb_error("March simulator refused controller 0's run");
  for (int m = 0; m < 8; m++) mem_model_clear_log(m);
  records = march_record_count(2);
  if (records == 0 || records >= FIFO_DEPTH) tb_error($sformatf("%0d records planned", records));

  void'(ist_put_wait_done(0, 0));
  void'(ist_put_open('{ctrl_status_slot(0)}, 1'b0));
  wvalues = zero_values();
  wvalues[ctrl_status_slot(0)] = 1024'(1) << CTRL_START;
  void'(ist_put_access(wvalues, 1'b0));
  void'(ist_put_wait_done(1, 20_000));
  status_scan = ist_put_access(zero_values(), 1'b1);
  end_command = ist_put_end();
  ist_run(32'h0010_0000, 32'h0011_0000);
  ist_check_end(0, end_command, ist_recorded_words);

  // the controller status as the sequencer read it after WAIT_DONE
  ist_scan_values(status_scan, rvalues);
  fail = 8'b0000_0100;
  if (rvalues[ctrl_status_slot(
          0
      )][CTRL_BUSY] !== 1'b0 || rvalues[ctrl_status_slot(
          0
      )][CTRL_DONE] !== 1'b1 || ctrl_fail(
          rvalues[ctrl_status_slot(0)]
      ) !== fail) begin
    tb_error($sformatf("controller 0 status %h after WAIT_DONE", rvalues[ctrl_status_slot(0)]));
  end
  for (int m = 0; m < 8; m++) check_accesses(m);

  reg_read("BIST_STATUS", word, 0);
  if (reg_get(
          word, "BIST_STATUS.busy"
      ) != 0 || reg_get(
          word, "BIST_STATUS.done"
      ) != 1 || reg_get(
          word, "BIST_STATUS.fail"
      ) != fail || reg_get(
          word, "BIST_STATUS.refused"
      ) != 0 || reg_get(
          word, "BIST_STATUS.analysis_busy"
      ) != 0) begin
    tb_error($sformatf("BIST_STATUS[0] %h, expected done with fail %b", word, fail));
  end
  reg_read("IRQ_STATUS", word);
  if (reg_get(word, "IRQ_STATUS.bist_done") != 1) tb_error("bist_done not set after the March");
  if (o_irq !== 1'b1) tb_error("o_irq low with bist_done set and enabled");
  reg_write("IRQ_STATUS", reg_put("IRQ_STATUS.bist_done", 1));

  // the fail log over APB
  for (int i = 0; i < records; i++) begin
    reg_read("FAILLOG_HEAD", word, 0);
    if (reg_get(
            word, "FAILLOG_HEAD.valid"
        ) != 1 || reg_get(
            word, "FAILLOG_HEAD.count"
        ) != records - i || reg_get(
            word, "FAILLOG_HEAD.record"
        ) != 27'(march_record(
            2, i
        ))) begin
      tb_error($sformatf(
               "FAILLOG_HEAD[0] %h, expected %0d records with head %s",
               word,
               records - i,
               record_text(
                   27'(march_record(2, i))
               )
               ));
    end
    reg_write("FAILLOG_POP", reg_put("FAILLOG_POP.pop", 1), 0);
  end
  reg_expect("FAILLOG_HEAD", 0, 0);
  reg_write("FAILLOG_POP", reg_put("FAILLOG_POP.pop", 1), 0);
  reg_expect("FAILLOG_HEAD", 0, 0);

  // WAIT and a WAIT_DONE that times out
  ist_program_reset();
  void'(ist_put_wait(0));
  void'(ist_put_wait(100));
  void'(ist_put_wait_done(1, 0));
  timeout = 300;
  wait_command = ist_put_wait_done(3, timeout);
  void'(ist_put_end());
  ist_run(32'h0012_0000, 32'h0013_0000);
  ist_check_end(4, wait_command, 0);
  if (ist_done_cycle - ist_start_cycle < 100 + timeout) begin
    tb_error($sformatf(
             "the run with a %0d-cycle timeout ended after %0d cycles",
             timeout,
             ist_done_cycle - ist_start_cycle
             ));
  end
  ist_finish_checks();
endtask

// TAP PREEMPTION
// The sequencer opens SIBs and plays a long stream. The TAP takes the
// network in mid-burst, and its first scan must see the closed network.
task automatic test_ist_tap_preempt(); /*verilator no_inline_task*/
  logic [BUS_WIDTH-1:0] played[$];
  int play_command;
  longint update_cycle;
  bit done;

  ist_prepare(24, 80);
  idle_words(3000, played);
  void'(ist_put_open('{GLOBAL_SLOT, 2, 4, 40}, 1'b0));
  play_command = ist_put_play(played);
  void'(ist_put_end());
  ist_load(32'h0020_0FC0, 32'h0021_0000);
  bus_returned.delete();
  ist_start();
  wait (bus_returned.size() >= 200);

  tap_ir(IR_SETUP);
  update_cycle = tck_rises[$];
  net_close();
  ist_wait(IST_WAIT_LIMIT, done);
  ist_check_end(5, play_command, 0);
  if (!returned_prefix(played)) tb_error("the returned words are not the start of the PLAY");
  if (bus_returned.size() == played.size()) tb_error("the whole PLAY came out");
  if (bus_returned.size() > 0 && bus_returned[$].cycle - spec_latency(0) > update_cycle + 4) begin
    tb_error($sformatf(
             "a bus word entered in cycle %0d, after the TAP took the network (TCK %0d)",
             bus_returned[$].cycle - spec_latency(
                 0
             ),
             update_cycle
             ));
  end
  tap_ir(IR_BYPASS);
  ist_finish_checks();
endtask

// The pin-bus enable set during a PLAY: the run ends with error 5 and the
// input register takes the pins.
task automatic test_ist_pinbus_preempt(); /*verilator no_inline_task*/
  logic [BUS_WIDTH-1:0] played[$];
  logic [BUS_WIDTH-1:0] pins[$];
  int play_command;
  bit done;

  ist_prepare(24, 80);
  idle_words(3000, played);
  play_command = ist_put_play(played);
  void'(ist_put_end());
  ist_load(32'h0030_0000, 32'h0031_0000);
  bus_returned.delete();
  ist_start();
  wait (bus_returned.size() >= 100);
  pinbus_set(1'b1);
  ist_wait(IST_WAIT_LIMIT, done);
  ist_check_end(5, play_command, 0);
  if (!returned_prefix(played)) tb_error("the returned words are not the start of the PLAY");

  // words on the pins pass now
  idle_words(20, pins);
  bus_stream.delete();
  foreach (pins[i]) bus_stream.push_back({1'b1, 1'b1, pins[i]});
  bus_start   = bus_cycle + 4;
  bus_playing = 1'b1;
  bus_returned.delete();
  wait_cycles(60);
  bus_playing = 1'b0;
  if (bus_returned.size() != pins.size()) begin
    tb_error($sformatf("%0d pin words returned, %0d driven", bus_returned.size(), pins.size()));
  end
  foreach (bus_returned[i]) begin
    if (i < pins.size() && (bus_returned[i].data !== pins[i] ||
                            bus_returned[i].cycle != bus_start + i + spec_latency(
            0
        ))) begin
      tb_error($sformatf(
               "pin word %0d came back as %h in cycle %0d",
               i,
               bus_returned[i].data,
               bus_returned[i].cycle
               ));
      break;
    end
  end
  pinbus_set(1'b0);
  tap_ir(IR_BYPASS);
  ist_finish_checks();
endtask

// ERRORS
task automatic test_ist_errors(); /*verilator no_inline_task*/
  logic [BUS_WIDTH-1:0] played[$];
  logic [31:0] word;
  logic [31:0] prog;
  int command;
  int end_command;
  int reads;
  int no_slots[$];
  bit done;

  ist_prepare(20, 70);
  reg_write("IRQ_ENABLE", reg_put("IRQ_ENABLE.ist_done", 1));

  // read error on a payload word
  $display("read error on a used word");
  idle_words(40, played);
  void'(ist_put_wait(0));
  command = ist_put_play(played);
  void'(ist_put_end());
  prog = 32'h0040_0000;
  u_axi_mem.inject_read_error(prog + 4 * (command + 1 + 5), 2'b10);
  bus_returned.delete();
  ist_run(prog, 32'h0041_0000);
  ist_check_end(1, command, 0);
  if (!returned_prefix(played) || bus_returned.size() > 10) begin
    tb_error($sformatf("%0d words played past a read error on payload word 5", bus_returned.size()
             ));
  end

  // decode error on a command header
  $display("read error on a command");
  ist_program_reset();
  void'(ist_put_wait(5));
  command = ist_put_wait(5);
  void'(ist_put_end());
  prog = 32'h0042_0000;
  u_axi_mem.inject_read_error(prog + 4 * command, 2'b11);
  ist_run(prog, 32'h0043_0000);
  ist_check_end(1, command, 0);

  // errors on words fetched ahead and never used
  $display("read errors past END");
  ist_program_reset();
  void'(ist_put_wait(3));
  end_command = ist_put_end();
  prog = 32'h0044_0F00;
  for (int i = 1; i < FETCH_AHEAD_BYTES / 4; i++) begin
    u_axi_mem.inject_read_error(prog + 4 * (end_command + i), 2'b10);
  end
  ist_run(prog, 32'h0045_0000);
  ist_check_end(0, end_command, 0);

  // write error on a recorded word, then on the header
  $display("write error on a recorded word");
  ist_program_reset();
  void'(ist_put_open(no_slots, 1'b1));
  void'(ist_put_end());
  u_axi_mem.inject_write_error(32'h0047_0008, 2'b10);
  ist_run(32'h0046_0000, 32'h0047_0000);
  word = ist_result_word(0);
  if (word[7:0] != 8'd2) tb_error($sformatf("result word 0 is %h after a write error", word));
  ist_check_end(2, -1, 0, 1'b0);

  $display("write error on the header");
  ist_program_reset();
  void'(ist_put_end());
  u_axi_mem.inject_write_error(32'h0049_0000, 2'b11);
  ist_run(32'h0048_0000, 32'h0049_0000);
  ist_check_end(2, -1, 0, 1'b0);

  // unknown commands
  begin
    logic [31:0] unknown[3];
    unknown[0] = {4'($urandom_range(15, 5)), 28'($urandom())};
    unknown[1] = {CMD_SCAN, 1'($urandom()), 11'($urandom()), 16'd0};
    unknown[2] = {CMD_PLAY, 4'($urandom()), 24'd0};
    foreach (unknown[u]) begin
      $display("unknown command %h", unknown[u]);
      ist_program_reset();
      void'(ist_put_wait(1));
      command = ist_put_word(unknown[u]);
      void'(ist_put_end());
      ist_run(32'h0050_0000 + 32'(u) * 32'h1000, 32'h0058_0000);
      ist_check_end(3, command, 0);
    end
  end

  // start while busy is ignored
  $display("start while busy");
  ist_program_reset();
  void'(ist_put_wait(2000));
  end_command = ist_put_end();
  ist_load(32'h0060_0000, 32'h0061_0000);
  u_axi_mem.read_log.delete();
  ist_start();
  wait_cycles(300);
  reg_expect("IST_STATUS", reg_put("IST_STATUS.busy", 1), 0, reg_put("IST_STATUS.busy", 1
             ) | reg_put("IST_STATUS.done", 1));
  reg_write("IST_CTRL", reg_put("IST_CTRL.start", 1));
  ist_wait(IST_WAIT_LIMIT, done);
  ist_check_end(0, end_command, 0);
  reads = 0;
  foreach (u_axi_mem.read_log[i]) if (u_axi_mem.read_log[i].addr == ist_prog_addr) reads++;
  if (reads != 1) tb_error($sformatf("the program start was fetched %0d times", reads));
  if (ist_done_cycle - ist_start_cycle < 2000) tb_error("a start while busy restarted the run");

  // start while the TAP owns the network
  $display("start while the TAP owns the network");
  ist_program_reset();
  void'(ist_put_end());
  tap_ir(IR_SETUP);
  u_axi_mem.read_log.delete();
  ist_run(32'h0062_0000, 32'h0063_0000);
  ist_check_end(5, -1, 0);
  if (u_axi_mem.read_log.size() != 0) tb_error("the program was fetched with the TAP owning");
  tap_ir(IR_BYPASS);

  // lock, which only i_rst_n clears
  $display("lock");
  reg_write("IST_CTRL", reg_put("IST_CTRL.lock", 1));
  reg_expect("IST_CTRL", reg_put("IST_CTRL.lock", 1));
  reg_write("IST_CTRL", 0);
  reg_expect("IST_CTRL", reg_put("IST_CTRL.lock", 1));
  u_axi_mem.read_log.delete();
  ist_run(32'h0064_0000, 32'h0065_0000);
  ist_check_end(6, -1, 0);
  if (u_axi_mem.read_log.size() != 0) tb_error("the program was fetched while locked");
  sys_reset(4);
  reg_expect("IST_CTRL", 0);
  ist_finish_checks();
endtask

// RESULT WRITES OUTSTANDING AFTER END
// Every write response of the result block is held until the sequencer has
// passed END. Waits until every issued write has its data in and its
// response held.
task automatic ist_wait_writes_held(); /*verilator no_inline_task*/
  int stable = 0;
  int waited = 0;
  while (stable < 30 && waited < 5000) begin
    @(negedge clk);
    waited++;
    if (u_axi_mem.responses.size() > 0 && u_axi_mem.writes.size() == 0 && !o_axi_awvalid &&
        !o_axi_wvalid)
      stable++;
    else stable = 0;
  end
  if (stable < 30) tb_error("no held write response");
endtask

// A recorded scan and END, started with the responses held. Returns once the
// recorded words wait for their responses and END has been fetched.
task automatic ist_start_held(input logic [31:0] prog_addr, input logic [31:0] result_addr,
                              output int end_command); /*verilator no_inline_task*/
  int no_slots[$];
  logic [31:0] end_addr;
  bit fetched;
  ist_program_reset();
  void'(ist_put_open(no_slots, 1'b1));
  end_command = ist_put_end();
  ist_load(prog_addr, result_addr);
  u_axi_mem.read_log.delete();
  u_axi_mem.write_log.delete();
  u_axi_mem.b_hold_until = bus_cycle + 1_000_000;
  ist_start();
  ist_wait_writes_held();
  wait_cycles(200);
  fetched  = 1'b0;
  end_addr = ist_command_addr(end_command);
  foreach (u_axi_mem.read_log[i]) begin
    if (end_addr >= u_axi_mem.read_log[i].addr &&
        end_addr <= u_axi_mem.read_log[i].addr + 32'(4 * u_axi_mem.read_log[i].len))
      fetched = 1'b1;
  end
  if (!fetched) tb_error("END was not fetched while the recorded words were held");
  foreach (u_axi_mem.write_log[i]) begin
    if (u_axi_mem.write_log[i].addr < result_addr + 8) begin
      tb_error($sformatf(
               "result word at %h written before the recorded words had responses",
               u_axi_mem.write_log[i].addr
               ));
    end
  end
  reg_expect("IST_STATUS", reg_put("IST_STATUS.busy", 1), 0, reg_put("IST_STATUS.busy", 1
             ) | reg_put("IST_STATUS.done", 1));
endtask

task automatic test_ist_result_outstanding(); /*verilator no_inline_task*/
  seg_array_t rvalues;
  logic [31:0] word;
  int end_command;
  int errors;
  bit done;

  ist_prepare(4, 100);
  reg_write("IRQ_ENABLE", reg_put("IRQ_ENABLE.ist_done", 1));

  // the TAP takes the network after END, responses good
  $display("TAP after END with the recorded words outstanding");
  ist_start_held(32'h0070_0000, 32'h0071_0000, end_command);
  tap_ir(IR_SETUP);
  wait_cycles(20);
  u_axi_mem.b_hold_until = bus_cycle + 2;
  ist_wait(IST_WAIT_LIMIT, done);
  ist_check_end(5, end_command, ist_recorded_words);
  ist_scan_values(0, rvalues);
  tap_ir(IR_BYPASS);

  // an error response on the last recorded word, released after END
  $display("write error on a recorded word outstanding after END");
  errors = u_axi_mem.write_errors_sent;
  u_axi_mem.inject_write_error(32'h0073_0000 + 32'(4 * (2 + 2)), 2'b10);
  ist_start_held(32'h0072_0000, 32'h0073_0000, end_command);
  u_axi_mem.b_hold_until = bus_cycle + 2;
  ist_wait(IST_WAIT_LIMIT, done);
  if (u_axi_mem.write_errors_sent != errors + 1) tb_error("the error response was not sent");
  word = ist_result_word(0);
  if (!u_axi_mem.word_written(ist_result_addr) || word[7:0] != 8'd2 || word[8] !== 1'b1) begin
    tb_error($sformatf("result word 0 is %h after a write error past END, expected error 2", word));
  end
  ist_check_end(2, end_command, 0, 1'b0);
  word = ist_result_word(1);
  if (!u_axi_mem.word_written(ist_result_addr + 4) || word !== ist_command_addr(end_command)) begin
    tb_error($sformatf(
             "result word 1 is %h, expected END at %h", word, ist_command_addr(end_command)));
  end

  // the error comes first and the TAP takes the network while the header waits
  $display("write error past END, then the TAP with the header outstanding");
  errors = u_axi_mem.write_errors_sent;
  u_axi_mem.inject_write_error(32'h0075_0000 + 32'(4 * 2), 2'b11);
  ist_start_held(32'h0074_0000, 32'h0075_0000, end_command);
  u_axi_mem.b_hold_until = bus_cycle + 2;
  wait (u_axi_mem.write_errors_sent == errors + 1);
  u_axi_mem.b_hold_until = bus_cycle + 1_000_000;
  ist_wait_writes_held();
  if (!u_axi_mem.word_written(ist_result_addr)) tb_error("the header was not issued");
  tap_ir(IR_SETUP);
  wait_cycles(20);
  u_axi_mem.b_hold_until = bus_cycle + 2;
  ist_wait(IST_WAIT_LIMIT, done);
  word = ist_result_word(0);
  if (word[7:0] != 8'd2)
    tb_error($sformatf("result word 0 is %h, expected the first cause 2", word));
  ist_check_end(2, end_command, 0, 1'b0);
  tap_ir(IR_BYPASS);
  u_axi_mem.b_hold_until = -1;
  ist_finish_checks();
endtask

// RESETS
// i_rst_n alone in a PLAY, with an APB access waiting through the reset,
// then a run started at once. i_trst_n in a PLAY, which it must not disturb.
task automatic test_ist_resets(); /*verilator no_inline_task*/
  logic [BUS_WIDTH-1:0] played[$];
  logic [31:0] word;
  logic [4095:0] dout;
  logic slverr;
  int end_command;
  bit done;

  ist_prepare(16, 80);
  u_axi_mem.ready_in_reset = 1'b1;
  idle_words(3000, played);
  void'(ist_put_play(played));
  void'(ist_put_end());
  ist_load(32'h0070_0000, 32'h0071_0000);
  bus_returned.delete();
  ist_start();
  wait (bus_returned.size() >= 300);

  fork
    sys_reset(8);
    begin
      wait_cycles(2);
      apb_read(reg_addr("IST_STATUS"), word, slverr);
    end
  join
  if (apb_done_cycle < rst_high_cycle) begin
    tb_error(
        $sformatf(
        "an APB read completed in cycle %0d, in reset until %0d", apb_done_cycle, rst_high_cycle));
  end
  if (slverr !== 1'b0 || word !== '0) tb_error($sformatf("IST_STATUS %h after the reset", word));
  $display("APB read done in cycle %0d, reset high from %0d", apb_done_cycle, rst_high_cycle);
  bus_returned.delete();
  reg_expect("IST_CTRL", 0);
  reg_expect("IST_PROG_ADDR", 0);
  reg_expect("IRQ_ENABLE", 0);
  reg_expect("IRQ_STATUS", 0, 0, reg_put("IRQ_STATUS.ist_done", 1) | reg_put(
             "IRQ_STATUS.bist_done", 1));
  if (o_irq !== 1'b0) tb_error("o_irq high after the reset");

  // a run right after the reset
  ist_program_reset();
  idle_words(30, played);
  void'(ist_put_play(played));
  end_command = ist_put_end();
  u_axi_mem.read_log.delete();
  ist_load(32'h0072_0000, 32'h0073_0000);
  ist_start();
  ist_wait(IST_WAIT_LIMIT, done);
  ist_check_end(0, end_command, 0);
  if (bus_returned.size() != played.size() || !returned_prefix(played)) begin
    tb_error($sformatf("%0d words after the reset, %0d played", bus_returned.size(), played.size()
             ));
  end

  // i_trst_n in a PLAY, then the TAP and APB at once
  ist_program_reset();
  idle_words(800, played);
  void'(ist_put_play(played));
  end_command = ist_put_end();
  ist_load(32'h0074_0000, 32'h0075_0000);
  bus_returned.delete();
  ist_start();
  wait (bus_returned.size() >= 100);
  tap_trst(3);
  fork
    reg_expect("IST_STATUS", reg_put("IST_STATUS.busy", 1));
    begin
      tap_reset();
      tap_dr(32, '0, dout);
      if (dout[31:0] !== IDCODE_VALUE) tb_error($sformatf("IDCODE %h after TRST", dout[31:0]));
    end
  join
  ist_wait(IST_WAIT_LIMIT, done);
  ist_check_end(0, end_command, 0);
  if (bus_returned.size() != played.size() || !returned_prefix(played)) begin
    tb_error($sformatf(
             "%0d words with a TRST in the PLAY, %0d played", bus_returned.size(), played.size()));
  end
  ist_finish_checks();
endtask

// REGISTERS
typedef struct {
  string name;
  int count;
  int base;
  int stride;
} spec_reg_t;

typedef struct {
  string name;
  int lsb;
  int width;
} spec_field_t;

// The map of the specification's register table
function automatic void spec_registers(output spec_reg_t regs[$]); /*verilator no_inline_task*/
  regs = '{
      '{"BUILD", 1, 'h000, 0},
      '{"IST_CTRL", 1, 'h004, 0},
      '{"IST_STATUS", 1, 'h008, 0},
      '{"IST_PROG_ADDR", 1, 'h00C, 0},
      '{"IST_RESULT_ADDR", 1, 'h010, 0},
      '{"IRQ_STATUS", 1, 'h014, 0},
      '{"IRQ_ENABLE", 1, 'h018, 0},
      '{"FUSE_STATUS", 1, 'h020, 0},
      '{"FUSE_CMD", 1, 'h024, 0},
      '{"UNFUSED", 1, 'h028, 0},
      '{"BIST_STATUS", 3, 'h030, 4},
      '{"NODE_STATUS", 1, 'h040, 0},
      '{"LBIST_STATUS", 1, 'h044, 0},
      '{"AUTH_STATUS", 1, 'h048, 0},
      '{"AUTH_CTRL", 1, 'h04C, 0},
      '{"FBM_CTRL", 1, 'h050, 0},
      '{"FBM_BASE", 1, 'h054, 0},
      '{"FBM_SIZE", 1, 'h058, 0},
      '{"FBM_WRITTEN", 1, 'h05C, 0},
      '{"FBM_DROPPED", 1, 'h060, 0},
      '{"FBM_STATUS", 1, 'h064, 0},
      '{"SCHED_STATUS", 1, 'h068, 0},
      '{"SCHED_CTRL", 1, 'h06C, 0},
      '{"REPAIR_STATUS", 24, 'h080, 4},
      '{"FAILLOG_HEAD", 3, 'h100, 8},
      '{"FAILLOG_POP", 3, 'h104, 8}
  };
endfunction

function automatic void spec_fields(output spec_field_t fields[$]); /*verilator no_inline_task*/
  fields = '{
      '{"BUILD.ist_en", 0, 1},
      '{"BUILD.bira_en", 1, 1},
      '{"BUILD.compare_en", 2, 1},
      '{"BUILD.lbist_en", 3, 1},
      '{"BUILD.auth_en", 4, 1},
      '{"BUILD.fbm_en", 5, 1},
      '{"BUILD.sched_en", 6, 1},
      '{"BUILD.segments", 7, 1},
      '{"BUILD.latency", 8, 8},
      '{"BUILD.latency1", 16, 8},
      '{"IST_CTRL.start", 0, 1},
      '{"IST_CTRL.lock", 1, 1},
      '{"IST_STATUS.busy", 0, 1},
      '{"IST_STATUS.done", 1, 1},
      '{"IST_STATUS.error", 8, 8},
      '{"IST_PROG_ADDR.addr", 2, 30},
      '{"IST_RESULT_ADDR.addr", 2, 30},
      '{"IRQ_STATUS.ist_done", 0, 1},
      '{"IRQ_STATUS.bist_done", 1, 1},
      '{"IRQ_STATUS.fuse_done", 2, 1},
      '{"IRQ_ENABLE.ist_done", 0, 1},
      '{"IRQ_ENABLE.bist_done", 1, 1},
      '{"IRQ_ENABLE.fuse_done", 2, 1},
      '{"IRQ_STATUS.lbist_done", 3, 1},
      '{"IRQ_ENABLE.lbist_done", 3, 1},
      '{"FUSE_STATUS.load_busy", 0, 1},
      '{"FUSE_STATUS.load_done", 1, 1},
      '{"FUSE_STATUS.load_error", 2, 1},
      '{"FUSE_STATUS.apply_busy", 3, 1},
      '{"FUSE_STATUS.program_busy", 4, 1},
      '{"FUSE_STATUS.program_done", 5, 1},
      '{"FUSE_STATUS.program_error", 6, 3},
      '{"FUSE_STATUS.fuse_used", 16, 11},
      '{"FUSE_CMD.apply", 0, 1},
      '{"FUSE_CMD.program", 1, 1},
      '{"FUSE_CMD.key", 24, 8},
      '{"UNFUSED.memories", 0, 24},
      '{"BIST_STATUS.busy", 0, 1},
      '{"BIST_STATUS.done", 1, 1},
      '{"BIST_STATUS.fail", 2, 8},
      '{"BIST_STATUS.refused", 10, 1},
      '{"BIST_STATUS.analysis_busy", 11, 1},
      '{"BIST_STATUS.pausing", 12, 1},
      '{"NODE_STATUS.fail", 0, 8},
      '{"NODE_STATUS.overrun", 8, 8},
      '{"NODE_STATUS.framing", 16, 8},
      '{"NODE_STATUS.split", 24, 8},
      '{"LBIST_STATUS.busy", 0, 1},
      '{"LBIST_STATUS.done", 1, 1},
      '{"LBIST_STATUS.refused", 2, 1},
      '{"LBIST_STATUS.overrun", 8, 8},
      '{"AUTH_STATUS.state", 0, 2},
      '{"AUTH_STATUS.failures", 2, 2},
      '{"AUTH_STATUS.ready", 4, 1},
      '{"AUTH_CTRL.relock", 0, 1},
      '{"FBM_CTRL.enable", 0, 1},
      '{"FBM_BASE.addr", 4, 28},
      '{"FBM_SIZE.entries", 0, 16},
      '{"FBM_WRITTEN.entries", 0, 16},
      '{"FBM_DROPPED.entries", 0, 16},
      '{"FBM_STATUS.overflow", 0, 1},
      '{"FBM_STATUS.error", 1, 1},
      '{"FBM_STATUS.busy", 2, 1},
      '{"FBM_STATUS.empty", 3, 1},
      '{"SCHED_STATUS.total", 0, 9},
      '{"SCHED_STATUS.waiting", 16, 4},
      '{"SCHED_STATUS.running", 20, 4},
      '{"SCHED_STATUS.refused", 24, 4},
      '{"SCHED_CTRL.cancel", 0, 1},
      '{"REPAIR_STATUS.status", 0, 2},
      '{"REPAIR_STATUS.changed", 2, 1},
      '{"REPAIR_STATUS.unfused", 3, 1},
      '{"FAILLOG_HEAD.valid", 0, 1},
      '{"FAILLOG_HEAD.record", 1, 27},
      '{"FAILLOG_HEAD.count", 28, 4},
      '{"FAILLOG_POP.pop", 0, 1}
  };
endfunction

function automatic bit reg_read_only(string name); /*verilator no_inline_task*/
  return name != "IST_CTRL" && name != "IST_PROG_ADDR" && name != "IST_RESULT_ADDR" &&
      name != "IRQ_STATUS" && name != "IRQ_ENABLE" && name != "FUSE_CMD" && name != "FAILLOG_POP" &&
      name != "AUTH_CTRL" && name != "FBM_CTRL" && name != "FBM_BASE" && name != "FBM_SIZE" &&
      name != "SCHED_CTRL";
endfunction

// The header against the specification's table
task automatic test_ist_regs_header(); /*verilator no_inline_task*/
  spec_reg_t   regs  [$];
  spec_field_t fields[$];
  spec_registers(regs);
  spec_fields(fields);
  foreach (regs[r]) begin
    for (int i = 0; i < regs[r].count; i++) begin
      if (regs_offset(regs[r].name, i) != regs[r].base + regs[r].stride * i) begin
        tb_error($sformatf(
                 "header: %s[%0d] at %h, specification %h",
                 regs[r].name,
                 i,
                 regs_offset(
                     regs[r].name, i
                 ),
                 regs[r].base + regs[r].stride * i
                 ));
      end
    end
    if (regs_offset(regs[r].name, regs[r].count) != -1) begin
      tb_error($sformatf("header: %s has more than %0d registers", regs[r].name, regs[r].count));
    end
  end
  foreach (fields[f]) begin
    if (regs_field_lsb(
            fields[f].name
        ) != fields[f].lsb || regs_field_width(
            fields[f].name
        ) != fields[f].width) begin
      tb_error($sformatf(
               "header: %s at bit %0d width %0d, specification %0d width %0d",
               fields[f].name,
               regs_field_lsb(
                   fields[f].name
               ),
               regs_field_width(
                   fields[f].name
               ),
               fields[f].lsb,
               fields[f].width
               ));
    end
  end
  if (regs_key() != 'hA5) tb_error($sformatf("header: FUSE_CMD key %h", regs_key()));
endtask

// Reset values, access kinds, reserved bits and errors of the whole map
task automatic test_ist_regs(); /*verilator no_inline_task*/
  spec_reg_t regs[$];
  logic [11:0] unmapped[$] = '{
      'h01C,
      'h02C,
      'h03C,
      'h070,
      'h07C,
      'h0E0,
      'h0FC,
      'h118,
      'h11C,
      'h200,
      'h7FC,
      'hFFC
  };
  logic [31:0] value;
  logic [31:0] previous;
  logic [31:0] random;
  logic [31:0] word;
  logic slverr;
  logic [31:0] fuse_status;

  ist_prepare();
  mem_wait_ready();
  wait_cycles(4);
  spec_registers(regs);

  // reset values after the fuse load of a blank fuse
  reg_expect("BUILD", reg_put("BUILD.ist_en", IST_EN) | reg_put("BUILD.bira_en", BIRA_EN) | reg_put(
             "BUILD.compare_en", COMPARE_EN) | reg_put("BUILD.lbist_en", LBIST_EN) | reg_put(
             "BUILD.auth_en", AUTH_EN) | reg_put("BUILD.fbm_en", FBM_EN) | reg_put(
             "BUILD.sched_en", SCHED_EN) | reg_put("BUILD.segments", BUS_SEGMENTS == 2) | reg_put(
             "BUILD.latency", spec_latency(0)) | reg_put("BUILD.latency1", 0));
  reg_expect("IST_CTRL", 0);
  reg_expect("IST_STATUS", 0);
  reg_expect("IST_PROG_ADDR", 0);
  reg_expect("IST_RESULT_ADDR", 0);
  reg_expect("IRQ_STATUS", reg_put("IRQ_STATUS.fuse_done", 1));
  reg_expect("IRQ_ENABLE", 0);
  reg_expect("FUSE_STATUS", reg_put("FUSE_STATUS.load_done", 1));
  reg_expect("FUSE_CMD", 0);
  reg_expect("UNFUSED", 0);
  for (int c = 0; c < CONTROLLERS; c++) reg_expect("BIST_STATUS", 0, c);
  reg_expect("NODE_STATUS", 0);
  reg_expect("LBIST_STATUS", 0);
  reg_expect("AUTH_STATUS", 0);
  reg_expect("AUTH_CTRL", 0);
  reg_expect("FBM_CTRL", 0);
  reg_expect("FBM_BASE", 0);
  reg_expect("FBM_SIZE", 0);
  reg_expect("FBM_WRITTEN", 0);
  reg_expect("FBM_DROPPED", 0);
  reg_expect("FBM_STATUS", reg_put("FBM_STATUS.empty", 1));
  reg_expect("SCHED_STATUS", 0);
  reg_expect("SCHED_CTRL", 0);
  for (int m = 0; m < MEMORIES; m++) reg_expect("REPAIR_STATUS", 3, m);
  for (int c = 0; c < CONTROLLERS; c++) begin
    reg_expect("FAILLOG_HEAD", 0, c);
    reg_expect("FAILLOG_POP", 0, c);
  end

  // unmapped addresses answer with an error and change nothing
  foreach (unmapped[i]) begin
    apb_write(unmapped[i], '1, slverr);
    if (slverr !== 1'b1)
      tb_error($sformatf("write of unmapped %h: pslverr %b", unmapped[i], slverr));
    apb_read(unmapped[i], word, slverr);
    if (slverr !== 1'b1)
      tb_error($sformatf("read of unmapped %h: pslverr %b", unmapped[i], slverr));
  end
  reg_expect("IRQ_ENABLE", 0);
  reg_expect("IST_PROG_ADDR", 0);

  // read-write registers, with random strobes and protection, which are ignored
  apb_random_side = 1'b1;
  apb_idle_cycles = 0;
  repeat (4) begin
    random = $urandom();
    reg_write("IST_PROG_ADDR", random);
    reg_expect("IST_PROG_ADDR", random & 32'hFFFF_FFFC);
    random = $urandom();
    reg_write("IST_RESULT_ADDR", random);
    reg_expect("IST_RESULT_ADDR", random & 32'hFFFF_FFFC);
    random = $urandom();
    reg_write("IRQ_ENABLE", random);
    reg_expect("IRQ_ENABLE", random & 32'hF);
    random = $urandom();
    reg_write("FBM_BASE", random);
    reg_expect("FBM_BASE", random & 32'hFFFF_FFF0);
    random = $urandom();
    reg_write("FBM_SIZE", random);
    reg_expect("FBM_SIZE", random & 32'hFFFF);
  end
  reg_write("FBM_CTRL", '1);
  reg_expect("FBM_CTRL", reg_put("FBM_CTRL.enable", IST_EN));
  reg_write("FBM_CTRL", 0);
  reg_expect("FBM_CTRL", 0);
  reg_write("FBM_BASE", 0);
  reg_write("FBM_SIZE", 0);
  reg_write("IRQ_ENABLE", 0);
  reg_write("IST_PROG_ADDR", 0);
  reg_write("IST_RESULT_ADDR", 0);
  apb_random_side = 1'b0;
  apb_idle_cycles = 1;

  // read-only registers ignore writes
  foreach (regs[r]) begin
    if (!reg_read_only(regs[r].name)) continue;
    for (int i = 0; i < regs[r].count; i++) begin
      reg_read(regs[r].name, previous, i);
      reg_write(regs[r].name, '1, i);
      reg_expect(regs[r].name, previous, i);
    end
  end

  // IRQ_STATUS is write-one-to-clear, and o_irq follows the enabled bits
  reg_write("IRQ_STATUS", ~reg_put("IRQ_STATUS.fuse_done", 1));
  reg_expect("IRQ_STATUS", reg_put("IRQ_STATUS.fuse_done", 1));
  if (o_irq !== 1'b0) tb_error("o_irq high with no status bit enabled");
  reg_write("IRQ_ENABLE", reg_put("IRQ_ENABLE.fuse_done", 1));
  wait_cycles(1);
  if (o_irq !== 1'b1) tb_error("o_irq low with fuse_done set and enabled");
  reg_write("IRQ_ENABLE", reg_put("IRQ_ENABLE.ist_done", 1) | reg_put("IRQ_ENABLE.bist_done", 1));
  wait_cycles(1);
  if (o_irq !== 1'b0) tb_error("o_irq high with fuse_done set but not enabled");
  reg_write("IRQ_STATUS", reg_put("IRQ_STATUS.fuse_done", 1));
  reg_expect("IRQ_STATUS", 0);
  reg_write("IRQ_ENABLE", reg_put("IRQ_ENABLE.fuse_done", 1));
  wait_cycles(1);
  if (o_irq !== 1'b0) tb_error("o_irq high after the W1C of fuse_done");

  // FUSE_CMD acts only with the key
  reg_read("FUSE_STATUS", fuse_status);
  reg_write("FUSE_CMD", reg_put("FUSE_CMD.program", 1) | reg_put("FUSE_CMD.key", regs_key() ^ 1));
  reg_write("FUSE_CMD", reg_put("FUSE_CMD.program", 1) | reg_put("FUSE_CMD.apply", 1));
  wait_cycles(40);
  reg_expect("FUSE_STATUS", fuse_status);
  reg_expect("IRQ_STATUS", 0);
  reg_write("FUSE_CMD", reg_put("FUSE_CMD.apply", 1) | reg_put("FUSE_CMD.key", regs_key()));
  wait_cycles(2000);
  reg_expect("FUSE_STATUS", fuse_status);
  reg_expect("IRQ_STATUS", reg_put("IRQ_STATUS.fuse_done", 1));
  reg_expect("UNFUSED", 0);
  reg_write("IRQ_STATUS", reg_put("IRQ_STATUS.fuse_done", 1));
  // Program without an unfused repair ends at once without error
  reg_write("FUSE_CMD", reg_put("FUSE_CMD.program", 1) | reg_put("FUSE_CMD.key", regs_key()));
  wait_cycles(2000);
  reg_expect("FUSE_STATUS", fuse_status | reg_put("FUSE_STATUS.program_done", 1));
  reg_expect("IRQ_STATUS", reg_put("IRQ_STATUS.fuse_done", 1));
  if (o_irq !== 1'b1) tb_error("o_irq low with fuse_done set and enabled");
  reg_write("IRQ_STATUS", reg_put("IRQ_STATUS.fuse_done", 1));
  reg_write("IRQ_ENABLE", 0);

  // IST_CTRL: start reads 0, lock is tested with the sequencer errors
  reg_write("IST_CTRL", 0);
  reg_expect("IST_CTRL", 0);
  ist_finish_checks();
endtask

// MISALIGNED ACCESSES
// Offsets 1 to 3 of mapped registers answer with pslverr, and a write there
// changes nothing, a W1C bit and a keyed command included.
task automatic test_ist_regs_misaligned(); /*verilator no_inline_task*/
  string names[$] = '{
      "BUILD",
      "IST_CTRL",
      "IST_STATUS",
      "IST_PROG_ADDR",
      "IST_RESULT_ADDR",
      "IRQ_STATUS",
      "IRQ_ENABLE",
      "FUSE_STATUS",
      "UNFUSED",
      "NODE_STATUS"
  };
  logic [31:0] expected[$];
  logic [31:0] fuse_status;
  logic [31:0] value;
  logic [31:0] data;
  logic [11:0] addr;
  logic slverr;

  ist_prepare();
  mem_wait_ready();
  wait_cycles(4);
  reg_write("IST_PROG_ADDR", 32'h1234_5670);
  reg_write("IST_RESULT_ADDR", 32'h0BAD_F00C);
  reg_write("IRQ_ENABLE", reg_put("IRQ_ENABLE.fuse_done", 1));
  foreach (names[i]) begin
    reg_read(names[i], value);
    expected.push_back(value);
  end
  reg_read("FUSE_STATUS", fuse_status);
  u_axi_mem.read_log.delete();

  // every register of the list, then one of each array
  for (int offset = 1; offset < 4; offset++) begin
    foreach (names[i]) begin
      addr = reg_addr(names[i]) + 12'(offset);
      apb_read(addr, value, slverr);
      if (slverr !== 1'b1) tb_error($sformatf("read of %h: pslverr %b", addr, slverr));
      data = names[i] == "IST_CTRL" ? reg_put("IST_CTRL.start", 1) | reg_put("IST_CTRL.lock", 1) :
          names[i] == "IRQ_STATUS" ? '1 : ~expected[i] ^ 32'($urandom_range(255));
      apb_write(addr, data, slverr);
      if (slverr !== 1'b1) tb_error($sformatf("write of %h to %h: pslverr %b", data, addr, slverr));
    end
    addr = reg_addr("BIST_STATUS", 1) + 12'(offset);
    apb_read(addr, value, slverr);
    if (slverr !== 1'b1) tb_error($sformatf("read of %h: pslverr %b", addr, slverr));
    addr = reg_addr("REPAIR_STATUS", 5) + 12'(offset);
    apb_read(addr, value, slverr);
    if (slverr !== 1'b1) tb_error($sformatf("read of %h: pslverr %b", addr, slverr));
    addr = reg_addr("FAILLOG_HEAD", 2) + 12'(offset);
    apb_read(addr, value, slverr);
    if (slverr !== 1'b1) tb_error($sformatf("read of %h: pslverr %b", addr, slverr));
    addr = reg_addr("FAILLOG_POP", 0) + 12'(offset);
    apb_write(addr, reg_put("FAILLOG_POP.pop", 1), slverr);
    if (slverr !== 1'b1) tb_error($sformatf("write of pop to %h: pslverr %b", addr, slverr));
  end
  wait_cycles(20);
  foreach (names[i]) reg_expect(names[i], expected[i]);
  if (o_irq !== 1'b1) tb_error("o_irq low with fuse_done set and enabled");
  if (u_axi_mem.read_log.size() != 0) tb_error("a misaligned write of start began a run");

  // FUSE_CMD with the key at a misaligned address starts neither Apply nor Program
  reg_write("IRQ_STATUS", reg_put("IRQ_STATUS.fuse_done", 1));
  reg_expect("IRQ_STATUS", 0);
  for (int offset = 1; offset < 4; offset++) begin
    addr = reg_addr("FUSE_CMD") + 12'(offset);
    apb_read(addr, value, slverr);
    if (slverr !== 1'b1) tb_error($sformatf("read of %h: pslverr %b", addr, slverr));
    apb_write(addr, reg_put("FUSE_CMD.key", regs_key()) | reg_put("FUSE_CMD.apply", 1), slverr);
    if (slverr !== 1'b1) tb_error($sformatf("write of Apply to %h: pslverr %b", addr, slverr));
    apb_write(addr, reg_put("FUSE_CMD.key", regs_key()) | reg_put("FUSE_CMD.program", 1), slverr);
    if (slverr !== 1'b1) tb_error($sformatf("write of Program to %h: pslverr %b", addr, slverr));
  end
  wait_cycles(2000);
  reg_expect("IRQ_STATUS", 0);
  reg_expect("FUSE_STATUS", fuse_status);
  if (o_irq !== 1'b0) tb_error("o_irq high after misaligned writes of FUSE_CMD");

  // aligned accesses still work
  reg_write("IRQ_ENABLE", 0);
  reg_expect("IRQ_ENABLE", 0);
  ist_finish_checks();
endtask

// IRQ_STATUS CONTENTION
// The header's write response is held and released in a chosen cycle, and
// the W1C of ist_done lands at offsets around it. Whatever the offset, a set
// must never be lost: the bit either stays set, or it was seen on o_irq
// before the clear.
task automatic test_ist_irq_contention(); /*verilator no_inline_task*/
  logic [31:0] word;
  logic [31:0] rdata;
  logic slverr;
  longint release_cycle;
  longint first_high;
  longint w1c_cycle;
  bit done;
  int kept;
  int cleared;

  ist_prepare(4, 100);
  reg_write("IRQ_ENABLE", reg_put("IRQ_ENABLE.ist_done", 1));
  kept = 0;
  cleared = 0;
  for (int offset = -4; offset <= 6; offset++) begin
    ist_program_reset();
    void'(ist_put_end());
    ist_load(32'h0080_0000 + 32'(offset + 8) * 32'h100, 32'h0090_0000 + 32'(offset + 8) * 32'h100);
    u_axi_mem.b_hold_until = bus_cycle + 100_000;
    ist_start();
    // the header's data is in and its response held
    begin
      int stable = 0;
      int waited = 0;
      while (stable < 30 && waited < 2000) begin
        @(negedge clk);
        waited++;
        if (u_axi_mem.responses.size() > 0 && u_axi_mem.writes.size() == 0 && !o_axi_awvalid &&
            !o_axi_wvalid)
          stable++;
        else stable = 0;
      end
      if (stable < 30) tb_error("no held write response");
    end
    release_cycle = bus_cycle + 8;
    u_axi_mem.b_hold_until = release_cycle;
    irq_trace.delete();
    irq_tracing = 1'b1;
    apb_transfer(1'b1, reg_addr("IRQ_STATUS"), reg_put("IRQ_STATUS.ist_done", 1),
                 release_cycle + offset, rdata, slverr);
    w1c_cycle = apb_done_cycle;
    wait_cycles(12);
    irq_tracing = 1'b0;
    ist_wait(2000, done);
    reg_read("IRQ_STATUS", word);
    first_high = -1;
    foreach (irq_trace[i])
    if (first_high < 0 && irq_trace[i] === 1'b1) first_high = irq_trace_first + i;
    $display("response in cycle %0d, W1C in %0d: ist_done %0d, o_irq first high in %0d",
             release_cycle, w1c_cycle, reg_get(word, "IRQ_STATUS.ist_done"), first_high);
    if (reg_get(word, "IRQ_STATUS.ist_done") == 1) begin
      kept++;
      if (first_high >= 0 && first_high <= w1c_cycle) begin
        tb_error(
            $sformatf(
            "ist_done was on o_irq from cycle %0d and survived a W1C in %0d", first_high, w1c_cycle
            ));
      end
    end else begin
      cleared++;
      if (first_high < 0 || first_high > w1c_cycle + 1) begin
        tb_error(
            $sformatf(
            "ist_done lost to a W1C in cycle %0d near the response in %0d", w1c_cycle, release_cycle
            ));
      end
    end
    reg_write("IRQ_STATUS", reg_put("IRQ_STATUS.ist_done", 1));
  end
  if (kept == 0 || cleared == 0) begin
    tb_error($sformatf("the sweep did not cross the set: %0d kept, %0d cleared", kept, cleared));
  end
  ist_finish_checks();
endtask

// FAIL-LOG POP FROM BOTH SIDES
// A stuck I/O fills controller 0's fail log. The TAP pops through the FIFO
// status segment while APB pops at offsets around the TAP's Update-DR. In
// the cycle where both land, exactly one record must go.
task automatic test_ist_faillog_pop(); /*verilator no_inline_task*/
  logic [1023:0] status;
  logic [31:0] word;
  logic [31:0] rdata;
  logic slverr;
  int index;
  int next;
  int removed;
  int single;
  int total;
  int edges;
  longint update_edge;
  longint pop_cycle;

  mem_init();
  ist_prepare();
  plan_enable[0]   = 1'b1;
  plan_fast_row[0] = 1'b1;
  mem_fault(0, FAULT_IO, 0, 3, 1);
  mem_configure(0);
  mem_start(0);
  total = march_record_count(0);
  $display("%0d records planned", total);
  wait_cycles(400);

  // the head now, as an index into the planned records
  reg_read("FAILLOG_HEAD", word, 0);
  index = 0;
  if (reg_get(word, "FAILLOG_HEAD.record") != 27'(march_record(0, 0))) begin
    tb_error($sformatf("FAILLOG_HEAD[0] %h, expected the first record", word));
  end
  single = 0;
  for (int offset = 0; offset < 12; offset++) begin
    // the Exit1-DR to Update-DR edge is the scan's last but one, and TCK
    // is periodic, so it is predicted two edges ahead
    edges = tck_rises.size() + 3 + net_path_length() + NET_MARKER_BITS + 1;
    if (tap_ir_model != IR_SETUP) tb_error("the TAP left SETUP");
    fork
      mem_seg_rw(fifo_status_slot(0), 1024'(1) << FIFO_POP, status);
      begin
        wait (tck_rises.size() >= edges - 2);
        update_edge = tck_rises[edges-3] + 4 * tck_half;
        apb_transfer(1'b1, reg_addr("FAILLOG_POP", 0), reg_put("FAILLOG_POP.pop", 1),
                     update_edge - 3 + offset, rdata, slverr);
        pop_cycle = apb_done_cycle;
      end
    join
    if (tck_rises[edges-1] != update_edge) begin
      tb_error($sformatf(
               "Update-DR edge in cycle %0d, predicted %0d", tck_rises[edges-1], update_edge));
    end
    if (fifo_head(status) !== 27'(march_record(0, index))) begin
      tb_error($sformatf(
               "the TAP captured head %s, expected record %0d %s",
               record_text(
                   fifo_head(status)
               ),
               index,
               record_text(
                   27'(march_record(0, index))
               )
               ));
    end
    wait_cycles(4);
    reg_read("FAILLOG_HEAD", word, 0);
    removed = -1;
    for (next = index + 1; next <= index + 3 && next < total; next++) begin
      if (reg_get(word, "FAILLOG_HEAD.record") == 27'(march_record(0, next))) begin
        removed = next - index;
        break;
      end
    end
    $display("APB pop in cycle %0d, Update-DR edge %0d: %0d removed", pop_cycle, update_edge,
             removed);
    if (removed == 1) single++;
    else if (removed != 2) tb_error($sformatf("two pops removed %0d records", removed));
    if (removed > 0) index += removed;
  end
  if (single != 1) tb_error($sformatf("%0d sweep points removed one record, expected 1", single));
  ist_finish_checks();
endtask

// UNIT STATE THROUGH THE REGISTERS
// A March with analysis finds a stuck cell, then Apply and Program over
// FUSE_CMD fuse the repair.
task automatic test_ist_unit_status(); /*verilator no_inline_task*/
  logic [31:0] word;
  logic [31:0] expected;
  int polls;
  int offset;
  int no_slots[$];

  mem_init();
  ist_prepare();
  reg_write("IRQ_ENABLE", reg_put("IRQ_ENABLE.bist_done", 1) | reg_put("IRQ_ENABLE.fuse_done", 1));
  reg_write("IRQ_STATUS", '1);
  for (int m = 0; m < 8; m++) plan_enable[m] = 1'b1;
  mem_fault(1, FAULT_STUCK, 5, 2, 1);
  mem_configure(0);
  // log_only 0 for analysis
  mem_open('{fifo_config_slot(0)});
  mem_seg_write(fifo_config_slot(0), '0);
  mem_open(no_slots);
  mem_start(0);

  reg_read("BIST_STATUS", word, 0);
  if (reg_get(word, "BIST_STATUS.busy") != 1)
    tb_error($sformatf("BIST_STATUS[0] %h in the run", word));
  polls = 0;
  do begin
    wait_cycles(20);
    reg_read("BIST_STATUS", word, 0);
    polls++;
  end while ((reg_get(
      word, "BIST_STATUS.busy"
  ) || reg_get(
      word, "BIST_STATUS.analysis_busy"
  )) && polls < 1000);
  net_chain_locked = 1'b0;
  expected = reg_put("BIST_STATUS.done", 1) | reg_put("BIST_STATUS.fail", 8'b10);
  if (word !== expected) tb_error($sformatf("BIST_STATUS[0] %h, expected %h", word, expected));
  for (int m = 0; m < 8; m++) check_accesses(m);
  reg_expect("IRQ_STATUS", reg_put("IRQ_STATUS.bist_done", 1));
  if (o_irq !== 1'b1) tb_error("o_irq low with bist_done");
  reg_write("IRQ_STATUS", reg_put("IRQ_STATUS.bist_done", 1));

  // analysis results: memory 1 repaired by spare row 0, the others clean or untested
  for (int m = 0; m < MEMORIES; m++) begin
    if (m == 1) expected = reg_put("REPAIR_STATUS.status", 1) | reg_put("REPAIR_STATUS.changed", 1);
    else if (m < 8) expected = reg_put("REPAIR_STATUS.status", 0);
    else expected = reg_put("REPAIR_STATUS.status", 3);
    reg_expect("REPAIR_STATUS", expected, m);
  end

  // Apply
  reg_write("FUSE_CMD", reg_put("FUSE_CMD.apply", 1) | reg_put("FUSE_CMD.key", regs_key()));
  polls = 0;
  do begin
    wait_cycles(20);
    reg_read("FUSE_STATUS", word);
    polls++;
  end while (reg_get(
      word, "FUSE_STATUS.apply_busy"
  ) && polls < 500);
  reg_expect("IRQ_STATUS", reg_put("IRQ_STATUS.fuse_done", 1));
  reg_write("IRQ_STATUS", reg_put("IRQ_STATUS.fuse_done", 1));
  reg_expect("UNFUSED", 32'b10);
  reg_expect("REPAIR_STATUS", reg_put("REPAIR_STATUS.status", 1) | reg_put(
             "REPAIR_STATUS.unfused", 1), 1);
  if (o_mem_row_en[1] !== 2'b01 || o_mem_row[1][0] !== ROW_W'(5) || o_mem_io_en[1] !== 2'b00) begin
    tb_error($sformatf(
             "memory 1 repair ports row_en %b row %h io_en %b after Apply",
             o_mem_row_en[1],
             o_mem_row[1],
             o_mem_io_en[1]
             ));
  end

  // Program without the key does nothing, with it the record is fused
  reg_write("FUSE_CMD", reg_put("FUSE_CMD.program", 1));
  wait_cycles(100);
  reg_expect("UNFUSED", 32'b10);
  reg_expect("IRQ_STATUS", 0);
  reg_write("FUSE_CMD", reg_put("FUSE_CMD.program", 1) | reg_put("FUSE_CMD.key", regs_key()));
  polls = 0;
  do begin
    wait_cycles(20);
    reg_read("FUSE_STATUS", word);
    polls++;
  end while (reg_get(
      word, "FUSE_STATUS.program_busy"
  ) && polls < 2000);
  // one record: start, index, four enables, a 4-bit row and the CRC
  offset = 1 + 5 + 4 + spec_row_bits(1) + 8;
  expected = reg_put("FUSE_STATUS.load_done", 1) | reg_put("FUSE_STATUS.program_done", 1) |
      reg_put("FUSE_STATUS.fuse_used", offset);
  if (word !== expected)
    tb_error($sformatf("FUSE_STATUS %h after Program, expected %h", word, expected));
  reg_expect("UNFUSED", 0);
  reg_expect("REPAIR_STATUS", reg_put("REPAIR_STATUS.status", 1), 1);
  reg_expect("IRQ_STATUS", reg_put("IRQ_STATUS.fuse_done", 1));
  ist_finish_checks();
endtask

// BUILD WITHOUT THE SEQUENCER
task automatic test_ist_build_ist0(); /*verilator no_inline_task*/
  ist_prepare();
  reg_expect("BUILD", 0, 0, reg_put("BUILD.ist_en", 1));
  void'(ist_put_end());
  reg_write("IRQ_ENABLE", reg_put("IRQ_ENABLE.ist_done", 1));
  ist_run(32'h00A0_0000, 32'h00A1_0000);
  reg_expect("IST_STATUS", reg_put("IST_STATUS.done", 1) | reg_put("IST_STATUS.error", 6));
  reg_expect("IRQ_STATUS", reg_put("IRQ_STATUS.ist_done", 1), 0, reg_put("IRQ_STATUS.ist_done", 1));
  if (o_irq !== 1'b1) tb_error("o_irq low with ist_done");
  if (u_axi_mem.read_log.size() != 0 || u_axi_mem.write_log.size() != 0 ||
      u_axi_mem.last_read_cycle >= 0 || u_axi_mem.last_write_cycle >= 0) begin
    tb_error("AXI transfers in a build without the sequencer");
  end
  ist_finish_checks();
endtask

// RETENTION MARCH FROM THE SEQUENCER
// The sequencer configures controller 0 by SCAN for a retention March:
// write ones, pause 4,096 cycles, read them and write zeros, pause 1,536
// cycles, read the zeros. Memory 2 has a cell that loses a one and memory 3
// one that loses a zero, each after 1,000 cycles, so only the pauses make
// them fail. The program waits with WAITs and a WAIT_DONE and records the
// controller and FIFO status. A second program whose WAIT_DONE times out in
// the first pause shows the controller still busy and pausing.
localparam int IST_PAUSE_FIRST = 4096;
localparam int IST_PAUSE_SECOND = 1536;

task automatic ist_pause_plan(); /*verilator no_inline_task*/
  for (int m = 0; m < 4; m++) plan_enable[m] = 1'b1;
  plan_element[0][0] = element_value(1'b0, '{OP_W1});
  plan_element[0][1] = pause_code(0, 6);
  plan_element[0][2] = element_value(1'b1, '{OP_R1, OP_W0});
  plan_element[0][3] = pause_code(8, 4);
  plan_element[0][4] = element_value(1'b0, '{OP_R0});
  plan_last[0] = 4;
  if (march_pause_duration(plan_element[0][1]) != IST_PAUSE_FIRST ||
      march_pause_duration(plan_element[0][3]) != IST_PAUSE_SECOND) begin
    tb_error("the model's pause lengths differ from the plan");
  end
endtask

// The configuration scans and the start, with the March simulator and the
// memory models set to match
task automatic ist_pause_put_start(); /*verilator no_inline_task*/
  seg_array_t wvalues;
  int slots[$];
  slots.push_back(ctrl_config_slot(0));
  slots.push_back(fifo_config_slot(0));
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) slots.push_back(collar_config_slot(j));
  void'(ist_put_open(slots, 1'b0));
  wvalues = net_shift_back_values();
  wvalues[ctrl_config_slot(0)] = ctrl_config_value(0);
  wvalues[fifo_config_slot(0)] = 1024'(1);
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) wvalues[collar_config_slot(j)] = collar_config_value(j);
  void'(ist_put_scan(wvalues, ist_flags('{ctrl_status_slot(0), fifo_status_slot(0)}), 1'b0));
  wvalues = zero_values();
  wvalues[ctrl_status_slot(0)] = 1024'(1) << CTRL_START;
  void'(ist_put_access(wvalues, 1'b0));

  for (int e = 0; e < 16; e++) march_set_element(0, e, plan_element[0][e]);
  march_set_control(0, plan_last[0], plan_background[0], int'(plan_fast_row[0]), plan_xor_mask[0]);
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
    march_set_collar(j, int'(plan_enable[j]), plan_group[j]);
    mem_model_latency(j, plan_latency2[j] ? 2 : 1);
  end
  if (march_run(0) < 0) tb_error("March simulator refused controller 0's run");
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) mem_model_clear_log(j);
endtask

// First and last access of memory 0 in bus cycles, and the Update-DR of the
// start that the first access places
task automatic ist_pause_span(output longint first, output longint last, output longint update); /*verilator no_inline_task*/
  int size;
  mem_model_log_size(0, size);
  first = size > 0 ? mem_access_cycle(0, 0) - 1 : -1;
  last = size > 0 ? mem_access_cycle(0, size - 1) - 1 : -1;
  update = first - march_group_first(0, 0) - 2;
endtask

task automatic test_ist_pause_retention(); /*verilator no_inline_task*/
  seg_array_t rvalues;
  logic [1023:0] status;
  logic [31:0] word;
  int wait_command;
  int status_scan;
  int end_command;
  int records;
  longint first;
  longint last;
  longint update;
  longint length;
  int timeout;

  mem_init();
  ist_prepare();
  tap_ir(IR_BYPASS);
  ist_pause_plan();
  mem_retention(2, 5, 6, 1, 1000);
  mem_retention(3, 9, 3, 0, 1000);

  // WAITs through most of the pauses, then a WAIT_DONE
  ist_pause_put_start();
  records = march_record_count(2) + march_record_count(3);
  if (march_record_count(2) != 1 || march_record_count(3) != 1 || march_retention_found(2) != 1 ||
      march_retention_found(3) != 1) begin
    tb_error($sformatf("the model fails %0d and %0d reads of memories 2 and 3, expected one each",
                       march_record_count(2), march_record_count(3)));
  end
  void'(ist_put_wait(3000));
  void'(ist_put_wait(2000));
  timeout = 2000;
  void'(ist_put_wait_done(1, timeout));
  status_scan = ist_put_access(zero_values(), 1'b1);
  end_command = ist_put_end();
  ist_run(32'h0010_0000, 32'h0011_0000);
  ist_check_end(0, end_command, ist_recorded_words);
  for (int m = 0; m < 4; m++) begin
    check_accesses(m);
    void'(mem_check_times(m, "sequencer run"));
  end

  // the run's length against the model and the program's waits
  ist_pause_span(first, last, update);
  length = march_group_last(0, 0) - march_group_first(0, 0);
  $display("accesses in cycles %0d to %0d, start at %0d, sequencer done by %0d", first, last,
           update, ist_done_cycle);
  if (last - first != length) begin
    tb_error($sformatf("the run spans %0d cycles, the model %0d", last - first, length));
  end
  if (ist_done_cycle <= last || update - ist_start_cycle > 3000) begin
    tb_error($sformatf("sequencer started in %0d and done by %0d, March start in %0d and end in %0d",
                       ist_start_cycle, ist_done_cycle, update, last));
  end

  // the status the program recorded after WAIT_DONE
  ist_scan_values(status_scan, rvalues);
  status = rvalues[ctrl_status_slot(0)];
  if (status[CTRL_BUSY] !== 1'b0 || status[CTRL_DONE] !== 1'b1 || status[15] !== 1'b0 ||
      ctrl_fail(status) !== 8'b0000_1100) begin
    tb_error($sformatf("controller 0 status %h after WAIT_DONE", status[15:0]));
  end
  status = rvalues[fifo_status_slot(0)];
  if (status[FIFO_HEAD_VALID] !== 1'b1 || fifo_count(status) != records ||
      (fifo_head(status) !== 27'(march_record(2, 0)) &&
       fifo_head(status) !== 27'(march_record(3, 0)))) begin
    tb_error($sformatf("FIFO 0 count %0d head %s after WAIT_DONE, expected %0d records", fifo_count(
             status), record_text(fifo_head(status)), records));
  end
  reg_read("BIST_STATUS", word, 0);
  if (reg_get(word, "BIST_STATUS.busy") != 0 || reg_get(word, "BIST_STATUS.done") != 1 ||
      reg_get(word, "BIST_STATUS.pausing") != 0 || reg_get(word, "BIST_STATUS.fail") != 8'b0000_1100) begin
    tb_error($sformatf("BIST_STATUS[0] %h after the run", word));
  end
  for (int i = 0; i < records; i++) reg_write("FAILLOG_POP", reg_put("FAILLOG_POP.pop", 1), 0);
  reg_expect("FAILLOG_HEAD", 0, 0);

  // a WAIT_DONE alone times out in the first pause
  ist_program_reset();
  ist_pause_put_start();
  wait_command = ist_put_wait_done(1, timeout);
  void'(ist_put_end());
  ist_run(32'h0012_0000, 32'h0013_0000);
  ist_check_end(4, wait_command, 0);
  reg_read("BIST_STATUS", word, 0);
  if (reg_get(word, "BIST_STATUS.busy") != 1 || reg_get(word, "BIST_STATUS.pausing") != 1) begin
    tb_error($sformatf("BIST_STATUS[0] %h in cycle %0d after the WAIT_DONE timed out", word,
                       apb_done_cycle));
  end
  do begin
    wait_cycles(200);
    reg_read("BIST_STATUS", word, 0);
  end while (reg_get(word, "BIST_STATUS.busy") != 0 && bus_cycle < ist_done_cycle + 20_000);
  for (int m = 0; m < 4; m++) check_accesses(m);
  ist_pause_span(first, last, update);
  if (ist_done_cycle < update + timeout || ist_done_cycle > last) begin
    tb_error($sformatf("the WAIT_DONE ended by cycle %0d, the March started in %0d and ended in %0d",
                       ist_done_cycle, update, last));
  end
  ist_finish_checks();
endtask

task automatic run_ist_test(input string name, output bit found); /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "ist_play_stream": test_ist_play_stream();
    "ist_play_rate": test_ist_play_rate();
    "ist_march_wait": test_ist_march_wait();
    "ist_tap_preempt": test_ist_tap_preempt();
    "ist_pinbus_preempt": test_ist_pinbus_preempt();
    "ist_errors": test_ist_errors();
    "ist_resets": test_ist_resets();
    "ist_regs_header": test_ist_regs_header();
    "ist_regs": test_ist_regs();
    "ist_regs_misaligned": test_ist_regs_misaligned();
    "ist_result_outstanding": test_ist_result_outstanding();
    "ist_irq_contention": test_ist_irq_contention();
    "ist_faillog_pop": test_ist_faillog_pop();
    "ist_unit_status": test_ist_unit_status();
    "ist_build_ist0": test_ist_build_ist0();
    "ist_pause_retention": test_ist_pause_retention();
    default: found = 1'b0;
  endcase
endtask
