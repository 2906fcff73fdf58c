// Directed tests of cases that the whole-block random test found.

// ONE-CYCLE RESET
// i_rst_n is sampled low at a single rising edge, which must leave the block
// as a longer reset does. The edge comes while the sequencer waits with its
// next command at the head of the fetch FIFO, while the logic BIST waits for
// its grant behind a March group, and in Marches.
localparam int FIX_WAIT_CYCLES = 4000;

task automatic fix_reset_in_sequencer_wait(); /*verilator no_inline_task*/
  bit done;
  int end_command;

  ist_prepare(16, 80);
  void'(ist_put_wait(FIX_WAIT_CYCLES));
  void'(ist_put_end());
  ist_load(32'h0070_0000, 32'h0071_0000);
  ist_start();
  wait_cycles(300);
  reg_expect("IST_STATUS", reg_put("IST_STATUS.busy", 1));

  $display("one-cycle reset in a WAIT, cycle %0d", bus_cycle);
  sys_reset(1);
  reg_expect("IST_STATUS", 0);
  reg_expect("IST_CTRL", 0);
  reg_expect("IST_PROG_ADDR", 0);
  if (o_axi_arvalid !== 1'b0 || o_axi_awvalid !== 1'b0 || o_axi_wvalid !== 1'b0) begin
    tb_error($sformatf("AXI valid outputs %b%b%b after the reset", o_axi_arvalid, o_axi_awvalid,
                       o_axi_wvalid));
  end
  mem_wait_ready();

  // a run right after the reset
  ist_program_reset();
  end_command = ist_put_end();
  ist_load(32'h0072_0000, 32'h0073_0000);
  ist_start();
  ist_wait(IST_WAIT_LIMIT, done);
  ist_check_end(0, end_command, 0);
  ist_finish_checks();
endtask

task automatic fix_reset_in_grant_wait(); /*verilator no_inline_task*/
  logic [31:0] word;
  sched_state_t zero;

  sched_prepare();
  sched_resets_setup();
  sched_start(4'b1010);
  wait_cycles(60);
  reg_read("SCHED_STATUS", word);
  if (reg_get(word, "SCHED_STATUS.waiting") != 32'(SC_LBIST_BIT)) begin
    tb_error($sformatf("SCHED_STATUS %h before the reset, the logic BIST does not wait", word));
  end

  $display("one-cycle reset in the logic BIST's wait, cycle %0d", bus_cycle);
  sys_reset(1);
  sm_on = 1'b0;
  lb_tracing = 1'b0;
  sched_reset();
  zero.total   = 0;
  zero.waiting = '0;
  zero.running = '0;
  zero.refused = '0;
  sched_access_after_reset(zero, "first cycle after a one-cycle i_rst_n");
  lbist_apb_status(lb_state);
  if (lb_state.busy || lb_state.done || lb_state.refused) begin
    tb_error($sformatf("logic BIST %s after a one-cycle i_rst_n", lbist_state_text(lb_state)));
  end
  if (o_core_shift_en !== '0 || o_core_scan_en !== '0 || o_core_capture_req !== '0) begin
    tb_error("core controls high after a one-cycle i_rst_n");
  end
  if (sm_lb_first >= 0) begin
    tb_error($sformatf("the waiting logic BIST shifted in cycle %0d", sm_lb_first));
  end
  mem_wait_ready();
endtask

// BUILD.latency reads the latency from before the reset in cycle 0 and the
// reset configuration's from cycle 1. o_apb_prdata follows i_apb_paddr with
// psel low.
task automatic fix_reset_latency(); /*verilator no_inline_task*/
  logic [31:0] read[2];
  int nodes[$];

  node_cfg[2].enable = 1'b1;
  nodes = '{2};
  node_configure(nodes);
  reg_expect("BUILD", reg_put("BUILD.latency", 32'(spec_latency(1))), 0,
             reg_put("BUILD.latency", 32'hFF) | reg_put("BUILD.latency1", 32'hFF));
  @(negedge clk);
  i_apb_paddr = reg_addr("BUILD");
  $display("one-cycle reset with one node enabled, cycle %0d", bus_cycle);
  sys_reset(1);
  foreach (read[i]) begin
    @(negedge clk);
    read[i] = o_apb_prdata;
  end
  if (reg_get(read[0], "BUILD.latency") != 32'(spec_latency(1)) ||
      reg_get(read[1], "BUILD.latency") != 32'(spec_latency(0)) ||
      reg_get(read[0], "BUILD.latency1") != 0 || reg_get(read[1], "BUILD.latency1") != 0) begin
    tb_error($sformatf("BUILD %h in cycle 0 and %h in cycle 1, expected latency %0d, then %0d",
                       read[0], read[1], spec_latency(1), spec_latency(0)));
  end
  mem_wait_ready();
endtask

// Every r0 read of memory 1 fails. With the fault FIFO as a fail log the
// March holds on the full FIFO, with a record waiting at the collar and a
// held operation at the reset edge. With analysis the engine takes a record
// every second cycle of the read elements, and the reset edge comes at four
// offsets, each in a March of its own, so that some find a record offered.
localparam int FIX_HELD_DELAY = 300;
localparam int FIX_ANALYSIS_DELAY = 120;
localparam int FIX_ANALYSIS_OFFSETS = 4;

task automatic fix_reset_in_march(input bit analysis, input int delay); /*verilator no_inline_task*/
  int slots[$];
  logic [1023:0] status;
  int size;

  mem_init();
  for (int m = 0; m < 4; m++) plan_enable[m] = 1'b1;
  mem_fault(1, FAULT_IO, 0, 2, 1);
  repair_configure(0, !analysis);
  mem_start(0);
  wait_cycles(delay);
  $display("one-cycle reset in a March, %s, cycle %0d", analysis ? "analysis" : "fail log",
           bus_cycle);
  sys_reset(1);
  // The access of the cycle before the reset edge is logged at that edge.
  @(negedge clk);
  for (int m = 0; m < 8; m++) mem_model_clear_log(m);

  slots.push_back(ctrl_status_slot(0));
  mem_open(slots);
  mem_seg_read(ctrl_status_slot(0), status);
  if (status[15:0] !== '0) begin
    tb_error($sformatf("controller 0 status %h after a one-cycle i_rst_n", status[15:0]));
  end
  slots.delete();
  mem_open(slots);
  mem_wait_ready();
  for (int m = 0; m < 8; m++) begin
    mem_model_log_size(m, size);
    if (size != 0) tb_error($sformatf("memory %0d accessed after a one-cycle i_rst_n", m));
  end
endtask

task automatic test_fix_reset_one_cycle(); /*verilator no_inline_task*/
  fix_reset_latency();
  fix_reset_in_sequencer_wait();
  fix_reset_in_grant_wait();
  fix_reset_in_march(1'b0, FIX_HELD_DELAY);
  for (int offset = 0; offset < FIX_ANALYSIS_OFFSETS; offset++) begin
    fix_reset_in_march(1'b1, FIX_ANALYSIS_DELAY + offset);
  end
endtask

// ONE-CYCLE RESET AT POWER-UP
// Run with +POWER_UP_HOLD=1, so that the first reset is a single edge from the
// unknown state. The table's outputs must be known and at their values from
// cycle 0, and BUILD's latency fields must hold their reset values from cycle 1.
localparam int FIX_POWER_UP_CHECKED = 2;

task automatic test_fix_power_up_one_cycle(); /*verilator no_inline_task*/
  int hold;
  logic [31:0] word;

  if (!$value$plusargs("POWER_UP_HOLD=%d", hold) || hold != 1) begin
    tb_error("fix_power_up_one_cycle needs +POWER_UP_HOLD=1");
  end
  i_apb_paddr = reg_addr("BUILD");
  for (int cycle = 0; cycle < FIX_POWER_UP_CHECKED; cycle++) begin
    @(negedge clk);
    if (o_tbus_valid !== 1'b0 || o_tbus1_valid !== 1'b0 || o_core_scan_en !== '0 ||
        o_core_shift_en !== '0 || o_core_capture_req !== '0 || o_mem_ready !== '0 ||
        o_mem_ce !== '0 || o_otp_req !== 1'b0 || o_axi_arvalid !== 1'b0 ||
        o_axi_awvalid !== 1'b0 || o_axi_wvalid !== 1'b0 || o_apb_pready !== 1'b1 ||
        o_irq !== 1'b0 || o_tdo_en !== 1'b0) begin
      tb_error($sformatf("cycle %0d after a one-cycle power-up reset: an output off its reset value",
                         cycle));
    end
  end
  word = o_apb_prdata;
  if (reg_get(word, "BUILD.latency") != 32'(spec_latency(0)) ||
      reg_get(word, "BUILD.latency1") != 0) begin
    tb_error($sformatf("BUILD %h in cycle 1, expected latency %0d and latency1 0", word,
                       spec_latency(0)));
  end
  mem_wait_ready();
  reg_expect("IST_STATUS", 0);
  reg_expect("LBIST_STATUS", 0);
  reg_expect("SCHED_STATUS", 0);
endtask

// PAUSE AFTER A FAILING READ AT READ LATENCY 2
// Memories 8 (latency2 clear) and 12 (latency2 set) of controller 1 run in one
// group with up(w0) then up(r0) or up(r0,w0). A cell stuck at 1 in one of them
// fails the r0 of address 6. Every access follows the one before it by one
// cycle, except that the failing read of memory 12 followed by a read leaves
// out the cycle after the read of address 7 (Memory test, Fault records).
localparam int FIX_FAIL_ROW = 3;  // address 6, column 0
localparam int FIX_FAIL_ADDR = 6;
localparam int FIX_WORDS = 32;

task automatic fix_fail_pause(input int failing, input bit read_next); /*verilator no_inline_task*/
  int ops;
  int late;
  int size;
  int memories[2] = '{8, 12};
  longint cycle;
  longint previous;
  bit write;
  logic [13:0] addr;
  logic [63:0] wdata;

  mem_init();
  plan_enable[8] = 1'b1;
  plan_enable[12] = 1'b1;
  plan_latency2[12] = 1'b1;
  plan_element[1][0] = element_value(1'b0, '{OP_W0});
  if (read_next) plan_element[1][1] = element_value(1'b0, '{OP_R0});
  else plan_element[1][1] = element_value(1'b0, '{OP_R0, OP_W0});
  plan_last[1] = 1;
  mem_fault(failing, FAULT_STUCK, FIX_FAIL_ROW, 0, 1);
  mem_configure(1);
  mem_run(1, 1'b0);

  // the access that comes a cycle late: the first of address 8 in element 1
  ops = read_next ? 1 : 2;
  late = (failing == 12 && read_next) ? FIX_WORDS + ops * (FIX_FAIL_ADDR + 2) : -1;
  foreach (memories[k]) begin
    mem_model_log_size(memories[k], size);
    if (size != FIX_WORDS * (1 + ops)) begin
      tb_error($sformatf("memory %0d: %0d accesses, expected %0d", memories[k], size,
                         FIX_WORDS * (1 + ops)));
      continue;
    end
    previous = -1;
    for (int i = 0; i < size; i++) begin
      mem_model_access(memories[k], i, cycle, write, addr, wdata);
      if (i > 0 && cycle - previous != ((i == late) ? 2 : 1)) begin
        tb_error($sformatf("memory %0d access %0d in cycle %0d, %0d after the one before, %s %0d",
                           memories[k], i, cycle, cycle - previous, "expected",
                           (i == late) ? 2 : 1));
      end
      previous = cycle;
    end
  end
endtask

task automatic test_fix_lat2_fail_pause(); /*verilator no_inline_task*/
  $display("failing read of memory 12 (latency2 set) followed by a read");
  fix_fail_pause(12, 1'b1);
  $display("failing read of memory 12 followed by a write");
  fix_fail_pause(12, 1'b0);
  $display("failing read of memory 8 (latency2 clear) followed by a read");
  fix_fail_pause(8, 1'b1);
endtask

// PAUSE BEHIND A RECORD REGISTER AT READ LATENCY 1
// Every collar keeps the record of one failing read in a register, and a
// latency-1 read at compare while its collar's register is full and not taken
// pauses the run (Memory test, Fault records). Memories 8 and 9 of controller
// 1 run in one group with latency2 clear and the microcode of fix_fail_pause.
// When both fail the r0 of address 6, one record is taken in the cycle after
// the compare and the other waits one more cycle. With r0 alone the read of
// address 7 is then at compare, so the read of address 8 comes a cycle late.
// With r0,w0 no read is at compare and no cycle is lost, as with one failing
// memory. Times are checked against the rule and against the March simulator.
longint fix_moves[$];  // cycles in which controller 1 moves a record into its FIFO
bit fix_moves_on = 1'b0;

`ifndef GATE_NETLIST
always @(posedge clk) begin : fix_move_trace
  if (fix_moves_on && u_dut.u_hold_check.record_valid[1] === 1'b1) fix_moves.push_back(bus_cycle);
end
`endif

// Bus cycle of access index of memory m, which the memory model logs one later
function automatic longint fix_cycle(int m, int index); /*verilator no_inline_task*/
  return mem_access_cycle(m, index) - 1;
endfunction

// Every access of memory m follows the one before it by one cycle, and access
// late by gap cycles
task automatic fix_check_gaps(input int m, input int late,
                              input longint gap); /*verilator no_inline_task*/
  for (int i = 1; i < mem_log_length(m); i++) begin
    longint expected = (i == late) ? gap : 1;
    longint seen = fix_cycle(m, i) - fix_cycle(m, i - 1);
    if (seen != expected) begin
      tb_error($sformatf("memory %0d access %0d in cycle %0d, %0d after the one before, %s %0d",
                         m, i, fix_cycle(m, i), seen, "expected", expected));
    end
  end
endtask

// Access times of memory m against the March simulator's, from access late on
// later by extra cycles, which the simulator's FIFO with room cannot give
task automatic fix_check_model(input int m, input int late,
                               input longint extra); /*verilator no_inline_task*/
  int errors = 0;
  if (mem_log_length(m) != march_access_count(m)) return;
  for (int i = 1; i < mem_log_length(m); i++) begin
    longint seen = fix_cycle(m, i) - fix_cycle(m, 0);
    longint expected = march_access_time(m, i) - march_access_time(m, 0) +
        ((late >= 0 && i >= late) ? extra : 0);
    if (seen != expected && errors++ < 4) begin
      tb_error($sformatf("memory %0d access %0d in cycle %0d after the first, %s %0d", m, i,
                         seen, "the March simulator gives", expected));
    end
  end
endtask

function automatic string fix_moves_text(); /*verilator no_inline_task*/
  string text = "";
  foreach (fix_moves[i]) text = {text, $sformatf(" %0d", fix_moves[i])};
  return text;
endfunction

// late is the access that comes a cycle late, -1 for none
task automatic fix_lat1_pause(input int failing[$], input bit read_next,
                              input int late); /*verilator no_inline_task*/
  int memories[2] = '{8, 9};
  int size;
  int ops = read_next ? 1 : 2;

  mem_init();
  march_record_rule(1);
  foreach (memories[k]) plan_enable[memories[k]] = 1'b1;
  plan_element[1][0] = element_value(1'b0, '{OP_W0});
  if (read_next) plan_element[1][1] = element_value(1'b0, '{OP_R0});
  else plan_element[1][1] = element_value(1'b0, '{OP_R0, OP_W0});
  plan_last[1] = 1;
  foreach (failing[k]) mem_fault(failing[k], FAULT_STUCK, FIX_FAIL_ROW, 0, 1);
  mem_configure(1);
  fix_moves.delete();
  fix_moves_on = 1'b1;
  mem_run(1, 1'b0);
  fix_moves_on = 1'b0;

  $display("failing read of address %0d in cycle %0d, records moved in cycles%s", FIX_FAIL_ADDR,
           fix_cycle(8, FIX_WORDS + ops * FIX_FAIL_ADDR), fix_moves_text());
  foreach (memories[k]) begin
    mem_model_log_size(memories[k], size);
    if (size != FIX_WORDS * (1 + ops)) begin
      tb_error($sformatf("memory %0d: %0d accesses, expected %0d", memories[k], size,
                         FIX_WORDS * (1 + ops)));
      continue;
    end
    fix_check_gaps(memories[k], late, 2);
    fix_check_model(memories[k], -1, 0);
  end
endtask

task automatic test_fix_lat1_pair_read(); /*verilator no_inline_task*/
  $display("failing read of memories 8 and 9 followed by a read");
  fix_lat1_pause('{8, 9}, 1'b1, FIX_WORDS + FIX_FAIL_ADDR + 2);
endtask

task automatic test_fix_lat1_pair_write(); /*verilator no_inline_task*/
  $display("failing read of memories 8 and 9 followed by a write");
  fix_lat1_pause('{8, 9}, 1'b0, -1);
endtask

task automatic test_fix_lat1_one_read(); /*verilator no_inline_task*/
  $display("failing read of memory 8 alone followed by a read");
  fix_lat1_pause('{8}, 1'b1, -1);
endtask

// PAUSE BEHIND A FULL FIFO AT READ LATENCY 1
// Memory 8 alone, with the FIFO as a fail log that nothing pops at first. The
// r0 of addresses 0 to FIFO_DEPTH - 1 fill the FIFO, and the r0 of address 16
// fails while it is full, so its record waits in the collar's register. The
// run pauses from the first cycle in which a read of the collar is at compare
// behind it, which is the cycle after the next read, and the reads before that
// pass. Long after, one record is popped over APB, and the operation due in
// the first pause cycle issues in the cycle in which the controller takes the
// waiting record.
localparam int FIX_FULL_ADDR = 16;
localparam int FIX_FULL_WAIT = 300;

task automatic fix_lat1_full(input bit read_next); /*verilator no_inline_task*/
  int ops = read_next ? 1 : 2;
  int failing = FIX_WORDS + ops * FIX_FULL_ADDR;  // access index of the failing read
  int waiting = failing + ops;  // the read at compare behind the waiting record
  int resumed = waiting + 1;  // the operation due in the first pause cycle
  int size;
  logic [31:0] head;
  longint pop_cycle;
  longint take = -1;
  longint moves_before;

  mem_init();
  march_record_rule(1);
  plan_enable[8] = 1'b1;
  plan_element[1][0] = element_value(1'b0, '{OP_W0});
  if (read_next) plan_element[1][1] = element_value(1'b0, '{OP_R0});
  else plan_element[1][1] = element_value(1'b0, '{OP_R0, OP_W0});
  plan_last[1] = 1;
  for (int a = 0; a < FIFO_DEPTH; a++) mem_fault(8, FAULT_STUCK, a >> 1, a & 1, 1);
  mem_fault(8, FAULT_STUCK, FIX_FULL_ADDR >> 1, FIX_FULL_ADDR & 1, 1);
  mem_configure(1);
  fix_moves.delete();
  fix_moves_on = 1'b1;
  mem_start(1);
  wait_cycles(FIX_FULL_WAIT);

  // paused with a full FIFO
  mem_model_log_size(8, size);
  moves_before = fix_moves.size();
  reg_read("FAILLOG_HEAD", head, 1);
  if (size != resumed || reg_get(head, "FAILLOG_HEAD.valid") != 1 ||
      int'(reg_get(head, "FAILLOG_HEAD.count")) != FIFO_DEPTH || moves_before != FIFO_DEPTH) begin
    tb_error($sformatf("before the pop: %0d accesses, FAILLOG_HEAD[1] %h, %0d records moved, %s",
                       size, head, moves_before,
                       $sformatf("expected %0d accesses and %0d records", resumed, FIFO_DEPTH)));
  end
  got_records[8].push_back(int'(reg_get(head, "FAILLOG_HEAD.record")));
  reg_write("FAILLOG_POP", reg_put("FAILLOG_POP.pop", 1), 1);
  pop_cycle = apb_done_cycle;
  mem_drain(1);
  fix_moves_on = 1'b0;
  mem_check_run(1, 1'b0);

  foreach (fix_moves[i]) begin
    if (fix_moves[i] > pop_cycle) begin
      take = fix_moves[i];
      break;
    end
  end
  $display("failing read in cycle %0d, pop in cycle %0d, records moved in cycles%s",
           size > failing ? fix_cycle(8, failing) : -1, pop_cycle, fix_moves_text());
  mem_model_log_size(8, size);
  if (size != FIX_WORDS * (1 + ops)) begin
    tb_error($sformatf("memory 8: %0d accesses, expected %0d", size, FIX_WORDS * (1 + ops)));
    return;
  end
  if (take < 0) begin
    tb_error("no record moved after the pop");
    return;
  end
  if (fix_cycle(8, resumed) != take) begin
    tb_error($sformatf("the run goes on in cycle %0d, the waiting record is taken in cycle %0d",
                       fix_cycle(8, resumed), take));
  end
  fix_check_gaps(8, resumed, take - fix_cycle(8, waiting));
  fix_check_model(8, resumed, take - fix_cycle(8, waiting) - 1);
endtask

task automatic test_fix_lat1_full_pause(); /*verilator no_inline_task*/
  $display("failing read behind a full FIFO followed by reads");
  fix_lat1_full(1'b1);
  $display("failing read behind a full FIFO followed by a write and a read");
  fix_lat1_full(1'b0);
endtask

task automatic run_fix_test(input string name, output bit found); /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "fix_reset_one_cycle": test_fix_reset_one_cycle();
    "fix_lat2_fail_pause": test_fix_lat2_fail_pause();
    "fix_lat1_pair_read": test_fix_lat1_pair_read();
    "fix_lat1_pair_write": test_fix_lat1_pair_write();
    "fix_lat1_one_read": test_fix_lat1_one_read();
    "fix_lat1_full_pause": test_fix_lat1_full_pause();
    "fix_power_up_one_cycle": test_fix_power_up_one_cycle();
    default: found = 1'b0;
  endcase
endtask
