// Pause elements of the March microcode, checked against the March simulator's timing.

localparam int PT_PAUSING_BIT = 12;  // BIST_STATUS[c].pausing
localparam int PT_BUSY_BIT = 0;
localparam int PT_REFUSED_BIT = 10;
localparam int PT_CTRL_PAUSING = 15;  // controller status segment

// MONITORS
// Cycles are bus cycles. A memory model logs an access in cycle t as t + 1.
bit pt_watch = 1'b0;
int pt_controller = 0;
longint pt_hold_first = -1;  // cycle of pt_hold[0]
bit pt_hold[$];  // the checker's view of the traced controller's hold
longint pt_ready_rise[MEMORIES];  // cycle o_mem_ready last rose, -1 while low
bit pt_ready_fell;  // some memory left ready while watched

always @(posedge clk) begin : pt_monitor
  if (pt_watch) begin
    if (pt_hold.size() == 0) pt_hold_first = bus_cycle;
`ifndef GATE_NETLIST
    pt_hold.push_back(u_dut.u_hold_check.mem_hold[pt_controller] === 1'b1);
`else
    pt_hold.push_back(1'b0);  // the hold checker binds to the RTL only
`endif
    for (int m = 0; m < MEMORIES; m++) begin
      if (o_mem_ready[m] !== 1'b1) pt_ready_rise[m] = -1;
      else if (pt_ready_rise[m] < 0) pt_ready_rise[m] = bus_cycle;
      if (o_mem_ready[m] !== 1'b1) pt_ready_fell = 1'b1;
    end
  end
end

task automatic pt_watch_begin(input int c); /*verilator no_inline_task*/
  pt_controller = c;
  pt_hold.delete();
  pt_hold_first = -1;
  pt_ready_fell = 1'b0;
  foreach (pt_ready_rise[m]) pt_ready_rise[m] = -1;
  pt_watch = 1'b1;
endtask

function automatic bit pt_hold_at(longint cycle); /*verilator no_inline_task*/
  longint index = cycle - pt_hold_first;
  if (pt_hold_first < 0 || index < 0 || index >= pt_hold.size()) return 1'b1;
  return pt_hold[index];
endfunction

// Bus cycle of access index of memory m
function automatic longint pt_cycle(int m, int index); /*verilator no_inline_task*/
  return mem_access_cycle(m, index) - 1;
endfunction

// BIST_STATUS POLLS
bit pt_polling = 1'b0;
longint pt_poll_cycle[$];
logic [31:0] pt_poll_word[$];

// With pt_poll_scheduler set, SCHED_STATUS is polled instead.
bit pt_poll_scheduler = 1'b0;

task automatic pt_poll(input int c); /*verilator no_inline_task*/
  logic [31:0] word;
  logic slverr;
  logic [11:0] addr = pt_poll_scheduler ? SC_STATUS_ADDR : reg_addr("BIST_STATUS", c);
  pt_poll_cycle.delete();
  pt_poll_word.delete();
  while (pt_polling) begin
    apb_transfer(1'b0, addr, '0, -1, word, slverr);
    if (slverr !== 1'b0) tb_error($sformatf("status read at %h: pslverr %b", addr, slverr));
    pt_poll_cycle.push_back(apb_done_cycle);
    pt_poll_word.push_back(word);
  end
endtask

// PAUSE WINDOWS
// Cycles in which pausing must read 1, from the accesses of memory m, which
// must make every step of its group. The model places the pauses between
// accesses, and the ports place the accesses.
typedef struct {
  longint first;
  longint last;
} pt_window_t;

function automatic void pt_windows(int c, int m, inout pt_window_t windows[$]); /*verilator no_inline_task*/
  int g = plan_group[m];
  int size = march_access_count(m);
  longint lead = march_group_first(c, g) - 2;
  longint trail = march_group_end(c, g) - march_group_last(c, g) - 1;
  if (size == 0) return;
  if (lead > 0) windows.push_back('{pt_cycle(m, 0) - lead, pt_cycle(m, 0) - 1});
  for (int i = 0; i + 1 < size; i++) begin
    longint idle = march_access_time(m, i + 1) - march_access_time(m, i) - 1;
    if (idle > 0) windows.push_back('{pt_cycle(m, i) + 1, pt_cycle(m, i) + idle});
  end
  if (trail > 0) windows.push_back('{pt_cycle(m, size - 1) + 1, pt_cycle(m, size - 1) + trail});
endfunction

// Every poll well inside a window reads pausing 1, and every poll more than a
// cycle away from all of them reads 0. A read may show the register one cycle
// late, so the cycles next to a window's ends are not judged.
function automatic void pt_check_pausing(string label, pt_window_t windows[$], longint run_end); /*verilator no_inline_task*/
  int polls_in = 0;
  int polls_out = 0;
  int polls_after = 0;
  int errors = 0;
  foreach (pt_poll_cycle[i]) begin
    longint cycle = pt_poll_cycle[i];
    bit pausing = pt_poll_word[i][PT_PAUSING_BIT];
    bit near_window = 1'b0;
    bit in_window = 1'b0;
    foreach (windows[w]) begin
      if (cycle >= windows[w].first + 1 && cycle <= windows[w].last - 1) in_window = 1'b1;
      if (cycle >= windows[w].first - 1 && cycle <= windows[w].last + 1) near_window = 1'b1;
    end
    if (in_window) begin
      polls_in++;
      if (pausing !== 1'b1) errors++;
      if (pausing !== 1'b1 && errors <= 4)
        tb_error($sformatf("%s: pausing %b in cycle %0d, inside a pause", label, pausing, cycle));
    end else if (!near_window) begin
      polls_out++;
      if (cycle > run_end) polls_after++;
      if (pausing !== 1'b0) errors++;
      if (pausing !== 1'b0 && errors <= 4)
        tb_error($sformatf("%s: pausing %b in cycle %0d, outside every pause", label, pausing, cycle));
    end
  end
  $display("%s: %0d polls inside %0d pauses, %0d outside (%0d after the run), %0d wrong", label,
           polls_in, windows.size(), polls_out, polls_after, errors);
  if (polls_in == 0 || polls_after == 0) tb_error($sformatf("%s: the polls miss a pause or the run's end", label));
endfunction

// RUNS
int pt_none[$];  // no slot open

// Starts controller c as the March tests do, and keeps the start's call cycle
longint pt_call;

task automatic pt_run(input int c, input bit poll); /*verilator no_inline_task*/
  pt_watch_begin(c);
  pt_polling = poll;
  fork
    if (poll) pt_poll(c);
    begin
      pt_call = bus_cycle;
      mem_start(c);
      mem_drain(c);
      repeat (20) @(posedge clk);
      pt_polling = 1'b0;
    end
  join
  pt_watch = 1'b0;
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
    int m = SLOTS_PER_CONTROLLER * c + j;
    int size;
    mem_model_log_size(m, size);
    if (size > 0)
      $display("memory %0d: start call in cycle %0d, accesses in cycles %0d to %0d, ready in cycle %0d",
               m, pt_call, pt_cycle(m, 0), pt_cycle(m, size - 1), pt_ready_rise[m]);
  end
  mem_check_run(c, 1'b0);
endtask

// Access times of memory m against the model, and the cycle between the
// start call and its first access
task automatic pt_check_times(input int m, input string label, output longint first); /*verilator no_inline_task*/
  if (mem_check_times(m, label) == 0)
    $display("%s: memory %0d, %0d access times as the model gives them", label, m,
             march_access_count(m));
  first = pt_cycle(m, 0) - pt_call;
endtask

// Gap at each pause of memory m against the duration rule
function automatic void pt_check_gaps(int c, int m, string label); /*verilator no_inline_task*/
  int size = march_access_count(m);
  for (int i = 0; i + 1 < size; i++) begin
    int from = march_access_element(m, i);
    int to = march_access_element(m, i + 1);
    longint expected = 1;
    longint seen;
    if (to <= from + 1) continue;
    for (int e = from + 1; e < to; e++) expected += pt_duration(plan_element[c][e]);
    seen = pt_cycle(m, i + 1) - pt_cycle(m, i);
    $display("%s: elements %0d to %0d, %0d cycles from access to access, expected %0d", label,
             from, to, seen, expected);
    if (seen != expected)
      tb_error($sformatf("%s: memory %0d, %0d cycles from element %0d to %0d, expected %0d", label,
                         m, seen, from, to, expected));
  end
endfunction

// The specification's duration rule, apart from the model's
function automatic longint pt_duration(int code); /*verilator no_inline_task*/
  int exponent = (code >> 8) & 31;
  if (exponent > 18) exponent = 18;
  return longint'(16 + ((code >> 4) & 15)) <<< (exponent + 2);
endfunction

// DURATION
// Pauses of the smallest code and of the smallest and largest mantissa at
// exponents 0, 3, 6 and 8, each between two reads, the last one trailing.
task automatic test_pause_duration(); /*verilator no_inline_task*/
  int c = 2;
  int m = 16;
  int exponents[4] = '{0, 3, 6, 8};
  int e = 1;
  longint first;
  longint last_access;
  longint end_with;
  longint end_without;
  pt_window_t windows[$];
  logic [31:0] word;

  if (pt_duration(16'h0000) != 64 || march_pause_duration(16'h0A50) != 86016 ||
      march_pause_duration(16'h12F0) != 32505856 || march_pause_duration(16'hFFF1) != 32505856 ||
      march_pause_duration(16'hE001) != 64)
    tb_error("the model's pause durations differ from the specification's examples");

  mem_init();
  plan_enable[m] = 1'b1;
  plan_element[c][0] = element_value(1'b0, '{OP_W0});
  foreach (exponents[x]) begin
    plan_element[c][e] = pause_code(0, exponents[x]);
    plan_element[c][e+1] = element_value(1'b0, '{OP_R0});
    plan_element[c][e+2] = pause_code(15, exponents[x]);
    if (e + 3 < 16) plan_element[c][e+3] = element_value(1'b1, '{OP_R0});
    e += 4;
  end
  plan_last[c] = 15;
  for (int k = 0; k < 16; k++) begin
    if (march_pause_duration(plan_element[c][k]) != pt_duration(plan_element[c][k]))
      tb_error($sformatf("element %0d: model and rule differ", k));
  end
  mem_configure(c);
  pt_run(c, 1'b1);
  pt_check_times(m, "durations", first);
  pt_check_gaps(c, m, "durations");
  last_access = pt_cycle(m, march_access_count(m) - 1);
  end_with = pt_ready_rise[m] - last_access;
  pt_windows(c, m, windows);
  pt_check_pausing("durations", windows, last_access + pt_duration(plan_element[c][15]));
  if (pt_ready_fell == 1'b0) tb_error("memory never left ready during the run");

  // the same run without its trailing pause ends exactly that much earlier
  plan_last[c] = 14;
  mem_configure(c);
  pt_run(c, 1'b0);
  last_access = pt_cycle(m, march_access_count(m) - 1);
  end_without = pt_ready_rise[m] - last_access;
  $display("o_mem_ready rises %0d cycles after the last access with the trailing pause, %0d without",
           end_with, end_without);
  if (end_with - end_without != pt_duration(plan_element[c][15]))
    tb_error($sformatf("the trailing pause of %0d cycles moves the run's end by %0d cycles",
                       pt_duration(plan_element[c][15]), end_with - end_without));

  // pausing reads 0 once the run is over
  reg_read("BIST_STATUS", word, c);
  if (word[PT_PAUSING_BIT] !== 1'b0 || word[PT_BUSY_BIT] !== 1'b0)
    tb_error($sformatf("BIST_STATUS[%0d] %h after the run", c, word));
endtask

// LEADING, IN A ROW AND TRAILING
// Two groups, each with two leading pauses, two pauses in a row and a trailing
// pause. The second pause has its ignored bits set. The first group's access
// is compared with the same run without its leading pauses.
task automatic test_pause_boundaries(); /*verilator no_inline_task*/
  int c = 2;
  int m[2] = '{16, 20};
  longint first_with;
  longint first_without;
  longint model_with;
  longint gap;
  longint expected;
  logic [1023:0] status;
  pt_window_t windows[$];

  mem_init();
  plan_enable[m[0]] = 1'b1;
  plan_group[m[0]] = 1;
  plan_enable[m[1]] = 1'b1;
  plan_group[m[1]] = 3;
  plan_element[c][0] = 16'h0000;
  plan_element[c][1] = 16'hE001;
  plan_element[c][2] = element_value(1'b0, '{OP_W0});
  plan_element[c][3] = pause_code(5, 1);
  plan_element[c][4] = pause_code(2, 0);
  plan_element[c][5] = element_value(1'b1, '{OP_R0, OP_W1});
  plan_element[c][6] = pause_code(1, 2);
  plan_last[c] = 6;
  mem_configure(c);
  pt_run(c, 1'b1);
  foreach (m[k]) begin
    longint first;
    pt_check_times(m[k], "boundaries", first);
    pt_check_gaps(c, m[k], "boundaries");
    pt_windows(c, m[k], windows);
  end
  first_with = pt_cycle(m[0], 0) - pt_call;
  model_with = march_group_first(c, 1);

  // from group 1's last access over its trailing pause and group 3's leading pauses
  gap = pt_cycle(m[1], 0) - pt_cycle(m[0], march_access_count(m[0]) - 1);
  expected = march_group_grant(c, 3) + march_group_first(c, 3) -
             (march_group_grant(c, 1) + march_group_last(c, 1));
  $display("%0d cycles from group 1's last access to group 3's first, expected %0d", gap, expected);
  if (gap != expected)
    tb_error($sformatf("%0d cycles from group 1's last access to group 3's first, expected %0d",
                       gap, expected));
  pt_check_pausing("boundaries", windows,
                   pt_cycle(m[1], march_access_count(m[1]) - 1) + pt_duration(plan_element[c][6]));

  // pausing in the status segment, once the run is over
  mem_open('{ctrl_status_slot(c)});
  mem_seg_read(ctrl_status_slot(c), status);
  if (status[PT_CTRL_PAUSING] !== 1'b0 || status[CTRL_BUSY] !== 1'b0)
    tb_error($sformatf("controller %0d status %b after the run", c, status[15:0]));
  mem_open(pt_none);

  // With the scheduler on, group 1 releases its weight at its last access x:
  // running and total drop in cycle x + 2 and stay 0 through the trailing pause.
  // Group 3's request in cycle x + D + 1 is granted a cycle later.
  sc_collar_weight[m[0]] = 5;
  sc_collar_weight[m[1]] = 6;
  sc_budget = 40;
  sc_enable = 1'b1;
  sched_configure();
  pt_poll_scheduler = 1'b1;
  pt_run(c, 1'b1);
  pt_poll_scheduler = 1'b0;
  begin
    longint x = pt_cycle(m[0], march_access_count(m[0]) - 1);
    longint trail = pt_duration(plan_element[c][6]);
    longint g1 = pt_cycle(m[0], 0) - march_group_first(c, 1);
    int held = 0;
    int free = 0;
    int errors = 0;
    foreach (pt_poll_cycle[i]) begin
      longint cycle = pt_poll_cycle[i];
      sched_state_t state = sched_decode_apb(pt_poll_word[i]);
      bit running = state.running[c];
      if (cycle >= g1 + 3 && cycle <= x) begin
        held++;
        if (running !== 1'b1 || state.total != 5) errors++;
      end else if (cycle >= x + 3 && cycle <= x + trail) begin
        free++;
        if (running !== 1'b0 || state.total != 0) errors++;
      end
      if (errors == 1 && (cycle <= x || cycle >= x + 3)) begin
        tb_error($sformatf("SCHED_STATUS %s in cycle %0d, group 1 last access in cycle %0d",
                           sched_state_text(state), cycle, x));
        errors++;
      end
    end
    $display("SCHED_STATUS: %0d polls while group 1 runs, %0d in its trailing pause", held, free);
    if (held == 0 || free == 0) tb_error("the scheduler polls miss group 1 or its trailing pause");
    gap = pt_cycle(m[1], 0) - x;
    if (gap != expected + 1)
      tb_error($sformatf("scheduler on: %0d cycles from group 1's last access to group 3's first, expected %0d",
                         gap, expected + 1));
  end
  sc_enable = 1'b0;
  sched_configure();

  // without the leading pauses, the first access comes their length earlier
  for (int k = 0; k < 5; k++) plan_element[c][k] = plan_element[c][k+2];
  plan_element[c][5] = 16'h0000;
  plan_element[c][6] = 16'h0000;
  plan_last[c] = 4;
  mem_configure(c);
  pt_run(c, 1'b0);
  pt_check_times(m[0], "no leading pause", first_without);
  $display("first access %0d cycles after the start call with leading pauses, %0d without",
           first_with, first_without);
  if (first_with - first_without != model_with - march_group_first(c, 1) ||
      model_with - march_group_first(c, 1) != 128)
    tb_error($sformatf("leading pauses of %0d cycles move the first access by %0d cycles",
                       model_with - march_group_first(c, 1), first_with - first_without));
endtask

// RETENTION
// One cell of each of memories 0 to 3 (N 64) loses a 0 after T = 1024 cycles.
// March C- reads each cell at most about 4N after its write, a pause of 768
// keeps the gap below T, and a pause of 1024 takes every gap above it.
localparam longint PT_RETENTION = 1024;

function automatic int pt_fault_row(int m); /*verilator no_inline_task*/
  return 2 + 3 * m;
endfunction

function automatic int pt_fault_column(int m); /*verilator no_inline_task*/
  return 5 * m + 3;
endfunction

function automatic int pt_fault_addr(int m); /*verilator no_inline_task*/
  return (pt_fault_row(m) << mem_col_bits(m)) | (pt_fault_column(m) % (1 << mem_col_bits(m)));
endfunction

task automatic pt_retention_microcode(input int pause); /*verilator no_inline_task*/
  plan_element[0][0] = element_value(1'b0, '{OP_W0});
  plan_element[0][1] = pause;
  plan_element[0][2] = element_value(1'b0, '{OP_R0, OP_W1});
  plan_element[0][3] = pause;
  plan_element[0][4] = element_value(1'b1, '{OP_R1});
  for (int e = 5; e < 16; e++) plan_element[0][e] = 0;
  plan_last[0] = 4;
endtask

// Runs controller 0 with analysis, then checks the model's longest gaps
// against T and whether the cells are found
task automatic pt_retention_run(input string label, input bit found); /*verilator no_inline_task*/
  repair_configure(0);
  repair_run(0);
  for (int m = 0; m < 4; m++) begin
    longint longest = march_longest_gap(m, -1);
    longint at_cell = march_longest_gap(m, pt_fault_addr(m));
    $display("%s: memory %0d, longest gap %0d, %0d at the cell, %0d reads find it", label, m,
             longest, at_cell, march_retention_found(m));
    if (found && (at_cell <= PT_RETENTION || march_retention_found(m) == 0))
      tb_error($sformatf("%s: the model does not find memory %0d's cell", label, m));
    if (!found && (longest >= PT_RETENTION || march_retention_found(m) != 0 ||
                   march_record_count(m) != 0))
      tb_error($sformatf("%s: the model finds memory %0d's cell", label, m));
    if (found && bira_model_status(0, m) != STATUS_REPAIRED)
      tb_error($sformatf("%s: the model leaves memory %0d %0d", label, m, bira_model_status(0, m)));
  end
endtask

task automatic test_pause_retention(); /*verilator no_inline_task*/
  logic [37:0] applied[MEMORIES];
  repair_init();
  for (int m = 0; m < 4; m++) begin
    plan_enable[m] = 1'b1;
    mem_retention(m, pt_fault_row(m), pt_fault_column(m), 0, PT_RETENTION);
  end
  if (PT_RETENTION < 8 * mem_depth(0)) tb_error("T is below 8N");

  pt_retention_run("March C-", 1'b0);
  pt_retention_microcode(pause_code(8, 3));
  if (pt_duration(pause_code(8, 3)) > PT_RETENTION - 3 * mem_depth(0))
    tb_error("the short pause is longer than T - 3N");
  pt_retention_run("pause of 768", 1'b0);
  pt_retention_microcode(pause_code(0, 4));
  pt_retention_run("pause of 1024", 1'b1);

  repair_apply();
  for (int m = 0; m < MEMORIES; m++) applied[m] = repair_value[m];
  repair_program();
  repair_reset(1'b1);
  for (int m = 0; m < 4; m++) begin
    if (repair_value[m] !== 38'(fuse_value_recorded(m, longint'(applied[m]))))
      tb_error($sformatf("memory %0d lost its repair in the fuse", m));
  end
  repair_verify(0);
  for (int m = 0; m < 4; m++) begin
    if (march_record_count(m) != 0) tb_error($sformatf("memory %0d still fails after the repair", m));
  end
endtask

// REFUSAL
// A microcode without an access element up to last is refused: refused set,
// no other status bit, scheduler total or macro access changes.
task automatic pt_refused_start(input string label); /*verilator no_inline_task*/
  logic [1023:0] prior;
  logic [1023:0] after;
  logic [31:0] word;
  sched_state_t state;
  sched_state_t expected;
  int size;
  int c = 1;

  if (march_refused(c) != 1 || march_run(c) != -2)
    tb_error($sformatf("%s: the model does not refuse the microcode", label));
  for (int m = 0; m < MEMORIES; m++) mem_model_clear_log(m);
  mem_open('{ctrl_status_slot(c)});
  mem_seg_read(ctrl_status_slot(c), prior);
  sched_apb_status(expected, word);
  pt_watch_begin(c);
  mem_seg_rw(ctrl_status_slot(c), 1024'(1) << CTRL_START, after);
  for (int poll = 0; poll < 8; poll++) begin
    sched_apb_status(state, word);
    if (!sched_state_equal(state, expected))
      tb_error($sformatf("%s: SCHED_STATUS %s, before the start %s", label,
                         sched_state_text(state), sched_state_text(expected)));
    reg_read("BIST_STATUS", word, c);
    if (word[PT_BUSY_BIT] !== 1'b0 || word[PT_REFUSED_BIT] !== 1'b1 ||
        word[PT_PAUSING_BIT] !== 1'b0)
      tb_error($sformatf("%s: BIST_STATUS[%0d] %h, expected refused only", label, c, word));
  end
  mem_seg_read(ctrl_status_slot(c), after);
  pt_watch = 1'b0;
  mem_open(pt_none);
  if (prior[CTRL_REFUSED] !== 1'b0) tb_error($sformatf("%s: refused already set", label));
  if (after[CTRL_REFUSED] !== 1'b1 || after[CTRL_BUSY] !== 1'b0 ||
      after[13:2] !== prior[13:2] || after[PT_CTRL_PAUSING] !== 1'b0)
    tb_error($sformatf("%s: status %b, before the start %b", label, after[15:0], prior[15:0]));
  $display("%s: status %b before the start, %b after", label, prior[15:0], after[15:0]);
  if (pt_ready_fell) tb_error($sformatf("%s: a memory left ready", label));
  for (int m = 0; m < MEMORIES; m++) begin
    mem_model_log_size(m, size);
    if (size != 0) tb_error($sformatf("%s: memory %0d made %0d accesses", label, m, size));
  end
endtask

task automatic pt_reset_microcode(input int c); /*verilator no_inline_task*/
  logic [1023:0] reset_value = march_c_minus();
  for (int e = 0; e < 16; e++) plan_element[c][e] = int'(reset_value[16*e+:16]);
  plan_last[c] = 5;
endtask

task automatic test_pause_refusal(); /*verilator no_inline_task*/
  int c = 1;
  mem_init();
  for (int m = 8; m < 11; m++) plan_enable[m] = 1'b1;
  plan_group[10] = 2;
  mem_fault(9, FAULT_STUCK, 3, 5, 1);
  sc_collar_weight[8] = 3;
  sc_collar_weight[9] = 4;
  sc_collar_weight[10] = 5;
  sc_budget = 20;
  sc_enable = 1'b1;
  sched_configure();
  mem_configure(c);
  mem_run(c, 1'b1);

  // pauses only
  for (int e = 0; e < 4; e++) plan_element[c][e] = pause_code(e, e % 2);
  plan_last[c] = 3;
  mem_configure(c);
  pt_refused_start("pauses only");

  // an accepted start clears refused, so the next refusal sets it again
  pt_reset_microcode(c);
  mem_configure(c);
  mem_run(c, 1'b1);

  // every access element past last
  plan_element[c][0] = pause_code(3, 0);
  plan_element[c][1] = 16'h0000;
  plan_last[c] = 1;
  mem_configure(c);
  pt_refused_start("access past last");

  // a normal run then passes
  pt_reset_microcode(c);
  mem_configure(c);
  mem_run(c, 1'b1);
endtask

// HOLD AT THE BOUNDARY
// The last ten reads of each r0 element fail on two collars, so the log-only
// FIFO is full when a pause begins and still full when it ends. At each pause
// the first access after it must come as the hold rule places it: on the bus
// in the first cycle from x + D with hold low, issued in the next cycle with
// hold low.
task automatic test_pause_hold(input int latency); /*verilator no_inline_task*/
  int c = 1;
  int base = latency == 2 ? 12 : 8;
  int depth;
  int held_before = 0;
  int held_after = 0;
  int size;

  mem_init();
  for (int m = base; m < base + 3; m++) begin
    plan_enable[m] = 1'b1;
    plan_latency2[m] = latency == 2;
  end
  plan_element[c][0] = element_value(1'b0, '{OP_W0});
  plan_element[c][1] = element_value(1'b0, '{OP_R0});
  plan_element[c][2] = 16'h0000;
  plan_element[c][3] = element_value(1'b0, '{OP_R0});
  plan_element[c][4] = pause_code(3, 0);
  plan_element[c][5] = element_value(1'b1, '{OP_R0});
  plan_last[c] = 5;
  depth = mem_depth(base);
  for (int i = depth - 10; i < depth; i++) begin
    stuck_for_r0(base, i, i % mem_width(base));
    stuck_for_r0(base + 1, i, (i + 3) % mem_width(base));
  end
  mem_configure(c);
  pt_run(c, 1'b0);
  if (fifo_depth_seen[c] < FIFO_DEPTH)
    tb_error($sformatf("the FIFO never filled (at most %0d records)", fifo_depth_seen[c]));

  size = march_access_count(base + 2);
  for (int i = 0; i + 1 < size; i++) begin
    int from = march_access_element(base + 2, i);
    int to = march_access_element(base + 2, i + 1);
    longint x;
    longint pause = 0;
    longint placed;
    longint issue;
    longint seen;
    if (to <= from + 1) continue;
    for (int e = from + 1; e < to; e++) pause += pt_duration(plan_element[c][e]);
    x = pt_cycle(base + 2, i);
    seen = pt_cycle(base + 2, i + 1);
    placed = x + pause;
    while (pt_hold_at(placed) && placed < seen) placed++;
    issue = placed + 1;
    while (pt_hold_at(issue) && issue < seen + 1) issue++;
    if (pt_hold_at(x - 1)) held_before++;
    if (pt_hold_at(x + pause)) held_after++;
    $display("pause of %0d after cycle %0d: hold %0d before it and %0d at its end, next access %0d, expected %0d",
             pause, x, pt_hold_at(x - 1), pt_hold_at(x + pause), seen, issue);
    if (seen < x + pause + 1) tb_error($sformatf("the pause after cycle %0d is shortened", x));
    if (seen != issue)
      tb_error($sformatf("the first access after the pause from cycle %0d is in cycle %0d, expected %0d",
                         x, seen, issue));
  end
  if (held_before == 0) tb_error("no read before a pause was held");
  if (held_after == 0) tb_error("hold was low at the end of every pause");
endtask

// DISPATCH
task automatic run_pause_test(input string name, output bit found); /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "pause_duration": test_pause_duration();
    "pause_boundaries": test_pause_boundaries();
    "pause_retention": test_pause_retention();
    "pause_refusal": test_pause_refusal();
    "pause_hold_lat1": test_pause_hold(1);
    "pause_hold_lat2": test_pause_hold(2);
    default: found = 1'b0;
  endcase
endtask
