// Memory-path tests, checked against the March simulator.

// SLOTS
function automatic int ctrl_config_slot(int c); /*verilator no_inline_task*/
  return 17 + 20 * c;
endfunction

function automatic int ctrl_status_slot(int c); /*verilator no_inline_task*/
  return 18 + 20 * c;
endfunction

function automatic int fifo_config_slot(int c); /*verilator no_inline_task*/
  return 19 + 20 * c;
endfunction

function automatic int fifo_status_slot(int c); /*verilator no_inline_task*/
  return 20 + 20 * c;
endfunction

function automatic int collar_config_slot(int m); /*verilator no_inline_task*/
  return 21 + 20 * (m / SLOTS_PER_CONTROLLER) + 2 * (m % SLOTS_PER_CONTROLLER);
endfunction

function automatic int collar_status_slot(int m); /*verilator no_inline_task*/
  return collar_config_slot(m) + 1;
endfunction

// SETUP ACCESS
// Every scan of these tests runs in this one process. The simulators inline
// tasks at each call, and the scan code is large.
localparam int NET_CALL_OPEN = 0;
localparam int NET_CALL_RW = 1;
localparam int NET_CALL_RW_ALL = 2;

bit net_call_pending = 1'b0;
int net_call_op;
int net_call_slot;
int net_call_slots[$];
logic [1023:0] net_call_wvalue;
logic [1023:0] net_call_rvalue;
seg_array_t net_call_wvalues;
seg_array_t net_call_rvalues;

initial begin : mem_net_server
  forever begin
    wait (net_call_pending);
    case (net_call_op)
      NET_CALL_OPEN: net_open(net_call_slots);
      NET_CALL_RW: seg_rw(net_call_slot, net_call_wvalue, net_call_rvalue);
      default: net_rw_all(net_call_wvalues, net_call_rvalues);
    endcase
    net_call_pending = 1'b0;
  end
end

task automatic mem_net_call(input int op); /*verilator no_inline_task*/
  net_call_op = op;
  net_call_pending = 1'b1;
  wait (!net_call_pending);
endtask

task automatic mem_open(input int slots[$]); /*verilator no_inline_task*/
  net_call_slots = slots;
  mem_net_call(NET_CALL_OPEN);
endtask

task automatic mem_seg_rw(input int slot, input logic [1023:0] wvalue,
                          output logic [1023:0] rvalue); /*verilator no_inline_task*/
  net_call_slot   = slot;
  net_call_wvalue = wvalue;
  mem_net_call(NET_CALL_RW);
  rvalue = net_call_rvalue;
endtask

task automatic mem_seg_read(input int slot, output logic [1023:0] value); /*verilator no_inline_task*/
  mem_seg_rw(slot, seg_is_config(slot) ? net_config[slot] : '0, value);
endtask

task automatic mem_seg_write(input int slot, input logic [1023:0] value); /*verilator no_inline_task*/
  logic [1023:0] rvalue;
  mem_seg_rw(slot, value, rvalue);
endtask

task automatic mem_rw_all(input seg_array_t wvalues, output seg_array_t rvalues); /*verilator no_inline_task*/
  net_call_wvalues = wvalues;
  mem_net_call(NET_CALL_RW_ALL);
  rvalues = net_call_rvalues;
endtask

// STATUS FIELDS
localparam int CTRL_START = 0;
localparam int CTRL_BUSY = 1;
localparam int CTRL_DONE = 2;
localparam int CTRL_REFUSED = 14;
localparam int FIFO_POP = 0;
localparam int FIFO_HEAD_VALID = 1;
localparam int COLLAR_FAIL = 0;
localparam int COLLAR_READY = 1;

function automatic logic [7:0] ctrl_fail(logic [1023:0] status); /*verilator no_inline_task*/
  return status[10:3];
endfunction

function automatic int ctrl_group(logic [1023:0] status); /*verilator no_inline_task*/
  return int'(status[13:11]);
endfunction

function automatic int fifo_count(logic [1023:0] status); /*verilator no_inline_task*/
  return int'(status[5:2]);
endfunction

function automatic logic [26:0] fifo_head(logic [1023:0] status); /*verilator no_inline_task*/
  return status[32:6];
endfunction

function automatic string record_text(logic [26:0] record); /*verilator no_inline_task*/
  return $sformatf(
      "{slot %0d row %0d first %0d last %0d more %0d}",
      record[26:24],
      record[23:13],
      record[12:7],
      record[6:1],
      record[0]
  );
endfunction

// OPERATIONS
localparam int OP_R0 = 0;
localparam int OP_W0 = 1;
localparam int OP_R1 = 2;
localparam int OP_W1 = 3;

function automatic int element_value(bit down, int ops[$]); /*verilator no_inline_task*/
  int value = int'(down) | (ops.size() << 1);
  foreach (ops[k]) value |= ops[k] << (2 * k + 4);
  return value;
endfunction

// TEST PLAN
int plan_element[CONTROLLERS][16];
int plan_last[CONTROLLERS];
int plan_background[CONTROLLERS];
bit plan_fast_row[CONTROLLERS];
int plan_xor_mask[CONTROLLERS];
bit plan_enable[MEMORIES];
int plan_group[MEMORIES];
bit plan_latency2[MEMORIES];
logic [1023:0] plan_chain;

// RUN RESULTS
int got_records[MEMORIES][$];
logic [1023:0] run_status[CONTROLLERS];
longint group_span[CONTROLLERS][8];
int fifo_depth_seen[CONTROLLERS];

task automatic mem_wait_ready(input int limit = 5000); /*verilator no_inline_task*/
  int waited = 0;
  while (o_mem_ready !== '1 && waited < limit) begin
    @(negedge clk);
    waited++;
  end
  if (o_mem_ready !== '1) begin
    tb_error($sformatf("memories not ready %0d cycles after the reset: %b", limit, o_mem_ready));
  end
endtask

// Empties every memory, resets the plan to March C- and the simulator to match
task automatic do_init(); /*verilator no_inline_task*/
  march_reset();
  march_record_rule(0);
  for (int m = 0; m < MEMORIES; m++) begin
    if (march_set_memory(m, spec_row_bits(m), mem_col_bits(m), mem_width(m)) != 0) begin
      tb_error($sformatf("March simulator refused memory %0d", m));
    end
    mem_model_clear(m);
    mem_model_latency(m, 1);
    plan_enable[m] = 1'b0;
    plan_group[m] = 0;
    plan_latency2[m] = 1'b0;
    got_records[m].delete();
  end
  for (int c = 0; c < CONTROLLERS; c++) begin
    logic [1023:0] reset_value = march_c_minus();
    for (int e = 0; e < 16; e++) plan_element[c][e] = int'(reset_value[16*e+:16]);
    plan_last[c] = 5;
    plan_background[c] = 0;
    plan_fast_row[c] = 1'b0;
    plan_xor_mask[c] = 0;
  end
  plan_chain = '0;
  mem_wait_ready();
endtask

// CONFIGURATION
function automatic logic [1023:0] ctrl_config_value(int c); /*verilator no_inline_task*/
  logic [1023:0] value = '0;
  for (int e = 0; e < 16; e++) value[16*e+:16] = 16'(plan_element[c][e]);
  value[259:256] = 4'(plan_last[c]);
  value[261:260] = 2'(plan_background[c]);
  value[262] = plan_fast_row[c];
  value[276:263] = 14'(plan_xor_mask[c]);
  return value;
endfunction

function automatic logic [1023:0] collar_config_value(int m); /*verilator no_inline_task*/
  logic [1023:0] value = '0;
  value[0]   = plan_enable[m];
  value[3:1] = 3'(plan_group[m]);
  value[4]   = plan_latency2[m];
  return value;
endfunction

// Writes the controller, its FIFO (log only) and its eight collars in one scan
task automatic do_configure(input int c); /*verilator no_inline_task*/
  int slots[$];
  seg_array_t wvalues;
  seg_array_t rvalues;

  slots.push_back(ctrl_config_slot(c));
  slots.push_back(fifo_config_slot(c));
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
    slots.push_back(collar_config_slot(SLOTS_PER_CONTROLLER * c + j));
  end
  mem_open(slots);
  wvalues = net_shift_back_values();
  wvalues[ctrl_config_slot(c)] = ctrl_config_value(c);
  wvalues[fifo_config_slot(c)] = 1024'(1);
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
    int m = SLOTS_PER_CONTROLLER * c + j;
    wvalues[collar_config_slot(m)] = collar_config_value(m);
  end
  mem_rw_all(wvalues, rvalues);

  // the closing scan reads every written segment back
  slots.delete();
  mem_open(slots);

  for (int e = 0; e < 16; e++) march_set_element(c, e, plan_element[c][e]);
  march_set_control(c, plan_last[c], plan_background[c], int'(plan_fast_row[c]), plan_xor_mask[c]);
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
    int m = SLOTS_PER_CONTROLLER * c + j;
    march_set_collar(m, int'(plan_enable[m]), plan_group[m]);
    march_set_latency2(m, int'(plan_latency2[m]));
    mem_model_latency(m, plan_latency2[m] ? 2 : 1);
  end
endtask

// REPAIR CHAIN
function automatic logic [1023:0] chain_with_repair(
    logic [1023:0] chain, int m, int row_en, int row0, int row1, int io_en, int io0, int io1); /*verilator no_inline_task*/
  int offset = spec_shadow_offset(m);
  int rows = spec_row_bits(m);
  int ios = spec_io_bits(m);
  chain[offset+:2]   = 2'(row_en);
  chain[offset+2+:2] = 2'(io_en);
  for (int b = 0; b < rows; b++) begin
    chain[offset+4+b] = row0[b];
    chain[offset+4+rows+b] = row1[b];
  end
  for (int b = 0; b < ios; b++) begin
    chain[offset+4+2*rows+b] = io0[b];
    chain[offset+4+2*rows+ios+b] = io1[b];
  end
  return chain;
endfunction

// Writes the chain, checks the repair ports and gives the simulator the same repairs
task automatic do_set_chain(input logic [1023:0] chain); /*verilator no_inline_task*/
  int slots[$];
  chain &= seg_mask(CHAIN_SLOT);
  slots.push_back(CHAIN_SLOT);
  mem_open(slots);
  mem_seg_write(CHAIN_SLOT, chain);
  slots.delete();
  mem_open(slots);
  chain_check_ports(chain);
  plan_chain = chain;
  for (int m = 0; m < MEMORIES; m++) begin
    int offset = spec_shadow_offset(m);
    int rows = spec_row_bits(m);
    int ios = spec_io_bits(m);
    int row0 = 0;
    int row1 = 0;
    int io0 = 0;
    int io1 = 0;
    for (int b = 0; b < rows; b++) begin
      row0[b] = chain[offset+4+b];
      row1[b] = chain[offset+4+rows+b];
    end
    for (int b = 0; b < ios; b++) begin
      io0[b] = chain[offset+4+2*rows+b];
      io1[b] = chain[offset+4+2*rows+ios+b];
    end
    march_set_repair(m, int'(chain[offset+:2]), row0, row1, int'(chain[offset+2+:2]), io0, io1);
  end
endtask

// RUN
// Predicts the run, clears the logs and starts the controller
task automatic do_start(input int c); /*verilator no_inline_task*/
  int slots[$];
  logic [1023:0] status;
  if (march_run(c) < 0) tb_error($sformatf("March simulator refused controller %0d's run", c));
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
    int m = SLOTS_PER_CONTROLLER * c + j;
    mem_model_clear_log(m);
    got_records[m].delete();
  end
  fifo_depth_seen[c] = 0;
  slots.push_back(ctrl_status_slot(c));
  slots.push_back(fifo_status_slot(c));
  mem_open(slots);
  net_chain_locked = 1'b1;
  mem_seg_rw(ctrl_status_slot(c), 1024'(1) << CTRL_START, status);
  if (status[CTRL_BUSY] !== 1'b0) tb_error($sformatf("controller %0d busy before its start", c));
endtask

function automatic void take_record(int c, logic [1023:0] status); /*verilator no_inline_task*/
  logic [26:0] record = fifo_head(status);
  int count = fifo_count(status);
  got_records[SLOTS_PER_CONTROLLER*c+int'(record[26:24])].push_back(int'(record));
  if (count < 1 || count > FIFO_DEPTH) begin
    tb_error($sformatf("FIFO %0d holds a record but its count is %0d", c, count));
  end
  if (count > fifo_depth_seen[c]) fifo_depth_seen[c] = count;
endfunction

// Pops records through the FIFO status segment until the run has ended and the
// FIFO is empty. With peek set, each pop is preceded by a read without pop, and
// the two must show the same head.
task automatic do_drain(input int c, input bit peek); /*verilator no_inline_task*/
  logic [1023:0] status;
  logic [1023:0] looked;
  forever begin
    if (peek) mem_seg_rw(fifo_status_slot(c), '0, looked);
    mem_seg_rw(fifo_status_slot(c), 1024'(1) << FIFO_POP, status);
    if (peek && looked[FIFO_HEAD_VALID] === 1'b1 && (status[FIFO_HEAD_VALID] !== 1'b1 || fifo_head(
            status
        ) !== fifo_head(
            looked
        ))) begin
      tb_error($sformatf(
               "FIFO %0d head changed without a pop: %s then %s",
               c,
               record_text(
                   fifo_head(looked)
               ),
               record_text(
                   fifo_head(status)
               )
               ));
    end
    if (status[FIFO_HEAD_VALID] === 1'b1) begin
      take_record(c, status);
      continue;
    end
    if (fifo_count(status) != 0)
      tb_error($sformatf("FIFO %0d empty with count %0d", c, fifo_count(status)));
    mem_seg_read(ctrl_status_slot(c), status);
    run_status[c] = status;
    if (status[CTRL_BUSY] === 1'b1) continue;
    mem_seg_rw(fifo_status_slot(c), 1024'(1) << FIFO_POP, status);
    if (status[FIFO_HEAD_VALID] === 1'b1) begin
      take_record(c, status);
      continue;
    end
    break;
  end
  net_chain_locked = 1'b0;
endtask

// CHECKS
task automatic check_records(input int c); /*verilator no_inline_task*/
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
    int m = SLOTS_PER_CONTROLLER * c + j;
    int expected_count = march_record_count(m);
    int shown = 0;
    if (expected_count > 0) $display("memory %0d: %0d fault records expected", m, expected_count);
    if (got_records[m].size() != expected_count) begin
      tb_error(
          $sformatf(
          "memory %0d: %0d fault records, expected %0d", m, got_records[m].size(), expected_count));
    end
    for (int i = 0; i < expected_count && i < got_records[m].size() && shown < 5; i++) begin
      int expected = march_record(m, i);
      if (got_records[m][i] != expected) begin
        tb_error($sformatf(
                 "memory %0d record %0d is %s, expected %s",
                 m,
                 i,
                 record_text(
                     27'(got_records[m][i])
                 ),
                 record_text(
                     27'(expected)
                 )
                 ));
        shown++;
      end
    end
  end
endtask

task automatic check_accesses(input int m); /*verilator no_inline_task*/
  int size;
  int expected_count = march_access_count(m);
  int errors;
  mem_model_log_size(m, size);
  if (size != expected_count) begin
    tb_error($sformatf("memory %0d: %0d macro accesses, expected %0d", m, size, expected_count));
  end
  for (int i = 0; i < size && i < expected_count; i++) begin
    longint cycle;
    bit write;
    logic [13:0] addr;
    logic [63:0] wdata;
    mem_model_access(m, i, cycle, write, addr, wdata);
    if (write != march_access_write(
            m, i
        ) || int'(addr) != march_access_addr(
            m, i
        ) || (write && wdata !== 64'(march_access_wdata(
            m, i
        )))) begin
      tb_error($sformatf(
               "memory %0d access %0d (cycle %0d) is %s %h data %h, expected %s %h data %h",
               m,
               i,
               cycle,
               write ? "write" : "read",
               addr,
               wdata,
               march_access_write(
                   m, i
               ) ? "write" : "read",
               march_access_addr(
                   m, i
               ),
               march_access_wdata(
                   m, i
               )
               ));
      break;
    end
  end
  mem_model_errors(m, errors);
  if (errors != 0) tb_error($sformatf("memory %0d model saw %0d port errors", m, errors));
endtask

// Groups in increasing order, collars of a group in lock step, and the
// March C- budget of 10 N + 64 cycles per group when budget is set
task automatic check_groups(input int c, input bit budget); /*verilator no_inline_task*/
  longint previous_last = -1;
  for (int g = 0; g < 8; g++) begin
    int depth = march_depth(c, g);
    longint first = -1;
    longint last = -1;
    longint step_cycle[int];
    group_span[c][g] = 0;
    if (depth == 0) continue;
    for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
      int m = SLOTS_PER_CONTROLLER * c + j;
      int size;
      if (!plan_enable[m] || plan_group[m] != g) continue;
      mem_model_log_size(m, size);
      for (int i = 0; i < size && i < march_access_count(m); i++) begin
        longint cycle;
        bit write;
        logic [13:0] addr;
        logic [63:0] wdata;
        int step = march_access_step(m, i);
        mem_model_access(m, i, cycle, write, addr, wdata);
        if (first < 0 || cycle < first) first = cycle;
        if (cycle > last) last = cycle;
        if (!step_cycle.exists(step)) begin
          step_cycle[step] = cycle;
        end else if (step_cycle[step] != cycle) begin
          tb_error($sformatf(
                   "group %0d: memory %0d does step %0d in cycle %0d, another in %0d",
                   g,
                   m,
                   step,
                   cycle,
                   step_cycle[step]
                   ));
          break;
        end
      end
    end
    if (first < 0) continue;
    group_span[c][g] = last - first + 1;
    if (first <= previous_last) begin
      tb_error($sformatf("controller %0d group %0d starts before the previous group ended", c, g));
    end
    previous_last = last;
    if (budget && group_span[c][g] > 10 * depth + 64) begin
      tb_error($sformatf(
               "controller %0d group %0d took %0d cycles, budget %0d",
               c,
               g,
               group_span[c][g],
               10 * depth + 64
               ));
    end
    $display("controller %0d group %0d: N %0d, %0d cycles", c, g, depth, group_span[c][g]);
  end
endtask

task automatic check_status(input int c); /*verilator no_inline_task*/
  logic [1023:0] status = run_status[c];
  int last_group = 0;
  logic [7:0] fail = '0;
  for (int g = 0; g < 8; g++) if (march_depth(c, g) != 0) last_group = g;
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
    fail[j] = march_record_count(SLOTS_PER_CONTROLLER * c + j) > 0;
  end
  if (status[CTRL_BUSY] !== 1'b0 || status[CTRL_DONE] !== 1'b1 || status[CTRL_REFUSED] !== 1'b0 ||
      ctrl_fail(
          status
      ) !== fail || ctrl_group(
          status
      ) != last_group) begin
    tb_error($sformatf(
             "controller %0d status busy %b done %b refused %b fail %b group %0d, expected 0 1 0 %b %0d",
             c,
             status[CTRL_BUSY],
             status[CTRL_DONE],
             status[CTRL_REFUSED],
             ctrl_fail(
                 status
             ),
             ctrl_group(
                 status
             ),
             fail,
             last_group
             ));
  end
endtask

task automatic do_check(input int c, input bit budget); /*verilator no_inline_task*/
  check_records(c);
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) check_accesses(SLOTS_PER_CONTROLLER * c + j);
  check_groups(c, budget);
  check_status(c);
endtask


// RUN SERVER
// The helpers above run in this one process, for the same reason as the
// setup accesses.
localparam int MEM_CALL_INIT = 0;
localparam int MEM_CALL_CONFIGURE = 1;
localparam int MEM_CALL_CHAIN = 2;
localparam int MEM_CALL_START = 3;
localparam int MEM_CALL_DRAIN = 4;
localparam int MEM_CALL_CHECK = 5;

bit mem_call_pending = 1'b0;
int mem_call_op;
int mem_call_controller;
bit mem_call_flag;
logic [1023:0] mem_call_chain;

initial begin : mem_run_server
  forever begin
    wait (mem_call_pending);
    case (mem_call_op)
      MEM_CALL_INIT: do_init();
      MEM_CALL_CONFIGURE: do_configure(mem_call_controller);
      MEM_CALL_CHAIN: do_set_chain(mem_call_chain);
      MEM_CALL_START: do_start(mem_call_controller);
      MEM_CALL_DRAIN: do_drain(mem_call_controller, mem_call_flag);
      default: do_check(mem_call_controller, mem_call_flag);
    endcase
    mem_call_pending = 1'b0;
  end
end

task automatic mem_call(input int op, input int c = 0, input bit flag = 1'b0); /*verilator no_inline_task*/
  mem_call_op = op;
  mem_call_controller = c;
  mem_call_flag = flag;
  mem_call_pending = 1'b1;
  wait (!mem_call_pending);
endtask

task automatic mem_init(); /*verilator no_inline_task*/
  mem_call(MEM_CALL_INIT);
endtask

task automatic mem_configure(input int c); /*verilator no_inline_task*/
  mem_call(MEM_CALL_CONFIGURE, c);
endtask

task automatic mem_set_chain(input logic [1023:0] chain); /*verilator no_inline_task*/
  mem_call_chain = chain;
  mem_call(MEM_CALL_CHAIN);
endtask

task automatic mem_start(input int c); /*verilator no_inline_task*/
  mem_call(MEM_CALL_START, c);
endtask

task automatic mem_drain(input int c, input bit peek = 1'b0); /*verilator no_inline_task*/
  mem_call(MEM_CALL_DRAIN, c, peek);
endtask

task automatic mem_check_run(input int c, input bit budget); /*verilator no_inline_task*/
  mem_call(MEM_CALL_CHECK, c, budget);
endtask

task automatic mem_run(input int c, input bit budget, input bit peek = 1'b0); /*verilator no_inline_task*/
  mem_start(c);
  mem_drain(c, peek);
  mem_check_run(c, budget);
endtask

// TESTS
task automatic test_marchc_one(); /*verilator no_inline_task*/
  mem_init();
  plan_enable[0] = 1'b1;
  mem_configure(0);
  mem_run(0, 1'b1);
endtask

// Read data bits above each memory's width are driven high and must be ignored.
task automatic test_marchc_eight(); /*verilator no_inline_task*/
  mem_init();
  for (int m = 0; m < 8; m++) begin
    plan_enable[m] = 1'b1;
    mem_model_fill_unused(m, 1'b1);
  end
  mem_configure(0);
  mem_run(0, 1'b1);
endtask

task automatic test_marchc_groups(); /*verilator no_inline_task*/
  mem_init();
  for (int m = 0; m < 8; m++) begin
    plan_enable[m] = 1'b1;
    plan_group[m]  = m < 4 ? 2 : 5;
  end
  for (int m = 16; m < 24; m++) begin
    plan_enable[m] = 1'b1;
    plan_group[m]  = m < 20 ? 6 : 1;
  end
  mem_configure(0);
  mem_configure(2);
  mem_run(0, 1'b1);
  mem_run(2, 1'b1);
endtask

task automatic test_fault_types(); /*verilator no_inline_task*/
  logic [1023:0] chain = '0;
  mem_init();
  for (int m = 0; m < 8; m++) plan_enable[m] = 1'b1;

  // stuck-at cells
  mem_fault(0, FAULT_STUCK, 3, 9, 1);
  mem_fault(0, FAULT_STUCK, 10, 20, 0);
  // transitions
  mem_fault(1, FAULT_NO_RISE, 2, 5, 0);
  mem_fault(1, FAULT_NO_FALL, 7, 33, 0);
  // couplings, inverting and forcing
  mem_fault(2, FAULT_COUPLE_RISE, 9, 12, 2, 4, 12);
  mem_fault(2, FAULT_COUPLE_FALL, 1, 40, 1, 14, 7);
  // three and two failing I/Os in one word
  mem_fault(3, FAULT_STUCK, 6, 9, 1);
  mem_fault(3, FAULT_STUCK, 6, 21, 1);
  mem_fault(3, FAULT_STUCK, 6, 37, 1);
  mem_fault(3, FAULT_STUCK, 12, 3, 1);
  mem_fault(3, FAULT_STUCK, 12, 63, 1);
  // stuck I/O, also seen through a spare row
  mem_fault(4, FAULT_IO, 0, 7, 0);
  chain = chain_with_repair(chain, 4, 1, 5, 0, 0, 0, 0);
  // fault in a spare row that replaces a faulty row
  mem_fault(5, FAULT_STUCK, 8, 6, 1);
  mem_fault(5, FAULT_STUCK, 2, 10, 1);
  chain = chain_with_repair(chain, 5, 1, 2, 0, 0, 0, 0);
  // fault in a spare I/O that replaces a stuck I/O
  mem_fault(6, FAULT_IO, 0, 3, 0);
  mem_fault(6, FAULT_STUCK, 20, 37, 1);
  chain = chain_with_repair(chain, 6, 0, 0, 0, 2, 0, 3);
  // fault where spare row 1 meets spare I/O 0
  mem_fault(7, FAULT_STUCK, 33, 34, 0);
  chain = chain_with_repair(chain, 7, 2, 0, 30, 1, 0, 0);

  mem_set_chain(chain);
  mem_configure(0);
  mem_run(0, 1'b0);
endtask

// Random algorithm whose reads expect what the last write left
task automatic test_programmed(); /*verilator no_inline_task*/
  mem_init();
  foreach (plan_enable[m]) plan_enable[m] = 1'b0;
  plan_enable[0] = 1'b1;
  plan_enable[4] = 1'b1;
  plan_enable[6] = 1'b1;
  plan_group[0]  = 1;
  plan_group[4]  = 1;
  plan_group[6]  = 1;
  plan_enable[2] = 1'b1;
  plan_enable[5] = 1'b1;
  plan_group[2]  = 3;
  plan_group[5]  = 3;

  for (int run = 0; run < 4; run++) begin
    int value = 0;
    for (int e = 0; e < 16; e++) begin
      int ops[$];
      for (int k = 0; k < 6; k++) begin
        if ((e == 0 && k == 0) || $urandom_range(1)) begin
          value = $urandom_range(1);
          ops.push_back(value ? OP_W1 : OP_W0);
        end else begin
          ops.push_back(value ? OP_R1 : OP_R0);
        end
      end
      plan_element[0][e] = element_value(1'($urandom_range(1)), ops);
    end
    plan_last[0] = 15;
    plan_background[0] = run;
    plan_fast_row[0] = run % 2 == 1;
    plan_xor_mask[0] = $urandom_range(16383, 1);
    $display("run %0d: background %0d, fast row %0d, mask %h", run, plan_background[0],
             plan_fast_row[0], plan_xor_mask[0]);
    mem_configure(0);
    mem_run(0, 1'b0);
  end
endtask

// Two collars fail in the same cycles while the FIFO is full, one of them with
// a stuck I/O, and the last element reads back to back after a direction change.
// The last two reads of the element before the change fail, so that a record
// still waits when the last one reaches compare, and the pause that follows
// spans the change. A run without faults gives the gaps that are not pauses.
task automatic test_hold(input int latency); /*verilator no_inline_task*/
  int base = latency == 2 ? 12 : 8;
  int pauses;
  int spanning;
  mem_init();
  for (int m = base; m < base + 3; m++) begin
    plan_enable[m]   = 1'b1;
    plan_latency2[m] = latency == 2;
  end
  plan_element[1][6] = element_value(1'b1, '{OP_R0, OP_R0, OP_R0});
  plan_last[1] = 6;
  mem_configure(1);
  mem_run(1, 1'b0);
  pause_take_quiet(base);

  for (int m = base; m < base + 2; m++) begin
    mem_fault(m, FAULT_STUCK, 0, 0, 1);
    mem_fault(m, FAULT_STUCK, 5, 7, 1);
    mem_fault(m, FAULT_STUCK, 9, 12, 0);
    mem_fault(m, FAULT_STUCK, 15, 15, 1);
    mem_fault(m, FAULT_STUCK, 15, 3, 1);
    mem_fault(m, FAULT_STUCK, 15, 5, 1);
    mem_fault(m, FAULT_STUCK, 15, 8, 1);
  end
  mem_fault(base + 1, FAULT_IO, 0, 2, 0);
  mem_configure(1);
  mem_run(1, 1'b0);
  if (fifo_depth_seen[1] < FIFO_DEPTH) begin
    tb_error($sformatf("the FIFO never filled (at most %0d records seen)", fifo_depth_seen[1]));
  end
  pause_count(1, base, 20, pauses, spanning);
  if (spanning == 0) tb_error("no pause spans a change of address direction");
endtask

task automatic test_faillog_drain(); /*verilator no_inline_task*/
  mem_init();
  for (int m = 16; m < 24; m++) begin
    plan_enable[m] = 1'b1;
    mem_fault(m, FAULT_STUCK, m % 8, 4 * (m % 32) + 1, 1);
    mem_fault(m, FAULT_STUCK, 7 - m % 8, 2 + 4 * ((m + 5) % 32), 0);
  end
  // more than two I/Os in one word
  mem_fault(17, FAULT_STUCK, 3, 0, 1);
  mem_fault(17, FAULT_STUCK, 3, 8, 1);
  mem_fault(17, FAULT_STUCK, 3, 124, 1);
  mem_fault(23, FAULT_IO, 0, 31, 0);
  mem_configure(2);
  mem_run(2, 1'b0, 1'b1);
endtask

// Polls the controller and collar status through a March in eight groups and
// compares its records, accesses and cycles with an identical quiet run.
task automatic test_status_poll(); /*verilator no_inline_task*/
  int slots[$];
  longint quiet_span[8];
  seg_array_t wvalues;
  seg_array_t rvalues;
  logic [1023:0] status;
  bit fail_seen[2];
  int polls = 0;
  int group_seen = 0;

  mem_init();
  for (int m = 0; m < 8; m++) begin
    plan_enable[m] = 1'b1;
    plan_group[m]  = m;
  end
  mem_fault(1, FAULT_STUCK, 4, 17, 1);
  mem_configure(0);
  mem_run(0, 1'b0);
  for (int g = 0; g < 8; g++) quiet_span[g] = group_span[0][g];

  mem_start(0);
  slots.push_back(ctrl_status_slot(0));
  slots.push_back(fifo_status_slot(0));
  slots.push_back(collar_status_slot(0));
  slots.push_back(collar_status_slot(1));
  mem_open(slots);
  foreach (wvalues[s]) wvalues[s] = '0;
  fail_seen = '{1'b0, 1'b0};
  forever begin
    mem_rw_all(wvalues, rvalues);
    status = rvalues[ctrl_status_slot(0)];
    if (status[CTRL_BUSY] !== 1'b1) break;
    polls++;
    if (status[CTRL_DONE] !== 1'b0 || status[CTRL_REFUSED] !== 1'b0 || ctrl_group(
            status
        ) < group_seen) begin
      tb_error($sformatf("controller status %h while busy", status[14:0]));
    end
    group_seen = ctrl_group(status);
    for (int m = 0; m < 2; m++) begin
      logic [1023:0] collar = rvalues[collar_status_slot(m)];
      if (collar[COLLAR_READY] !== 1'b0) begin
        tb_error($sformatf("collar %0d ready while its controller is busy", m));
      end
      if (fail_seen[m] && collar[COLLAR_FAIL] !== 1'b1) begin
        tb_error($sformatf("collar %0d fail cleared during the run", m));
      end
      fail_seen[m] = collar[COLLAR_FAIL] === 1'b1;
    end
  end
  $display("%0d polls during the run", polls);
  if (polls < 5) tb_error($sformatf("only %0d polls during the run", polls));
  for (int m = 0; m < 2; m++) begin
    logic [1023:0] collar = rvalues[collar_status_slot(m)];
    if (collar[COLLAR_FAIL] !== (march_record_count(m) > 0) || collar[COLLAR_READY] !== 1'b1) begin
      tb_error($sformatf(
               "collar %0d status fail %b ready %b after the run",
               m,
               collar[COLLAR_FAIL],
               collar[COLLAR_READY]
               ));
    end
  end
  mem_drain(0);
  mem_check_run(0, 1'b0);
  for (int g = 0; g < 8; g++) begin
    if (group_span[0][g] != quiet_span[g]) begin
      tb_error($sformatf(
               "group %0d took %0d cycles polled and %0d quiet", g, group_span[0][g], quiet_span[g]
               ));
    end
  end
endtask

task automatic test_chain(); /*verilator no_inline_task*/
  logic [1023:0] chain = '0;
  logic [1023:0] readback;
  int slots[$];
  mem_init();

  for (int m = 0; m < MEMORIES; m++) begin
    int rows = 1 << spec_row_bits(m);
    int ios = mem_width(m);
    chain = chain_with_repair(
        chain,
        m,
        $urandom_range(
            3
        ),
        $urandom_range(
            rows - 1
        ),
        $urandom_range(
            rows - 1
        ),
        $urandom_range(
            3
        ),
        $urandom_range(
            ios - 1
        ),
        $urandom_range(
            ios - 1)
    );
  end
  mem_set_chain(chain);
  slots.push_back(CHAIN_SLOT);
  mem_open(slots);
  mem_seg_read(CHAIN_SLOT, readback);
  if ((readback & seg_mask(CHAIN_SLOT)) !== chain) tb_error("repair chain read back differs");
  slots.delete();
  mem_open(slots);
  chain_check_ports(chain);

  // spare row 0 of memory 0 replaces the faulty row, memory 1 keeps it
  mem_set_chain(chain_with_repair('0, 0, 1, 5, 0, 0, 0, 0));
  mem_fault(0, FAULT_STUCK, 5, 9, 1);
  mem_fault(1, FAULT_STUCK, 5, 9, 1);
  plan_enable[0] = 1'b1;
  plan_enable[1] = 1'b1;
  mem_configure(0);
  mem_run(0, 1'b0);
  if (march_record_count(0) != 0 || march_record_count(1) == 0) begin
    tb_error("March simulator does not see the repair");
  end
endtask

task automatic test_chain_lock(); /*verilator no_inline_task*/
  int slots[$];
  logic [1023:0] status;
  int size;
  mem_init();
  for (int m = 0; m < 8; m++) begin
    plan_enable[m] = 1'b1;
    plan_group[m]  = m;
  end
  mem_configure(0);

  // the SIB stays closed while a March runs
  mem_start(0);
  slots.push_back(ctrl_status_slot(0));
  slots.push_back(fifo_status_slot(0));
  slots.push_back(CHAIN_SLOT);
  mem_open(slots);
  mem_seg_read(ctrl_status_slot(0), status);
  if (status[CTRL_BUSY] !== 1'b1) tb_error("March ended before the lock was checked");
  mem_drain(0);
  mem_check_run(0, 1'b0);

  // a start is refused while the SIB is open, and every memory is held
  mem_open(slots);
  if (!net_sib_open[CHAIN_SLOT]) tb_error("chain SIB did not open after the March");
  wait_cycles(2);
  if (o_mem_ready !== '0)
    tb_error($sformatf("o_mem_ready %b with the chain SIB open", o_mem_ready));
  for (int m = 0; m < 8; m++) mem_model_clear_log(m);
  mem_seg_rw(ctrl_status_slot(0), 1024'(1) << CTRL_START, status);
  wait_cycles(20);
  mem_seg_read(ctrl_status_slot(0), status);
  if (status[CTRL_REFUSED] !== 1'b1 || status[CTRL_BUSY] !== 1'b0) begin
    tb_error(
        $sformatf(
        "start with the chain SIB open: refused %b busy %b", status[CTRL_REFUSED], status[CTRL_BUSY]
        ));
  end
  for (int m = 0; m < 8; m++) begin
    mem_model_log_size(m, size);
    if (size != 0) tb_error($sformatf("memory %0d accessed after a refused start", m));
  end
  if (o_mem_ready !== '0) tb_error("o_mem_ready rose with the chain SIB still open");

  // closed again, the start is taken and clears refused
  slots.delete();
  mem_open(slots);
  wait_cycles(2);
  if (o_mem_ready !== '1) tb_error("memories not ready after the chain SIB closed");
  mem_run(0, 1'b0);
endtask

task automatic test_system_port(); /*verilator no_inline_task*/
  bit accepted;
  logic [63:0] data;
  logic [63:0] expected;
  int addresses[$];
  mem_init();
  mem_model_latency(4, 2);

  // ready memories take system writes and reads
  foreach (addresses[i]) addresses.delete();
  for (int i = 0; i < 6; i++) addresses.push_back($urandom_range(mem_depth(0) - 1));
  foreach (addresses[i]) begin
    data = {$urandom, $urandom} & ((64'(1) << mem_width(0)) - 1);
    sys_write(0, addresses[i], data, accepted);
    if (!accepted) tb_error("system write refused while ready");
    march_write(0, addresses[i], data);
  end
  foreach (addresses[i]) begin
    sys_read(0, addresses[i], 1, data, accepted);
    expected = 64'(march_read(0, addresses[i]));
    if (!accepted || data !== expected) begin
      tb_error($sformatf("system read of %h gave %h, expected %h", addresses[i], data, expected));
    end
  end
  data = 64'h1234;
  sys_write(4, 3, data, accepted);
  march_write(4, 3, data);
  sys_read(4, 3, 2, data, accepted);
  if (!accepted || data !== 64'h1234) tb_error($sformatf("latency-2 system read gave %h", data));

  // memories under test drop system requests, the others take them
  for (int m = 0; m < 4; m++) plan_enable[m] = 1'b1;
  mem_configure(0);
  mem_start(0);
  for (int i = 0; i < 12; i++) begin
    int m = i % 4;
    sys_write(m, i, 64'hFFFF, accepted);
    if (accepted) tb_error($sformatf("memory %0d ready during its March", m));
    sys_read(m, i, 1, data, accepted);
    if (accepted) tb_error($sformatf("memory %0d ready during its March", m));
    sys_write(8, i, 64'(i), accepted);
    if (!accepted) tb_error("memory 8 not ready while its controller is idle");
    march_write(8, i, 64'(i));
  end
  mem_drain(0);
  mem_check_run(0, 1'b0);
endtask

task automatic test_reset_midmarch(); /*verilator no_inline_task*/
  int slots[$];
  logic [1023:0] status;
  int size;
  mem_init();
  for (int m = 0; m < 8; m++) plan_enable[m] = 1'b1;
  mem_configure(0);
  mem_start(0);
  wait_cycles(300);
  sys_reset(5);
  for (int m = 0; m < 8; m++) mem_model_clear_log(m);

  // setup access from the first cycle after the reset
  slots.push_back(ctrl_config_slot(0));
  slots.push_back(ctrl_status_slot(0));
  slots.push_back(collar_config_slot(0));
  mem_open(slots);
  mem_seg_read(ctrl_status_slot(0), status);
  if (status[15:0] !== '0)
    tb_error($sformatf("controller status %h after the reset", status[15:0]));
  slots.delete();
  mem_open(slots);
  mem_wait_ready();
  for (int m = 0; m < 8; m++) begin
    mem_model_log_size(m, size);
    if (size != 0) tb_error($sformatf("memory %0d accessed after the reset", m));
  end

  // the controller runs normally afterwards
  mem_init();
  for (int m = 0; m < 8; m++) plan_enable[m] = 1'b1;
  mem_configure(0);
  mem_run(0, 1'b1);
endtask

task automatic test_default_table(); /*verilator no_inline_task*/
  mem_init();
  plan_enable[0] = 1'b1;
  mem_configure(0);
  mem_run(0, 1'b1);
endtask

// A system reset while a March reads ones from latency-2 collars, then a clean
// March C- on the same collars. The reset point is a count of the watched
// memory's accesses, inside an r1 element of March C- with the solid
// background (element 2 from 3 N, element 4 from 7 N).
task automatic reset_lat2_point(input int c, input int watched, input int accesses); /*verilator no_inline_task*/
  int first = c == 0 ? 4 : 12;
  int size;
  int waited;

  mem_init();
  for (int m = first; m < first + 4; m++) begin
    plan_enable[m]   = 1'b1;
    plan_latency2[m] = 1'b1;
  end
  mem_configure(c);
  mem_start(c);

  waited = 0;
  do begin
    @(negedge clk);
    mem_model_log_size(watched, size);
    waited++;
  end while (size < accesses && waited < 20000);
  $display("controller %0d: reset after access %0d of memory %0d", c, size, watched);
  if (size != accesses) begin
    tb_error($sformatf(
             "memory %0d at access %0d, the reset was planned at %0d", watched, size, accesses));
  end
  for (int m = first; m < first + 4; m++) begin
    logic [63:0] ones = (64'(1) << mem_width(m)) - 1;
    if ((i_mem_rdata[m] & ones) !== ones) begin
      tb_error($sformatf(
               "memory %0d read data %h at the reset, expected all ones", m, i_mem_rdata[m]));
    end
  end
  sys_reset(5);
  for (int m = first; m < first + 4; m++) mem_model_clear_log(m);
  reset_lat2_after(c);
endtask

// Reset values of controller c and its latency-2 collars, then a fault-free
// March C- on the same collars
task automatic reset_lat2_after(input int c); /*verilator no_inline_task*/
  int first = c == 0 ? 4 : 12;
  int slots[$];
  int size;
  logic [1023:0] status;

  // everything at reset values, the collars at latency 1
  slots.push_back(ctrl_status_slot(c));
  slots.push_back(fifo_status_slot(c));
  for (int m = first; m < first + 4; m++) begin
    slots.push_back(collar_config_slot(m));
    slots.push_back(collar_status_slot(m));
  end
  mem_open(slots);
  mem_seg_read(ctrl_status_slot(c), status);
  if (status[15:0] !== '0) begin
    tb_error($sformatf("controller %0d status %h after the reset", c, status[15:0]));
  end
  mem_seg_read(fifo_status_slot(c), status);
  if (status[FIFO_HEAD_VALID] !== 1'b0 || fifo_count(status) != 0) begin
    tb_error($sformatf("FIFO %0d holds %0d records after the reset", c, fifo_count(status)));
  end
  for (int m = first; m < first + 4; m++) begin
    mem_seg_read(collar_status_slot(m), status);
    if (status[COLLAR_FAIL] !== 1'b0) tb_error($sformatf("collar %0d fail after the reset", m));
  end
  slots.delete();
  mem_open(slots);
  mem_wait_ready();
  for (int m = first; m < first + 4; m++) begin
    mem_model_log_size(m, size);
    if (size != 0) tb_error($sformatf("memory %0d accessed after the reset", m));
  end

  // the same collars again, fault free
  mem_init();
  for (int m = first; m < first + 4; m++) begin
    plan_enable[m]   = 1'b1;
    plan_latency2[m] = 1'b1;
  end
  mem_configure(c);
  mem_run(c, 1'b1);
  for (int m = first; m < first + 4; m++) begin
    if (march_record_count(m) != 0) begin
      tb_error($sformatf("March simulator gives memory %0d records without faults", m));
    end
  end
  if (ctrl_fail(run_status[c]) !== '0) begin
    tb_error($sformatf("controller %0d fail %b after a clean run", c, ctrl_fail(run_status[c])));
  end
  for (int m = first; m < first + 4; m++) slots.push_back(collar_status_slot(m));
  mem_open(slots);
  for (int m = first; m < first + 4; m++) begin
    mem_seg_read(collar_status_slot(m), status);
    if (status[COLLAR_FAIL] !== 1'b0 || status[COLLAR_READY] !== 1'b1) begin
      tb_error($sformatf(
               "collar %0d status fail %b ready %b after a clean run",
               m,
               status[COLLAR_FAIL],
               status[COLLAR_READY]
               ));
    end
  end
  slots.delete();
  mem_open(slots);
endtask

task automatic test_reset_lat2(); /*verilator no_inline_task*/
  // memories 12 to 15 have 32 words, memories 6 and 7 have 128
  reset_lat2_point(1, 12, 3 * 32 + 2 * 5 + 1);
  reset_lat2_point(0, 6, 3 * 128 + 2 * 70 + 2);
  reset_lat2_point(1, 12, 7 * 32 + 2 * 20 + 1);
  reset_lat2_point(0, 6, 7 * 128 + 2 * 110 + 1);
endtask

// A system reset while failing reads of latency-2 collars are in flight and
// earlier records of the run sit in the FIFO. The reset point is the read of
// index i in element 2 (up, from 3 N) or element 4 (down, from 7 N) of the
// watched memory. Cells stuck at 0 fail only r1 reads, and the faults give
// fewer than FIFO_DEPTH records up to the reset, so the run does not pause.
task automatic reset_lat2_inflight(input int c, input int watched, input int element,
                                   input int index, input int early[$], input int late[$]); /*verilator no_inline_task*/
  int first = c == 0 ? 4 : 12;
  int depth;
  int accesses;
  int size;
  int waited;

  mem_init();
  for (int m = first; m < first + 4; m++) begin
    plan_enable[m]   = 1'b1;
    plan_latency2[m] = 1'b1;
  end
  mem_configure(c);
  depth = 0;
  for (int m = first; m < first + 4; m++) if (mem_depth(m) > depth) depth = mem_depth(m);
  if (element == 2) accesses = 3 * depth + 2 * index + 1;
  else accesses = 7 * depth + 2 * (depth - 1 - index) + 1;

  // the read before the reset point and the read at it
  foreach (early[k]) stuck_cell_at(early[k], element == 2 ? index - 1 : index + 1, 0);
  foreach (late[k]) stuck_cell_at(late[k], index, 0);
  mem_start(c);

  waited = 0;
  do begin
    @(negedge clk);
    mem_model_log_size(watched, size);
    waited++;
  end while (size < accesses && waited < 20000);
  $display("controller %0d: reset after access %0d of memory %0d, index %0d of element %0d", c,
           size, watched, index, element);
  if (size != accesses) begin
    tb_error($sformatf(
             "memory %0d at access %0d, the reset was planned at %0d", watched, size, accesses));
  end
  sys_reset(5);
  for (int m = first; m < first + 4; m++) mem_model_clear_log(m);
  reset_lat2_after(c);
endtask

// Cell of I/O 0 at index i of a fast-column group, stuck at value
task automatic stuck_cell_at(input int m, input int i, input int value); /*verilator no_inline_task*/
  int column = i % (1 << mem_col_bits(m));
  mem_fault(m, FAULT_STUCK, i >> mem_col_bits(m), column, value);
endtask

// A system reset while the run is paused on a full FIFO, with an I/O of every
// latency-2 collar stuck at 1 so that every r0 read fails
task automatic reset_lat2_full(input int c); /*verilator no_inline_task*/
  int first = c == 0 ? 4 : 12;
  int watched = c == 0 ? 6 : 12;
  int size;
  int previous;
  int still = 0;
  int waited = 0;
  logic [1023:0] status;

  mem_init();
  for (int m = first; m < first + 4; m++) begin
    plan_enable[m]   = 1'b1;
    plan_latency2[m] = 1'b1;
    mem_fault(m, FAULT_IO, 0, m % 8, 1);
  end
  mem_configure(c);
  mem_start(c);

  // the largest memory stops while the FIFO stays full
  mem_model_log_size(watched, previous);
  while (still < 64 && waited < 20000) begin
    @(negedge clk);
    waited++;
    mem_model_log_size(watched, size);
    if (size == previous) still++;
    else still = 0;
    previous = size;
  end
  $display("controller %0d: paused after %0d accesses of memory %0d", c, size, watched);
  if (size == 0 || size >= march_access_count(watched)) begin
    tb_error($sformatf("memory %0d: %0d accesses, no pause inside the run", watched, size));
  end
  mem_seg_read(fifo_status_slot(c), status);
  if (status[FIFO_HEAD_VALID] !== 1'b1 || fifo_count(status) != FIFO_DEPTH) begin
    tb_error($sformatf("FIFO %0d holds %0d records in the pause", c, fifo_count(status)));
  end
  mem_seg_read(ctrl_status_slot(c), status);
  if (status[CTRL_BUSY] !== 1'b1) tb_error($sformatf("controller %0d idle in the pause", c));
  mem_model_log_size(watched, size);
  if (size != previous) tb_error($sformatf("memory %0d accessed in the pause", watched));
  sys_reset(5);
  for (int m = first; m < first + 4; m++) mem_model_clear_log(m);
  reset_lat2_after(c);
endtask

task automatic test_reset_lat2_faults(); /*verilator no_inline_task*/
  reset_lat2_inflight(0, 6, 2, 20, '{4, 6}, '{4, 5, 6, 7});
  reset_lat2_inflight(1, 12, 4, 10, '{13}, '{12, 14});
  reset_lat2_full(1);
  reset_lat2_full(0);
endtask

// LATENCY 2 ACROSS CONTROLLERS
// Row and column of address index i in controller c's group g, as the
// controller counts it (before the XOR mask)
function automatic int march_row_of(int c, int g, int i); /*verilator no_inline_task*/
  int row_bits = 0;
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
    int m = SLOTS_PER_CONTROLLER * c + j;
    if (plan_enable[m] && plan_group[m] == g && spec_row_bits(m) > row_bits)
      row_bits = spec_row_bits(m);
  end
  if (plan_fast_row[c]) return i % (1 << row_bits);
  return i >> mem_col_bits(SLOTS_PER_CONTROLLER * c);
endfunction

function automatic int march_column_of(int c, int g, int i); /*verilator no_inline_task*/
  int row_bits = 0;
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
    int m = SLOTS_PER_CONTROLLER * c + j;
    if (plan_enable[m] && plan_group[m] == g && spec_row_bits(m) > row_bits)
      row_bits = spec_row_bits(m);
  end
  if (plan_fast_row[c]) return i >> row_bits;
  return i % (1 << mem_col_bits(SLOTS_PER_CONTROLLER * c));
endfunction

// Background bit of a cell, which r0 expects
function automatic int background_bit(int c, int row, int physical_column); /*verilator no_inline_task*/
  case (plan_background[c])
    1: return (row + physical_column) % 2;
    2: return row % 2;
    3: return physical_column % 2;
    default: return 0;
  endcase
endfunction

// A stuck cell of I/O io at address index i that fails every r0 read
task automatic stuck_for_r0(input int m, input int i, input int io); /*verilator no_inline_task*/
  int c = m / SLOTS_PER_CONTROLLER;
  int row = march_row_of(c, plan_group[m], i);
  int column = io * (1 << mem_col_bits(m)) + march_column_of(c, plan_group[m], i);
  mem_fault(m, FAULT_STUCK, row, column, 1 - background_bit(c, row, column));
endtask

// Both controllers with latency-2 collars run at once with full FIFOs. The
// last ten indices of each watched group fail on two latency-2 collars in the
// same cycles, through the r0 elements and the direction change from element
// 5 up to element 6 down, so the FIFO is full around that change. A
// latency-1 collar of the same group fails one index later, which brings its
// record in the same cycle as theirs.
task automatic test_hold_lat2_all(); /*verilator no_inline_task*/
  int watched[2] = '{6, 12};
  longint quiet_gap[2][$];
  int pauses;
  int spanning;
  int faulty[$];

  mem_init();
  for (int m = 0; m < 16; m++) begin
    plan_enable[m] = 1'b1;
    plan_latency2[m] = m inside {[4 : 7], [12 : 15]};
  end
  for (int m = 8; m < 16; m++) plan_group[m] = m inside {10, 11} ? 5 : 2;
  for (int c = 0; c < 2; c++) begin
    plan_element[c][6] = element_value(1'b1, '{OP_R0, OP_R0, OP_R0});
    plan_last[c] = 6;
  end
  plan_background[1] = 1;
  plan_fast_row[1] = 1'b1;
  mem_configure(0);
  mem_configure(1);

  // quiet runs for the gaps that are not pauses
  for (int c = 0; c < 2; c++) begin
    mem_run(c, 1'b0);
    pause_take_quiet(watched[c]);
    quiet_gap[c] = pause_quiet_gap;
  end

  // controller 0, one group of 128 indices
  for (int i = 118; i < 128; i++) begin
    stuck_for_r0(6, i, i % 8);
    stuck_for_r0(7, i, i % 8);
  end
  stuck_for_r0(4, 0, 3);
  stuck_for_r0(5, 0, 3);
  stuck_for_r0(0, 1, 9);
  mem_fault(4, FAULT_NO_RISE, 2, 5, 0);
  mem_fault(4, FAULT_NO_FALL, 6, 33, 0);
  mem_fault(5, FAULT_COUPLE_RISE, 5, 12, 2, 1, 12);
  mem_fault(5, FAULT_COUPLE_FALL, 7, 40, 1, 4, 7);
  mem_fault(7, FAULT_NO_FALL, 3, 9, 0);
  mem_fault(2, FAULT_COUPLE_FALL, 9, 20, 1, 3, 50);
  mem_fault(3, FAULT_STUCK, 6, 9, 1);
  mem_fault(3, FAULT_STUCK, 6, 21, 1);
  mem_fault(3, FAULT_STUCK, 6, 37, 1);

  // controller 1, checkerboard and fast-row counting
  for (int i = 22; i < 32; i++) begin
    stuck_for_r0(12, i, i % 8);
    stuck_for_r0(13, i, i % 8);
  end
  stuck_for_r0(8, 23, 6);
  stuck_for_r0(14, 4, 1);
  stuck_for_r0(14, 4, 4);
  stuck_for_r0(14, 4, 6);
  mem_fault(14, FAULT_NO_RISE, 3, 5, 0);
  mem_fault(14, FAULT_COUPLE_RISE, 7, 2, 2, 12, 9);
  mem_fault(15, FAULT_NO_FALL, 9, 11, 0);
  mem_fault(15, FAULT_COUPLE_FALL, 2, 6, 0, 10, 3);
  mem_fault(10, FAULT_STUCK, 1, 1, 1);
  faulty = '{0, 2, 3, 4, 5, 6, 7, 8, 10, 12, 13, 14, 15};

  mem_start(0);
  mem_start(1);
  mem_open('{ctrl_status_slot(0), fifo_status_slot(0)});
  mem_drain(0);
  mem_open('{ctrl_status_slot(1), fifo_status_slot(1)});
  mem_drain(1);
  foreach (faulty[i]) begin
    if (march_record_count(faulty[i]) == 0) begin
      tb_error($sformatf("the faults of memory %0d give no record", faulty[i]));
    end
  end
  for (int c = 0; c < 2; c++) begin
    mem_check_run(c, 1'b0);
    if (fifo_depth_seen[c] < FIFO_DEPTH) begin
      tb_error($sformatf(
               "FIFO %0d never filled (at most %0d records seen)", c, fifo_depth_seen[c]));
    end
    pause_quiet_gap = quiet_gap[c];
    pause_count(c, watched[c], 20, pauses, spanning);
    if (spanning == 0) begin
      tb_error($sformatf("memory %0d: no pause spans a change of address direction", watched[c]));
    end
  end
endtask

// RESETS IN A RETENTION PAUSE
// Controller 0 writes ones to memories 0 to 3, pauses 4,096 cycles and reads
// them back. The pause outlasts the scans that follow a reset. Cycles here
// are the testbench's bus cycles, in which the memory models' access cycles
// are one higher.
localparam int MEM_PAUSE_LENGTH = 4096;

task automatic mem_pause_plan(); /*verilator no_inline_task*/
  mem_init();
  for (int m = 0; m < 4; m++) plan_enable[m] = 1'b1;
  plan_element[0][0] = element_value(1'b0, '{OP_W0});
  plan_element[0][1] = element_value(1'b0, '{OP_R0, OP_W1});
  plan_element[0][2] = pause_code(0, 6);
  plan_element[0][3] = element_value(1'b1, '{OP_R1});
  plan_last[0] = 3;
  if (march_pause_duration(plan_element[0][2]) != MEM_PAUSE_LENGTH) begin
    tb_error($sformatf("the model gives the pause %0d cycles",
                       march_pause_duration(plan_element[0][2])));
  end
  mem_configure(0);
endtask

// BIST_STATUS[0] read with its access phase in the given cycle
task automatic mem_pause_status_at(input longint cycle, input bit busy, input bit pausing,
                               input string when); /*verilator no_inline_task*/
  logic [31:0] word;
  logic slverr;
  apb_transfer(1'b0, reg_addr("BIST_STATUS", 0), '0, cycle, word, slverr);
  if (slverr !== 1'b0 || reg_get(word, "BIST_STATUS.busy") != busy ||
      reg_get(word, "BIST_STATUS.pausing") != pausing || reg_get(word, "BIST_STATUS.done") != 0) begin
    tb_error($sformatf("%s (cycle %0d): BIST_STATUS[0] %h, pslverr %b, expected busy %0d pausing %0d",
                       when, cycle, word, slverr, busy, pausing));
  end
endtask

// Starts the run and returns in its pause, with the bus cycle of the last
// access before it
task automatic mem_pause_enter(output longint last_access); /*verilator no_inline_task*/
  int written;
  int size;
  int waited;
  written = 3 * mem_depth(0);
  mem_start(0);
  waited = 0;
  do begin
    @(negedge clk);
    mem_model_log_size(0, size);
    waited++;
  end while (size < written && waited < 20_000);
  if (size != written) tb_error($sformatf("memory 0 made %0d accesses before the pause, expected %0d",
                                         size, written));
  last_access = mem_access_cycle(0, written - 1) - 1;
  $display("last access before the pause in cycle %0d", last_access);
  mem_pause_status_at(last_access + 20, 1'b1, 1'b1, "in the pause");
endtask

// i_rst_n in the pause ends the run. BIST_STATUS and the fuse load are read
// over APB, and the controller segments scanned, from the first cycle after
// the reset. No memory is accessed at the end of the pause, and a new run
// starts once the load has ended.
task automatic test_mem_pause_reset(); /*verilator no_inline_task*/
  longint last_access;
  longint release_cycle;
  logic [31:0] word;
  logic [1023:0] value;
  int size;
  int none[$];

  mem_pause_plan();
  mem_pause_enter(last_access);
  wait_until_cycle(last_access + MEM_PAUSE_LENGTH / 2);
  sys_reset(3);
  release_cycle = bus_cycle;  // the cycle before the first with i_rst_n high
  for (int m = 0; m < 4; m++) mem_model_clear_log(m);
  fork
    begin
      @(negedge clk);
      if (o_mem_ready !== '0) tb_error($sformatf("o_mem_ready %b as the load starts", o_mem_ready));
    end
    begin
      reg_read("BIST_STATUS", word, 0);
      if (word !== '0 || apb_done_cycle > release_cycle + 2) begin
        tb_error($sformatf("BIST_STATUS[0] %h in cycle %0d, i_rst_n rose in cycle %0d", word,
                           apb_done_cycle, release_cycle + 1));
      end
      reg_read("FUSE_STATUS", word);
      if (reg_get(word, "FUSE_STATUS.load_busy") != 1 || reg_get(word, "FUSE_STATUS.load_done") != 0)
        tb_error($sformatf("FUSE_STATUS %h after the reset, expected the load running", word));
    end
    mem_open('{ctrl_config_slot(0), ctrl_status_slot(0), fifo_status_slot(0)});
  join
  mem_seg_read(ctrl_status_slot(0), value);
  if (value[15:0] !== '0) tb_error($sformatf("controller status %h after the reset", value[15:0]));
  mem_seg_read(fifo_status_slot(0), value);
  if (value[FIFO_HEAD_VALID] !== 1'b0 || fifo_count(value) != 0) begin
    tb_error($sformatf("FIFO 0 holds %0d records after the reset", fifo_count(value)));
  end
  mem_seg_read(ctrl_config_slot(0), value);
  if (value !== seg_reset_value(ctrl_config_slot(0))) begin
    tb_error("controller 0 configuration not at its reset value after the reset");
  end
  mem_open(none);

  // the pause's end passes without an access
  wait_until_cycle(last_access + MEM_PAUSE_LENGTH + 20);
  for (int m = 0; m < 4; m++) begin
    mem_model_log_size(m, size);
    if (size != 0) tb_error($sformatf("memory %0d accessed %0d times after the reset", m, size));
  end
  reg_read("BIST_STATUS", word, 0);
  if (word !== '0) tb_error($sformatf("BIST_STATUS[0] %h after the pause's end", word));
  mem_wait_ready();
  reg_read("FUSE_STATUS", word);
  if (reg_get(word, "FUSE_STATUS.load_done") != 1) tb_error($sformatf("FUSE_STATUS %h", word));

  // a new run with its pause, timed against the model
  mem_pause_plan();
  mem_run(0, 1'b0);
  for (int m = 0; m < 4; m++) void'(mem_check_times(m, "after i_rst_n"));
endtask

// i_trst_n in the pause leaves it alone. BIST_STATUS is read from the first
// cycle after i_trst_n rises while a status scan starts, the pause ends at
// its stated cycle, and the run completes.
task automatic test_mem_pause_trst(); /*verilator no_inline_task*/
  longint last_access;
  longint first_after;
  logic [31:0] word;
  logic slverr;
  logic [1023:0] value;

  mem_pause_plan();
  mem_pause_enter(last_access);
  wait_until_cycle(last_access + 200);
  tap_trst(3);
  fork
    begin
      apb_transfer(1'b0, reg_addr("BIST_STATUS", 0), '0, -1, word, slverr);
      if (reg_get(word, "BIST_STATUS.busy") != 1 || reg_get(word, "BIST_STATUS.pausing") != 1) begin
        tb_error($sformatf("BIST_STATUS[0] %h in cycle %0d after i_trst_n", word, apb_done_cycle));
      end
    end
    mem_open('{ctrl_status_slot(0), fifo_status_slot(0)});
  join
  mem_seg_read(ctrl_status_slot(0), value);
  if (value[CTRL_BUSY] !== 1'b1 || value[15] !== 1'b1) begin
    tb_error($sformatf("controller status %h in the pause after i_trst_n", value[15:0]));
  end

  // the pause's last cycle, and the one after the first access that follows
  // it, as near as the APB driver places two reads
  mem_pause_status_at(last_access + MEM_PAUSE_LENGTH, 1'b1, 1'b1, "last cycle of the pause");
  mem_pause_status_at(last_access + MEM_PAUSE_LENGTH + 3, 1'b1, 1'b0, "after the pause");
  mem_drain(0);
  mem_check_run(0, 1'b0);
  first_after = mem_access_cycle(0, 3 * mem_depth(0)) - 1;
  if (first_after != last_access + MEM_PAUSE_LENGTH + 1) begin
    tb_error($sformatf("first access after the pause in cycle %0d, expected %0d", first_after,
                       last_access + MEM_PAUSE_LENGTH + 1));
  end
  for (int m = 0; m < 4; m++) void'(mem_check_times(m, "after i_trst_n"));
endtask

// READS COMPARED AGAINST THEIR OWN ROW AND DATA
// A failing read must give a record with its own row and failing I/Os, and a
// passing read must pass, whatever operations lie between its issue and its
// compare. The stuck cells below sit where the neighbouring operations have
// another row and other expected bits.

// Cell of I/O io at row and column of memory m, stuck at the value that fails
// every r0 read (fails_r0 set) or every r1 read
task automatic cmp_stuck(input int m, input int row, input int column, input int io,
                         input bit fails_r0); /*verilator no_inline_task*/
  int c = m / SLOTS_PER_CONTROLLER;
  int physical = io * (1 << mem_col_bits(m)) + column;
  int value = background_bit(c, row, physical);
  mem_fault(m, FAULT_STUCK, row, physical, fails_r0 ? 1 - value : value);
endtask

// Writes the controller's background into every word of memory m through the
// system port, so that a run can begin with a read element
task automatic cmp_fill(input int m); /*verilator no_inline_task*/
  int c = m / SLOTS_PER_CONTROLLER;
  int mux = 1 << mem_col_bits(m);
  logic [63:0] word;
  bit accepted;
  for (int a = 0; a < mem_depth(m); a++) begin
    word = '0;
    for (int b = 0; b < mem_width(m); b++) word[b] = 1'(background_bit(c, a / mux, b * mux + a % mux));
    sys_write(m, a, word, accepted);
    if (!accepted) tb_error($sformatf("memory %0d refused a system write while ready", m));
    march_write(m, a, word);
  end
endtask

// The plan's record count of each faulty memory against the March simulator's
function automatic void cmp_check_plan(int memories[$], int counts[$]); /*verilator no_inline_task*/
  foreach (memories[k]) begin
    if (march_record_count(memories[k]) != counts[k]) begin
      tb_error($sformatf("the March simulator gives memory %0d %0d records, the plan %0d",
                         memories[k], march_record_count(memories[k]), counts[k]));
    end
  end
endfunction

// Each collar's fail bit in its status segment and in BIST_STATUS against the
// March simulator's records
task automatic cmp_check_fail(input int c); /*verilator no_inline_task*/
  int slots[$];
  logic [7:0] fail;
  logic [1023:0] status;
  logic [31:0] word;
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
    fail[j] = march_record_count(SLOTS_PER_CONTROLLER * c + j) > 0;
    slots.push_back(collar_status_slot(SLOTS_PER_CONTROLLER * c + j));
  end
  mem_open(slots);
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
    int m = SLOTS_PER_CONTROLLER * c + j;
    mem_seg_read(collar_status_slot(m), status);
    if (status[COLLAR_FAIL] !== fail[j] || status[COLLAR_READY] !== 1'b1) begin
      tb_error($sformatf("collar %0d status fail %b ready %b, expected %b 1", m,
                         status[COLLAR_FAIL], status[COLLAR_READY], fail[j]));
    end
  end
  slots.delete();
  mem_open(slots);
  reg_read("BIST_STATUS", word, c);
  if (reg_get(word, "BIST_STATUS.fail") !== 32'(fail)) begin
    tb_error($sformatf("BIST_STATUS[%0d] fail %b, expected %b", c,
                       8'(reg_get(word, "BIST_STATUS.fail")), fail));
  end
endtask

task automatic cmp_run(input int c); /*verilator no_inline_task*/
  mem_run(c, 1'b0);
  cmp_check_fail(c);
  if (fifo_depth_seen[c] < FIFO_DEPTH) begin
    tb_error($sformatf("FIFO %0d never filled (at most %0d records seen)", c, fifo_depth_seen[c]));
  end
endtask

// NEIGHBOURS OF A FAILING READ
// Controller 0 runs memories of 8, 16 and 32 rows in one group, latency2 set
// on memories 4 and 6, with the checkerboard in fast-row order, so every read
// is next to reads of the rows on either side. The memories of 8 and 16 rows
// fail in their first and last rows, next to the rows they ignore, and the
// memories of 32 rows in rows 31 and 0, across each change of column. Two
// collars of each latency fail in the same read, and latency-2 reads and
// latency-1 reads fail back to back.
//
// Controller 1 (column mux 2) runs the column stripe in fast-column order, so
// the expected bits flip from read to read, in groups 1 and 4 with one collar
// of each latency. The memories hold the background beforehand, so each group
// begins with a read element. The last read of group 1 and the first of group
// 4 fail in other rows and with other expected bits.
task automatic test_compare_neighbours(); /*verilator no_inline_task*/
  mem_init();
  foreach (plan_enable[m]) plan_enable[m] = m inside {0, 4, 5, 6, 7};
  plan_latency2[4] = 1'b1;
  plan_latency2[6] = 1'b1;
  plan_element[0][0] = element_value(1'b0, '{OP_W0});
  plan_element[0][1] = element_value(1'b0, '{OP_R0});
  plan_element[0][2] = element_value(1'b1, '{OP_R0, OP_W1, OP_R1});
  plan_element[0][3] = element_value(1'b0, '{OP_R1, OP_W0});
  plan_element[0][4] = element_value(1'b1, '{OP_R0});
  plan_last[0] = 4;
  plan_background[0] = 1;
  plan_fast_row[0] = 1'b1;

  // rows 0 and 7 of the 8-row memories
  cmp_stuck(4, 7, 1, 0, 1'b1);
  cmp_stuck(4, 7, 1, 9, 1'b1);
  cmp_stuck(4, 7, 1, 15, 1'b1);
  cmp_stuck(4, 6, 1, 4, 1'b1);
  cmp_stuck(4, 0, 2, 5, 1'b0);
  cmp_stuck(5, 7, 0, 3, 1'b0);
  cmp_stuck(5, 0, 3, 1, 1'b1);
  cmp_stuck(5, 0, 3, 12, 1'b1);

  // rows 0 and 15 of the 16-row memory
  cmp_stuck(0, 7, 0, 8, 1'b0);
  cmp_stuck(0, 15, 2, 14, 1'b1);
  cmp_stuck(0, 0, 1, 0, 1'b0);

  // rows 31 and 0 of the 32-row memories, on either side of a change of column
  cmp_stuck(6, 7, 1, 2, 1'b1);
  cmp_stuck(6, 31, 0, 1, 1'b1);
  cmp_stuck(6, 31, 0, 6, 1'b1);
  cmp_stuck(6, 0, 1, 3, 1'b1);
  cmp_stuck(7, 31, 2, 7, 1'b0);
  cmp_stuck(7, 0, 3, 0, 1'b0);
  for (int row = 12; row < 16; row++) cmp_stuck(7, row, 1, row % 8, 1'b1);

  mem_configure(0);
  cmp_run(0);
  cmp_check_plan('{0, 4, 5, 6, 7}, '{7, 8, 5, 9, 16});

  mem_init();
  for (int m = 8; m < 16; m++) plan_enable[m] = m inside {8, 9, 12, 13};
  plan_group[8] = 1;
  plan_group[12] = 1;
  plan_group[9] = 4;
  plan_group[13] = 4;
  plan_latency2[12] = 1'b1;
  plan_latency2[13] = 1'b1;
  plan_element[1][0] = element_value(1'b0, '{OP_R0});
  plan_element[1][1] = element_value(1'b1, '{OP_R0, OP_W1});
  plan_element[1][2] = element_value(1'b0, '{OP_R1, OP_W0});
  plan_element[1][3] = element_value(1'b0, '{OP_R0});
  plan_last[1] = 3;
  plan_background[1] = 3;

  // both columns of one row, a change of row and the last read of group 1
  cmp_stuck(8, 5, 0, 3, 1'b1);
  cmp_stuck(8, 5, 1, 3, 1'b1);
  cmp_stuck(8, 15, 1, 5, 1'b1);
  cmp_stuck(12, 7, 1, 0, 1'b1);
  cmp_stuck(12, 8, 0, 6, 1'b1);
  cmp_stuck(12, 15, 1, 2, 1'b1);
  cmp_stuck(12, 15, 1, 4, 1'b1);

  // the first read of group 4, and reads of ones
  cmp_stuck(9, 0, 0, 7, 1'b1);
  cmp_stuck(9, 3, 1, 2, 1'b0);
  cmp_stuck(13, 0, 0, 1, 1'b1);
  cmp_stuck(13, 10, 0, 0, 1'b0);
  cmp_stuck(13, 10, 0, 7, 1'b0);

  foreach (plan_enable[m]) if (plan_enable[m]) cmp_fill(m);
  mem_configure(1);
  cmp_run(1);
  cmp_check_plan('{8, 9, 12, 13}, '{9, 4, 9, 4});
  if (march_access_fail(8, march_access_count(8) - 1) == 0 ||
      march_access_fail(12, march_access_count(12) - 1) == 0 || march_access_fail(9, 0) == 0 ||
      march_access_fail(13, 0) == 0) begin
    tb_error("the last read of group 1 or the first read of group 4 passes in the March simulator");
  end
endtask

// FIRST RUN AFTER A RESET
// Memories 4 (latency2 set) and 5 of controller 0 fail every r1 read of March
// C- on one I/O, and i_rst_n cuts the run with failing reads in flight, once
// while it streams and once while it waits on a full fail log. The first run
// after power-up and after each reset reads zeros in fast-row order from an
// XOR-masked address, and its first two reads fail in rows that the reads cut
// off did not reach.
localparam int CMP_MASK = 'h16;  // first reads at row 5 and row 4, column 2

task automatic cmp_first_run(input string label); /*verilator no_inline_task*/
  $display("first run %s", label);
  mem_init();
  plan_enable[4] = 1'b1;
  plan_enable[5] = 1'b1;
  plan_latency2[4] = 1'b1;
  plan_element[0][0] = element_value(1'b0, '{OP_R0});
  plan_element[0][1] = element_value(1'b0, '{OP_W1});
  plan_element[0][2] = element_value(1'b1, '{OP_R1});
  plan_last[0] = 2;
  plan_fast_row[0] = 1'b1;
  plan_xor_mask[0] = CMP_MASK;
  cmp_stuck(4, 5, 2, 11, 1'b1);
  cmp_stuck(4, 4, 2, 0, 1'b1);
  cmp_stuck(4, 4, 2, 15, 1'b1);
  cmp_stuck(5, 5, 2, 6, 1'b1);
  cmp_stuck(5, 4, 2, 3, 1'b0);
  mem_configure(0);
  mem_run(0, 1'b0);
  cmp_check_fail(0);
  cmp_check_plan('{4, 5}, '{2, 2});
  if (march_access_fail(4, 0) == 0 || march_access_fail(4, 1) == 0 ||
      march_access_fail(5, 0) == 0) begin
    tb_error("the first reads of the run pass in the March simulator");
  end
endtask

task automatic cmp_cut(input bit full); /*verilator no_inline_task*/
  int size;
  int previous = -1;
  int still = 0;
  int waited = 0;
  logic [1023:0] status;

  mem_init();
  plan_enable[4] = 1'b1;
  plan_enable[5] = 1'b1;
  plan_latency2[4] = 1'b1;
  mem_fault(4, FAULT_IO, 0, 2, 0);
  mem_fault(5, FAULT_IO, 0, 9, 0);
  mem_configure(0);
  mem_start(0);
  do begin
    @(negedge clk);
    waited++;
    mem_model_log_size(4, size);
    if (size == previous) still++;
    else still = 0;
    previous = size;
  end while (waited < 20000 && (full ? still < 64 : size < 3 * mem_depth(4) + 5));

  // element 2 reads index 2 in the streaming cut
  $display("reset after %0d accesses of memory 4", size);
  if (size < 3 * mem_depth(4) + 5 || size >= march_access_count(4)) begin
    tb_error($sformatf("memory 4: %0d accesses, the reset was planned inside element 2", size));
  end
  if (full) begin
    mem_seg_read(fifo_status_slot(0), status);
    if (status[FIFO_HEAD_VALID] !== 1'b1 || fifo_count(status) != FIFO_DEPTH) begin
      tb_error($sformatf("FIFO 0 holds %0d records in the pause", fifo_count(status)));
    end
  end
  sys_reset(5);
endtask

task automatic test_compare_reset(); /*verilator no_inline_task*/
  cmp_first_run("after power-up");
  cmp_cut(1'b0);
  cmp_first_run("after a reset with reads in flight");
  cmp_cut(1'b1);
  cmp_first_run("after a reset in a pause on a full FIFO");
endtask

// DISPATCH
task automatic run_mem_test(input string name, output bit found); /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "mem_marchc_one": test_marchc_one();
    "mem_marchc_eight": test_marchc_eight();
    "mem_marchc_groups": test_marchc_groups();
    "mem_fault_types": test_fault_types();
    "mem_programmed": test_programmed();
    "mem_hold_lat1": test_hold(1);
    "mem_hold_lat2": test_hold(2);
    "mem_faillog_drain": test_faillog_drain();
    "mem_status_poll": test_status_poll();
    "mem_chain": test_chain();
    "mem_chain_lock": test_chain_lock();
    "mem_system_port": test_system_port();
    "mem_reset_midmarch": test_reset_midmarch();
    "mem_reset_lat2": test_reset_lat2();
    "mem_reset_lat2_faults": test_reset_lat2_faults();
    "mem_hold_lat2_all": test_hold_lat2_all();
    "mem_default_table": test_default_table();
    "mem_pause_reset": test_mem_pause_reset();
    "mem_pause_reset_trst": test_mem_pause_trst();
    "mem_compare_neighbours": test_compare_neighbours();
    "mem_compare_reset": test_compare_reset();
    default: found = 1'b0;
  endcase
endtask
