// Power-budgeted scheduler tests.

// COMMON SETUP
task automatic sched_prepare(); /*verilator no_inline_task*/
  lbist_prepare();
  lb_by_tap = 1'b0;
  lb_wait_limit = 20_000;
  count_check = 1'b0;
  sched_plan_reset();
  sched_reset();
  sp_cycle.delete();
  sp_word.delete();
endtask

localparam logic [3:0] SC_LBIST_BIT = 4'b1000;

// START
// One scan that starts the selected controllers and, with bit 3, the logic
// BIST. The March and logic BIST runs are predicted, the logs cleared, and
// the monitor and the core trace started. A joining start adds its runs to
// those already watched.
logic [3:0] sc_started;
logic [3:0] sc_new;
bit sc_join = 1'b0;
bit sc_lbist_accept = 1'b1;
bit sc_lbist_predict = 1'b1;
longint sc_update_edge;

task automatic sched_do_start(); /*verilator no_inline_task*/
  int slots[$];
  seg_array_t wvalues;
  seg_array_t rvalues;

  sched_model_sync();
  for (int c = 0; c < CONTROLLERS; c++) begin
    if (!sc_new[c]) continue;
    if (march_run(c) < 0) tb_error($sformatf("March simulator refused controller %0d's run", c));
    for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
      mem_model_clear_log(SLOTS_PER_CONTROLLER * c + j);
      got_records[SLOTS_PER_CONTROLLER*c+j].delete();
    end
    fifo_depth_seen[c] = 0;
    slots.push_back(ctrl_status_slot(c));
    slots.push_back(fifo_status_slot(c));
  end
  if (sc_new[SCHED_LBIST]) begin
    slots.push_back(LBIST_STATUS_SLOT);
    if (sc_lbist_accept && sc_lbist_predict) lbist_predict();
    lb_trace.delete();
    lb_irq_trace.delete();
    lb_tracing = 1'b1;
  end
  slots.push_back(SCHED_STATUS_SLOT);
  net_open(slots);

  if (!sc_join) begin
    sp_cycle.delete();
    sp_word.delete();
    sched_monitor_begin(sc_new[SCHED_LBIST] ? lb_setup.cores : '0);
  end else begin
    for (int c = 0; c < CONTROLLERS; c++) if (sc_new[c]) sm_count_records(c);
    if (sc_new[SCHED_LBIST]) begin
      sm_cores = lb_setup.cores;
      sm_lb_first = -1;
      sm_lb_last = -1;
    end
  end
  wvalues = net_shift_back_values();
  for (int c = 0; c < CONTROLLERS; c++) begin
    if (sc_new[c]) wvalues[ctrl_status_slot(c)] = 1024'(1) << CTRL_START;
  end
  if (sc_new[SCHED_LBIST]) wvalues[LBIST_STATUS_SLOT] = 1024'(1) << LB_START;
  net_rw_all(wvalues, rvalues);
  sc_update_edge = lb_update_edge;
  lb_start_edge  = lb_update_edge;
  for (int c = 0; c < CONTROLLERS; c++) begin
    if (!sc_new[c]) continue;
    if (rvalues[ctrl_status_slot(c)][CTRL_BUSY] !== 1'b0) begin
      tb_error($sformatf("controller %0d busy before its start", c));
    end
    void'(sched_controller_start(c));
  end
  if (sc_new[SCHED_LBIST]) begin
    lb_state_before = lbist_decode(rvalues[LBIST_STATUS_SLOT]);
    void'(sched_lbist_start(int'(lb_setup.cores)));
    if (sc_lbist_accept) net_lbist_busy = 1'b1;
  end
  if (sc_new[2:0] != '0) net_chain_locked = 1'b1;
endtask

// Empties a fail log over APB until the controller is idle and the log
// empty, reading SCHED_STATUS between the pops. The final controller status
// comes from its status segment.
task automatic sched_drain(int c); /*verilator no_inline_task*/
  logic [31:0] word;
  logic [31:0] status;
  logic [26:0] record;
  int slots[$];
  forever begin
    sched_poll_once();
    reg_read("FAILLOG_HEAD", word, c);
    if (reg_get(word, "FAILLOG_HEAD.valid") == 1) begin
      record = 27'(reg_get(word, "FAILLOG_HEAD.record"));
      got_records[SLOTS_PER_CONTROLLER*c+int'(record[26:24])].push_back(int'(record));
      reg_write("FAILLOG_POP", reg_put("FAILLOG_POP.pop", 1), c);
      continue;
    end
    reg_read("BIST_STATUS", status, c);
    if (reg_get(status, "BIST_STATUS.busy") == 1) begin
      wait_cycles($urandom_range(12, 1));
      continue;
    end
    reg_read("FAILLOG_HEAD", word, c);
    if (reg_get(word, "FAILLOG_HEAD.valid") == 1) continue;
    break;
  end
  slots = '{ctrl_status_slot(c)};
  net_open(slots);
  seg_read(ctrl_status_slot(c), run_status[c]);
  net_chain_locked = 1'b0;
endtask

// Drains every started controller, checks its run against the March
// simulator, then the logic BIST run against its model.
task automatic sched_do_finish(bit march_budget); /*verilator no_inline_task*/
  for (int c = 0; c < CONTROLLERS; c++) begin
    if (!sc_started[c]) continue;
    sched_drain(c);
    do_check(c, march_budget);
  end
  if (sc_started[SCHED_LBIST]) lbist_do_finish();
endtask

typedef enum int {
  SC_RUN_START,
  SC_RUN_FINISH
} sched_run_op_t;

bit sr_pending = 1'b0;
sched_run_op_t sr_op;
bit sr_flag;

initial begin : sched_run_server
  forever begin
    wait (sr_pending);
    case (sr_op)
      SC_RUN_START: sched_do_start();
      default: sched_do_finish(sr_flag);
    endcase
    sr_pending = 1'b0;
  end
end

task automatic sched_run_call(sched_run_op_t op, bit flag = 1'b0); /*verilator no_inline_task*/
  sr_op = op;
  sr_flag = flag;
  sr_pending = 1'b1;
  wait (!sr_pending);
endtask

task automatic sched_start(logic [3:0] started, bit lbist_accept = 1'b1); /*verilator no_inline_task*/
  sc_started = started;
  sc_new = started;
  sc_join = 1'b0;
  sc_lbist_accept = lbist_accept;
  sched_run_call(SC_RUN_START);
endtask

// A start of more requesters while the earlier ones are watched. A logic
// BIST run that will be cancelled is not predicted, because the chains keep
// their contents.
task automatic sched_start_join(logic [3:0] started, bit predict = 1'b1); /*verilator no_inline_task*/
  sc_started |= started;
  sc_new = started;
  sc_join = 1'b1;
  sc_lbist_accept = 1'b1;
  sc_lbist_predict = predict;
  sched_run_call(SC_RUN_START);
  sc_join = 1'b0;
  sc_lbist_predict = 1'b1;
endtask

task automatic sched_finish(bit march_budget = 1'b1); /*verilator no_inline_task*/
  sched_run_call(SC_RUN_FINISH, march_budget);
  sm_on = 1'b0;
endtask

// The Update-DR acts a fixed few cycles after the rising TCK edge into it,
// as the logic BIST tests allow.
longint sc_update_delay = -1;

function automatic void sched_check_update(string label, longint update); /*verilator no_inline_task*/
  longint delay;
  delay = update - sc_update_edge;
  if (sc_update_delay < 0) sc_update_delay = delay;
  if (delay < LB_UPDATE_MIN || delay > 2 * tck_half + LB_UPDATE_MIN + 1) begin
    tb_error($sformatf(
             "%s: the first grant places the Update-DR in cycle %0d, %0d cycles after its TCK edge",
             label,
             update,
             delay
             ));
  end
endfunction

// Every check of a finished scenario: the budget at the ports, arrival
// order, the model's grant cycles and the idle status. A start from the TAP
// also places the Update-DR against its TCK edge.
task automatic sched_check_all(string label, logic [3:0] started, bit by_tap = 1'b1); /*verilator no_inline_task*/
  longint update;
  update = sched_derive_update(started);
  if (by_tap) sched_check_update(label, update);
  sched_monitor_weight(label);
  sched_monitor_order(label, started, update + (sc_enable ? 10 : 2));
  sched_compare_model(label, started, update);
  sched_check_polls(label);
  sched_expect_apb(sched_idle_state(), {label, ", at the end"});
endtask

function automatic slot_flags_t sched_slot_flags(int slots[$]); /*verilator no_inline_task*/
  slot_flags_t flags;
  foreach (flags[s]) flags[s] = 1'b0;
  foreach (slots[i]) flags[slots[i]] = 1'b1;
  return flags;
endfunction

// Configuration helpers
task automatic sched_collar(int m, int group, int weight); /*verilator no_inline_task*/
  plan_enable[m] = 1'b1;
  plan_group[m] = group;
  sc_collar_weight[m] = weight;
endtask

// BUILD
// The build bit, the slots, and an idle status that ignores the cancel. Without
// the scheduler a March and a logic BIST started together run at once.
task automatic test_sched_build(); /*verilator no_inline_task*/
  int slots[$];
  logic [31:0] word;
  logic slverr;
  sched_state_t zero;

  sched_prepare();
  mem_init();
  apb_read(SC_BUILD_ADDR, word, slverr);
  if (word[SC_BUILD_BIT] !== SCHED_EN || slverr !== 1'b0) tb_error($sformatf("BUILD %h", word));
  for (int s = 0; s < NUM_SLOTS; s++) slots.push_back(s);
  net_open(slots);
  $display("open path %0d bits, slot 85 at %0d, slot 86 at %0d", net_path_length(),
           net_sib_position(SCHED_CONFIG_SLOT), net_sib_position(SCHED_STATUS_SLOT));
  net_close();
  zero = sched_idle_state();
  sched_expect_apb(zero, "after reset");
  apb_write(SC_CTRL_ADDR, 32'h1, slverr);
  if (slverr !== 1'b0) tb_error($sformatf("SCHED_CTRL write: pslverr %b", slverr));
  apb_read(SC_CTRL_ADDR, word, slverr);
  if (word !== '0 || slverr !== 1'b0)
    tb_error($sformatf("SCHED_CTRL reads %h, pslverr %b", word, slverr));
  sched_expect_apb(zero, "after a cancel with nothing waiting");

  for (int n = 0; n < 2; n++) lbist_core_setup(n, 3, 6, 1, 1);
  lbist_use(nonzero_seed(), 3, 2, 10, 8'b0000_0011);
  for (int m = 0; m < 2; m++) sched_collar(m, 0, 9);
  sched_collar(4, 1, 9);
  sc_core_weight[0] = 9;
  mem_configure(0);
  if (SCHED_EN) sched_configure();
  sched_start(4'b1001);
  sched_finish();
  sched_check_all("release 1.1 start", 4'b1001);
endtask

// ENABLE AT 0
// Weights far over a budget of 1 are neither checked nor held, the cycle
// counts of release 1.1 hold, and running and total still follow the grants.
task automatic test_sched_enable_off(); /*verilator no_inline_task*/
  sched_prepare();
  mem_init();
  lb_by_tap = 1'b1;
  for (int n = 0; n < 4; n++) lbist_core_setup(n, 3, 6, $urandom_range(3, 1), 1);
  lbist_use(nonzero_seed(), 4, 3, 12, 8'b0000_1111);
  for (int n = 0; n < 4; n++) sc_core_weight[n] = 7;
  sched_collar(0, 0, 15);
  sched_collar(1, 0, 15);
  sched_collar(5, 2, 3);
  sched_collar(9, 0, 8);
  sched_collar(12, 1, 8);
  sched_collar(20, 4, 11);
  sched_collar(21, 4, 1);
  mem_fault(1, FAULT_STUCK, 2, 5, 1);
  mem_fault(20, FAULT_STUCK, 1, 3, 0);
  for (int c = 0; c < CONTROLLERS; c++) mem_configure(c);
  sc_budget = 1;
  sc_enable = 1'b0;
  sched_configure();
  sched_start(4'b1111);
  sched_finish();
  sched_check_all("enable 0", 4'b1111);
endtask

// BUDGET THAT BINDS
// Controller 0 starts first with weight 6 of 10. Controller 1's heavy group
// 0 then waits, and controller 2's light group and the logic BIST, which
// would fit, wait behind it. Later groups queue behind them in turn.
task automatic test_sched_binding(); /*verilator no_inline_task*/
  sched_prepare();
  mem_init();
  for (int n = 0; n < 2; n++) lbist_core_setup(n, 4, 8, $urandom_range(3, 1), 1);
  lbist_use(nonzero_seed(), 6, 4, 20, 8'b0000_0011);
  sc_core_weight[0] = 1;
  sc_core_weight[1] = 2;
  sched_collar(0, 0, 3);
  sched_collar(1, 0, 3);
  sched_collar(2, 1, 4);
  sched_collar(3, 2, 2);
  sched_collar(8, 0, 4);
  sched_collar(9, 0, 4);
  sched_collar(10, 3, 5);
  sched_collar(16, 0, 2);
  sched_collar(17, 2, 3);
  sched_collar(18, 2, 3);
  mem_fault(1, FAULT_STUCK, 3, 9, 1);
  mem_fault(9, FAULT_STUCK, 2, 4, 0);
  mem_fault(17, FAULT_STUCK, 4, 40, 1);
  for (int c = 0; c < CONTROLLERS; c++) mem_configure(c);
  sc_budget = 10;
  sc_enable = 1'b1;
  sched_configure();
  sched_start(4'b1111);
  sched_finish();
  sched_check_all("binding budget", 4'b1111);
  if (sm_heavy_waits == 0) tb_error("no light request waited behind a heavier one");
  if (sched_max_total() != sc_budget) begin
    tb_error($sformatf("the budget never filled: largest total %0d", sched_max_total()));
  end
endtask

// FOUR REQUESTS IN ONE CYCLE
// A budget that never binds: the four first requests are granted in four
// successive cycles, none more than four after its request, and each March
// C- group keeps to 10 N + 64.
task automatic test_sched_four(); /*verilator no_inline_task*/
  longint update;
  longint grant;
  sched_prepare();
  mem_init();
  for (int n = 4; n < 8; n++) lbist_core_setup(n, 3, 6, $urandom_range(3, 1), 1);
  lbist_use(nonzero_seed(), 5, 3, 12, 8'b1111_0000);
  for (int n = 4; n < 8; n++) sc_core_weight[n] = 15;
  for (int m = 0; m < 8; m++) sched_collar(m, m < 3 ? 0 : 4, 15);
  for (int m = 8; m < 16; m++) sched_collar(m, 2, 15);
  for (int m = 16; m < 20; m++) sched_collar(m, 0, 15);
  for (int c = 0; c < CONTROLLERS; c++) mem_configure(c);
  sc_budget = 480;
  sc_enable = 1'b1;
  sched_configure();
  sched_start(4'b1111);
  sched_finish();
  sched_check_all("budget never binds", 4'b1111);

  update = sched_derive_update(4'b1111);
  for (int c = 0; c < CONTROLLERS; c++) begin
    grant = sm_group_grant(c, c == 0 ? 0 : (c == 1 ? 2 : 0));
    if (grant != update + 11 + c) begin
      tb_error($sformatf(
               "controller %0d granted in Update-DR + %0d, expected %0d", c, grant - update, 11 + c
               ));
    end
  end
  grant = sm_lbist_grant();
  if (grant != update + 14) begin
    tb_error($sformatf("logic BIST granted in Update-DR + %0d, expected 14", grant - update));
  end
  if (sm_group_grant(0, 4) - (sm_last[0][0] + 1) > 4) begin
    tb_error($sformatf(
             "controller 0 group 4 granted %0d cycles after its request",
             sm_group_grant(
                 0, 4
             ) - (sm_last[0][0] + 1)
             ));
  end
endtask

// OVERSIZE STARTS
// A controller whose second group is over the budget is refused after its
// check and keeps its status. A logic BIST start over the budget is refused
// the release 1.1 way and keeps its status and signatures. Then weights of
// 0 under a budget of 0.
logic [31:0] sc_probe[2];

task automatic sched_probe_check(longint offset0, longint offset1, int c); /*verilator no_inline_task*/
  longint start_edge;
  logic   slverr;
  start_edge = lb_update_edge;
  wait (lb_update_edge != start_edge);
  apb_transfer(1'b0, SC_BIST_STATUS_ADDR + 12'(4 * c), '0, lb_update_edge + offset0, sc_probe[0],
               slverr);
  apb_transfer(1'b0, SC_BIST_STATUS_ADDR + 12'(4 * c), '0, lb_update_edge + offset1, sc_probe[1],
               slverr);
endtask

// o_mem_ready of every memory over the cycles after the next Update-DR
task automatic sched_watch_ready(int cycles, output logic [NUM_MEMS-1:0] seen); /*verilator no_inline_task*/
  longint start_edge;
  start_edge = lb_update_edge;
  seen = '1;
  wait (lb_update_edge != start_edge);
  repeat (cycles) begin
    @(posedge clk);
    seen &= o_mem_ready;
  end
endtask

task automatic test_sched_oversize(); /*verilator no_inline_task*/
  logic [1023:0] status_before;
  logic [1023:0] status_after;
  logic [1023:0] fifo;
  logic [31:0] word;
  logic slverr;
  logic [NUM_MEMS-1:0] ready_seen;
  seg_array_t wvalues;
  seg_array_t rvalues;
  logic [255:0] pattern;
  int slots[$];
  sched_state_t expected;

  sched_prepare();
  mem_init();
  apb_write(12'h018, 32'h0, slverr);
  for (int n = 0; n < 2; n++) lbist_core_setup(n, 3, 6, 1, 1);
  sched_collar(0, 0, 2);
  sched_collar(1, 0, 2);
  sched_collar(2, 1, 6);
  sched_collar(3, 1, 6);
  mem_fault(2, FAULT_STUCK, 5, 6, 1);
  mem_configure(0);
  sc_core_weight[0] = 6;
  sc_core_weight[1] = 6;

  // a good run under a budget of 12 sets done, fail and group
  sc_budget = 12;
  sc_enable = 1'b1;
  sched_configure();
  lbist_use(nonzero_seed(), 3, 2, 10, 8'b0000_0011);
  sched_start(4'b1001);
  sched_finish();
  sched_check_all("before the oversize starts", 4'b1001);

  // Controller 0's group 1 weighs 12 against 10. It is busy through the
  // check, then refused with done, fail and group as before.
  sc_budget = 10;
  sched_configure();
  slots = '{ctrl_status_slot(0), fifo_status_slot(0)};
  mem_open(slots);
  mem_seg_read(ctrl_status_slot(0), status_before);
  apb_write(12'h014, 32'hF, slverr);
  sched_monitor_begin('0);
  fork
    sched_probe_check(sc_update_delay + 4, sc_update_delay + 12, 0);
    mem_seg_rw(ctrl_status_slot(0), 1024'(1) << CTRL_START, status_after);
    sched_watch_ready(40, ready_seen);
  join
  sm_on = 1'b0;
  if (sched_controller_start(0) != 1) tb_error("the model accepts the oversize start");
  if (sc_probe[0][1:0] !== 2'b01 || sc_probe[0][10] !== 1'b0) begin
    tb_error($sformatf("BIST_STATUS[0] %h during the start check, expected busy only", sc_probe[0]
             ));
  end
  if (sc_probe[1][1:0] !== {status_before[CTRL_DONE], 1'b0} || sc_probe[1][10] !== 1'b1 ||
      sc_probe[1][9:2] !== ctrl_fail(
          status_before
      )) begin
    tb_error($sformatf(
             "BIST_STATUS[0] %h after the check, expected refused with done %b fail %b",
             sc_probe[1],
             status_before[CTRL_DONE],
             ctrl_fail(
                 status_before
             )
             ));
  end
  mem_seg_read(ctrl_status_slot(0), status_after);
  if (status_after[CTRL_BUSY] !== 1'b0 || status_after[CTRL_REFUSED] !== 1'b1 ||
      status_after[CTRL_DONE] !== status_before[CTRL_DONE] || ctrl_fail(
          status_after
      ) !== ctrl_fail(
          status_before
      ) || ctrl_group(
          status_after
      ) != ctrl_group(
          status_before
      )) begin
    tb_error($sformatf(
             "controller 0 status %h after the refused start, %h before",
             status_after[14:0],
             status_before[14:0]
             ));
  end
  mem_seg_read(fifo_status_slot(0), fifo);
  if (fifo[FIFO_HEAD_VALID] !== 1'b0 || fifo[57] !== 1'b0) begin
    tb_error($sformatf("FIFO 0 status %h after the refused start", fifo[95:0]));
  end
  for (int m = 0; m < 4; m++) begin
    if (sm_first[0][sm_collar_group[m]] >= 0)
      tb_error($sformatf("memory %0d accessed after a refused start", m));
  end
  if (ready_seen !== '1) tb_error($sformatf("o_mem_ready fell during the check: %b", ready_seen));
  apb_read(12'h014, word, slverr);
  if (word[1] !== 1'b0)
    tb_error($sformatf("bist_done set by a refused start: IRQ_STATUS %h", word));
  expected = sched_idle_state();
  sched_expect_apb(expected, "after the refused controller start");
  if (expected.refused !== 4'b0001) tb_error($sformatf("model mask %b", expected.refused));

  // The logic BIST over the budget: its status and the signatures written
  // into the signature segment stay.
  lbist_use(nonzero_seed(), 3, 2, 10, 8'b0000_0011);
  for (int w = 0; w < 8; w++) pattern[32*w+:32] = $urandom();
  slots = '{LBIST_STATUS_SLOT, LBIST_SIG_SLOT};
  net_open(slots);
  wvalues = net_shift_back_values();
  wvalues[LBIST_SIG_SLOT] = 1024'(pattern);
  net_scan(wvalues, sched_slot_flags('{LBIST_STATUS_SLOT}), rvalues);
  lbist_start_refused("a run over the budget");
  void'(sched_lbist_start(8'b0000_0011));
  slots = '{LBIST_SIG_SLOT};
  net_open(slots);
  wvalues = net_shift_back_values();
  net_scan(wvalues, sched_slot_flags(slots), rvalues);
  if (rvalues[LBIST_SIG_SLOT][255:0] !== pattern) begin
    tb_error(
        $sformatf(
        "signatures %h after the refused start, %h written", rvalues[LBIST_SIG_SLOT][255:0], pattern
        ));
  end
  net_close();
  sched_expect_apb(sched_idle_state(), "after the refused logic BIST start");

  // accepted starts clear their mask bits
  sc_collar_weight[3] = 4;
  sc_core_weight[1]   = 4;
  sched_configure();
  sched_start(4'b1001);
  sched_finish();
  sched_check_all("after the oversize starts", 4'b1001);

  // weights of 0 under a budget of 0, then one collar of weight 1 refused
  sched_plan_reset();
  sched_collar(0, 0, 0);
  sched_collar(1, 0, 0);
  sched_collar(2, 1, 0);
  sched_collar(3, 1, 0);
  sc_budget = 0;
  sc_enable = 1'b1;
  sched_configure();
  lbist_use(nonzero_seed(), 3, 2, 10, 8'b0000_0011);
  sched_start(4'b1001);
  sched_finish();
  sched_check_all("budget 0", 4'b1001);
  sc_collar_weight[2] = 1;
  sched_configure();
  sched_start(4'b0001);
  wait_cycles(40);
  sm_on = 1'b0;
  net_chain_locked = 1'b0;
  slots = '{ctrl_status_slot(0)};
  mem_open(slots);
  mem_seg_read(ctrl_status_slot(0), status_after);
  if (status_after[CTRL_REFUSED] !== 1'b1 || status_after[CTRL_BUSY] !== 1'b0) begin
    tb_error($sformatf("a group of weight 1 under a budget of 0: status %h", status_after[14:0]));
  end
  sched_expect_apb(sched_idle_state(), "after a weight of 1 against a budget of 0");
endtask

// CANCEL
// A log-only group whose FIFO fills holds its weight. The logic BIST run
// that waits behind it is cancelled, its cores go back to their nodes and
// a node test on them passes. The March then ends once its log is drained.
task automatic test_sched_cancel(); /*verilator no_inline_task*/
  logic [31:0] word;
  logic [1023:0] status;
  int slots[$];
  logic slverr;
  sched_state_t expected;
  longint cancel;
  longint lbist_update;
  int nodes[$];
  int wait_command;

  sched_prepare();
  mem_init();
  apb_write(12'h018, 32'h8, slverr);
  apb_write(12'h014, 32'hF, slverr);
  for (int n = 2; n < 4; n++) lbist_core_setup(n, 3, 6, 1, 1);
  sched_collar(0, 0, 5);
  mem_fault(0, FAULT_IO, 0, 1, 1);
  mem_configure(0);
  sched_collar(8, 0, 9);
  mem_configure(1);
  sc_core_weight[2] = 2;
  sc_core_weight[3] = 2;
  sc_budget = 8;
  sc_enable = 1'b1;
  sched_configure();

  // a cancel with nothing waiting changes nothing
  sched_cancel_by_tap();
  sched_expect_segment(sched_idle_state(), "a cancel with the logic BIST idle");
  lbist_read_status();
  if (lb_state.busy || lb_state.done || lb_state.refused) begin
    tb_error($sformatf("logic BIST %s after a cancel while idle", lbist_state_text(lb_state)));
  end

  // the March fills its log and holds
  sched_start(4'b0001);
  wait_cycles(300);
  lbist_use(nonzero_seed(), 3, 2, 10, 8'b0000_1100);
  sm_cores = 8'b0000_1100;
  lbist_start(1'b1);
  lbist_update = lb_update_edge + LB_UPDATE_MIN;
  void'(sched_lbist_start(8'b0000_1100));
  wait_cycles(200);
  expected.total   = 5;
  expected.waiting = SC_LBIST_BIT;
  expected.running = 4'b0001;
  expected.refused = 4'(sched_refused_mask());
  sched_expect_apb(expected, "a logic BIST run behind a held group");

  // an oversize start of controller 1 leaves the waiting request as it was
  slots = '{ctrl_status_slot(1)};
  net_open(slots);
  seg_rw(ctrl_status_slot(1), 1024'(1) << CTRL_START, status);
  if (sched_controller_start(1) != 1) tb_error("the model accepts controller 1's start");
  wait_cycles(20);
  seg_read(ctrl_status_slot(1), status);
  if (status[CTRL_REFUSED] !== 1'b1 || status[CTRL_BUSY] !== 1'b0) begin
    tb_error($sformatf("controller 1 status %h after an oversize start", status[15:0]));
  end
  net_close();
  expected.refused = 4'(sched_refused_mask());
  sched_expect_apb(expected, "a refused start beside the waiting logic BIST");
  lbist_apb_status(lb_state);
  if (lb_state.busy !== 1'b1 || lb_state.done !== 1'b0) begin
    tb_error($sformatf("waiting logic BIST %s", lbist_state_text(lb_state)));
  end

  // the cancel by APB acts in the cycle after the access
  apb_write(SC_CTRL_ADDR, 32'h1, slverr);
  cancel = apb_done_cycle + 1;
  lb_tracing = 1'b0;
  net_lbist_busy = 1'b0;
  lbist_check_quiet();
  lbist_apb_status(lb_state);
  if (lb_state.busy !== 1'b0 || lb_state.done !== 1'b0 || lb_state.refused !== 1'b1 ||
      lb_state.overrun !== '0) begin
    tb_error($sformatf("cancelled logic BIST %s", lbist_state_text(lb_state)));
  end
  apb_read(12'h014, word, slverr);
  if (word[3] !== 1'b1 || o_irq !== 1'b1)
    tb_error($sformatf("IRQ_STATUS %h, o_irq %b after the cancel", word, o_irq));
  apb_write(12'h014, 32'h8, slverr);
  expected.waiting = '0;
  sched_expect_apb(expected, "after the cancel");
  sched_cancel_by_tap();
  sched_expect_segment(expected, "a second cancel with the logic BIST idle");
  lbist_read_signatures();
  if (lb_state.loads != 0 || lb_signatures !== '0) begin
    tb_error($sformatf(
             "after the cancel: %s, signatures %h", lbist_state_text(lb_state), lb_signatures));
  end

  // a WAIT_DONE on the logic BIST does not pass
  ist_prepare();
  tap_ir(IR_BYPASS);
  wait_command = ist_put_word({CMD_WAIT_DONE, 1'b1, 3'd0, 24'd100});
  void'(ist_put_end());
  ist_run(32'h0050_0000, 32'h0051_0000);
  ist_check_end(4, wait_command, 0);
  ist_finish_checks();

  // the returned cores pass a node test
  sm_cores = '0;
  node_check = 1'b1;
  count_check = 1'b1;
  bus_check = 1'b1;
  net_random_cores(24);
  nodes = '{2, 3};
  net_random_sets(nodes, 1, 8, 0, 10);
  pinbus_set(1'b0);
  net_deselect_all();
  node_apply();
  node_check = 1'b0;

  // a second waiting run, cancelled from the status segment
  for (int n = 2; n < 4; n++) lbist_core_setup(n, 3, 6, 1, 1);
  lbist_use(nonzero_seed(), 3, 2, 10, 8'b0000_1100);
  sm_cores = 8'b0000_1100;
  lbist_start(1'b1);
  void'(sched_lbist_start(8'b0000_1100));
  wait_cycles(20);
  sched_cancel_by_tap();
  if (sc_state.waiting !== SC_LBIST_BIT) begin
    tb_error($sformatf("the cancel scan captured %s", sched_state_text(sc_state)));
  end
  lb_tracing = 1'b0;
  net_lbist_busy = 1'b0;
  lbist_check_quiet();
  lbist_read_status();
  if (lb_state.busy !== 1'b0 || lb_state.done !== 1'b0 || lb_state.refused !== 1'b1) begin
    tb_error($sformatf(
             "logic BIST %s after a cancel from the status segment", lbist_state_text(lb_state)));
  end
  sched_expect_apb(expected, "after the cancel from the status segment");
  sm_cores = '0;

  // the held group ends once its log is drained
  sched_finish(1'b0);
  sched_monitor_weight("cancel");
  sched_compare_cancel(cancel, lbist_update);
  sched_check_polls("cancel");
  sched_expect_apb(sched_idle_state(), "after the drained March");
endtask

// The model with the logic BIST request of the second scan and the cancel
function automatic void sched_compare_cancel(longint cancel, longint lbist_update); /*verilator no_inline_task*/
  longint update;
  longint expected;
  update = sched_derive_update(4'b0001);
  sched_check_update("cancel", update);
  sched_model_sync();
  sched_plan_clear();
  sched_plan_request(0, update + 10);
  void'(sched_plan_job_drop(0, sched_group_weight(0, 0), sm_last[0][0] + 2));
  sched_plan_request(SCHED_LBIST, lbist_update + 10);
  void'(sched_plan_job(SCHED_LBIST, sched_lbist_weight(8'b0000_1100), 100));
  sched_plan_cancel(cancel);
  void'(sched_plan_run(sm_last[0][0] + 100));
  expected = sched_grant_cycle(0, 0);
  if (expected != sm_group_grant(0, 0)) begin
    tb_error($sformatf(
             "controller 0 granted in %0d, the model grants in %0d", sm_group_grant(0, 0), expected
             ));
  end
  if (sched_cancelled() != 1 || sched_grant_cycle(SCHED_LBIST, 0) >= 0) begin
    tb_error("the model does not cancel the logic BIST run");
  end
  if (sm_lb_first >= 0) tb_error($sformatf("cancelled cores shifted in cycle %0d", sm_lb_first));
endfunction

// KEY-ON PROGRAM
// The sequencer writes the budget, starts the three controllers and the
// logic BIST in one scan and waits for all of them, two at a time under the
// budget, then records every status.
task automatic test_sched_keyon(); /*verilator no_inline_task*/
  seg_array_t wvalues;
  seg_array_t rvalues;
  int scan;
  int wait_command;
  int end_command;
  int slots[$];
  logic [31:0] word;
  logic [31:0] fail;
  sched_state_t state;

  sched_prepare();
  mem_init();
  ist_prepare();
  reg_write("IRQ_ENABLE", 32'hB);
  for (int n = 0; n < 3; n++) lbist_core_setup(n, 4, 8, $urandom_range(3, 1), 1);
  lbist_use(nonzero_seed(), 5, 4, 20, 8'b0000_0111);
  sc_core_weight[0] = 2;
  sc_core_weight[1] = 2;
  sc_core_weight[2] = 1;
  sched_collar(0, 0, 5);
  sched_collar(6, 1, 5);
  sched_collar(8, 0, 3);
  sched_collar(11, 0, 2);
  sched_collar(16, 0, 5);
  sched_collar(23, 7, 5);
  mem_fault(6, FAULT_STUCK, 7, 2, 1);
  mem_fault(11, FAULT_STUCK, 1, 3, 0);
  for (int c = 0; c < CONTROLLERS; c++) mem_configure(c);
  sc_budget = 10;
  sc_enable = 1'b1;
  tap_ir(IR_BYPASS);

  // the program
  void'(ist_put_open('{SCHED_CONFIG_SLOT}, 1'b0));
  wvalues = net_shift_back_values();
  wvalues[SCHED_CONFIG_SLOT] = sched_config_value();
  void'(ist_put_access(wvalues, 1'b0));
  slots = '{ctrl_status_slot(0), ctrl_status_slot(1), ctrl_status_slot(2), LBIST_STATUS_SLOT};
  void'(ist_put_open(slots, 1'b0));
  wvalues = zero_values();
  for (int c = 0; c < CONTROLLERS; c++) wvalues[ctrl_status_slot(c)] = 1024'(1) << CTRL_START;
  wvalues[LBIST_STATUS_SLOT] = 1024'(1) << LB_START;
  void'(ist_put_access(wvalues, 1'b0));
  void'(ist_put_wait(500));
  void'(ist_put_word({CMD_WAIT_DONE, 1'b1, 3'b111, 24'd20000}));
  slots.push_back(SCHED_STATUS_SLOT);
  void'(ist_put_open(slots, 1'b0));
  scan = ist_put_access(zero_values(), 1'b1);
  end_command = ist_put_end();

  // predictions
  sched_model_sync();
  for (int c = 0; c < CONTROLLERS; c++) begin
    if (march_run(c) < 0) tb_error($sformatf("March simulator refused controller %0d's run", c));
    for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
      mem_model_clear_log(SLOTS_PER_CONTROLLER * c + j);
      got_records[SLOTS_PER_CONTROLLER*c+j].delete();
    end
    if (sched_controller_start(c) != 0) tb_error($sformatf("the model refuses controller %0d", c));
  end
  void'(sched_lbist_start(8'b0000_0111));
  lbist_predict();
  lb_trace.delete();
  lb_tracing = 1'b1;
  sched_monitor_begin(lb_setup.cores);
  ist_run(32'h0060_0000, 32'h0061_0000);
  lb_tracing = 1'b0;
  sm_on = 1'b0;
  ist_check_end(0, end_command, ist_recorded_words);

  // the statuses as the program recorded them
  ist_scan_values(scan, rvalues);
  for (int c = 0; c < CONTROLLERS; c++) begin
    logic [7:0] expected_fail;
    expected_fail = '0;
    for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
      expected_fail[j] = march_record_count(SLOTS_PER_CONTROLLER * c + j) > 0;
    end
    if (rvalues[ctrl_status_slot(
            c
        )][CTRL_BUSY] !== 1'b0 || rvalues[ctrl_status_slot(
            c
        )][CTRL_DONE] !== 1'b1 || ctrl_fail(
            rvalues[ctrl_status_slot(c)]
        ) !== expected_fail) begin
      tb_error($sformatf(
               "recorded controller %0d status %h, expected done with fail %b",
               c,
               rvalues[ctrl_status_slot(
                   c
               )][14:0],
               expected_fail
               ));
    end
  end
  lb_state = lbist_decode(rvalues[LBIST_STATUS_SLOT]);
  if (lb_state.busy !== 1'b0 || lb_state.done !== 1'b1 || lb_state.loads != lbist_run_loads() ||
      lb_state.overrun !== 8'(lbist_run_overrun())) begin
    tb_error($sformatf("recorded logic BIST status %s", lbist_state_text(lb_state)));
  end
  state = sched_decode_segment(rvalues[SCHED_STATUS_SLOT]);
  if (!sched_state_equal(state, sched_idle_state())) begin
    tb_error($sformatf("recorded scheduler status %s", sched_state_text(state)));
  end

  // interrupts: ist_done is cleared by the end check, bist_done and lbist_done stay
  reg_read("IRQ_STATUS", word);
  if (word[1] !== 1'b1 || word[3] !== 1'b1 || o_irq !== 1'b1) begin
    tb_error($sformatf("IRQ_STATUS %h, o_irq %b after the program", word, o_irq));
  end
  reg_write("IRQ_STATUS", 32'hF);

  // the runs against their models
  lbist_check_trace();
  lbist_check_chains(lb_setup.cores);
  for (int c = 0; c < CONTROLLERS; c++) begin
    sched_drain(c);
    mem_check_run(c, 1'b1);
  end
  sched_check_all("key-on program", 4'b1111, 1'b0);

  // A WAIT_DONE right after a start, with done still set from the run
  // before, times out: busy is 1 through the start check and the run.
  ist_program_reset();
  void'(ist_put_open('{ctrl_status_slot(0)}, 1'b0));
  wvalues = zero_values();
  wvalues[ctrl_status_slot(0)] = 1024'(1) << CTRL_START;
  void'(ist_put_access(wvalues, 1'b0));
  wait_command = ist_put_wait_done(1, 4);
  void'(ist_put_end());
  if (march_run(0) < 0) tb_error("March simulator refused controller 0's run");
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
    mem_model_clear_log(j);
    got_records[j].delete();
  end
  void'(sched_controller_start(0));
  tap_ir(IR_BYPASS);
  ist_run(32'h0062_0000, 32'h0063_0000);
  ist_check_end(4, wait_command, 0);
  sched_drain(0);
  mem_check_run(0, 1'b1);

  // A scan right after a start captures busy 1, done 0 and refused 0.
  ist_program_reset();
  void'(ist_put_open('{ctrl_status_slot(0)}, 1'b0));
  wvalues = zero_values();
  wvalues[ctrl_status_slot(0)] = 1024'(1) << CTRL_START;
  void'(ist_put_access(wvalues, 1'b0));
  scan = ist_put_access(zero_values(), 1'b1);
  end_command = ist_put_end();
  if (march_run(0) < 0) tb_error("March simulator refused controller 0's run");
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
    mem_model_clear_log(j);
    got_records[j].delete();
  end
  void'(sched_controller_start(0));
  tap_ir(IR_BYPASS);
  ist_run(32'h0064_0000, 32'h0065_0000);
  ist_check_end(0, end_command, ist_recorded_words);
  ist_scan_values(scan, rvalues);
  if (rvalues[ctrl_status_slot(
          0
      )][CTRL_BUSY] !== 1'b1 || rvalues[ctrl_status_slot(
          0
      )][CTRL_DONE] !== 1'b0 || rvalues[ctrl_status_slot(
          0
      )][CTRL_REFUSED] !== 1'b0) begin
    tb_error($sformatf(
             "controller 0 status %h captured right after its start, expected busy only",
             rvalues[ctrl_status_slot(
                 0
             )][14:0]
             ));
  end
  sched_drain(0);
  mem_check_run(0, 1'b1);
  reg_write("IRQ_STATUS", 32'hF);
  ist_finish_checks();
endtask

// RESETS
// Controller 0's group and the logic BIST start together, and the run waits
// for the group's release. i_trst_n changes nothing, in the wait or in the
// cycle of the grant. i_rst_n in either ends both and clears the scheduler.
// A TAP scan and an APB read start in the first cycle after each reset.
task automatic sched_resets_setup(); /*verilator no_inline_task*/
  sched_plan_reset();
  mem_init();
  for (int n = 0; n < 2; n++) lbist_core_setup(n, 3, 6, 1, 1);
  sched_collar(8, 0, 6);
  mem_configure(1);
  sc_core_weight[0] = 3;
  sc_core_weight[1] = 3;
  sc_budget = 10;
  sc_enable = 1'b1;
  sched_configure();
  lbist_use(nonzero_seed(), 4, 3, 10, 8'b0000_0011);
endtask

task automatic sched_access_after_reset(sched_state_t expected, string when); /*verilator no_inline_task*/
  int slots[$];
  slots = '{SCHED_CONFIG_SLOT, SCHED_STATUS_SLOT};
  fork
    net_open(slots);
    sched_expect_apb(expected, when);
  join
  sched_read_status();
  if (sc_state.refused !== expected.refused) begin
    tb_error($sformatf("%s: scheduler status %s", when, sched_state_text(sc_state)));
  end
  net_close();
endtask

// i_rst_n low in the given cycle, or as soon as possible for -1
task automatic sched_reset_at(longint cycle); /*verilator no_inline_task*/
  sched_state_t zero;
  if (cycle >= 0) begin
    wait_until_cycle(cycle - 1);
    @(posedge clk);
    sys_reset(3, 1'b1);
  end else begin
    sys_reset(3);
  end
  sm_on = 1'b0;
  lb_tracing = 1'b0;
  sched_reset();
  zero.total   = 0;
  zero.waiting = '0;
  zero.running = '0;
  zero.refused = '0;
  sched_access_after_reset(zero, "first cycle after i_rst_n");
  lbist_apb_status(lb_state);
  if (lb_state.busy || lb_state.done || lb_state.refused)
    tb_error($sformatf("logic BIST %s after i_rst_n", lbist_state_text(lb_state)));
  if (o_core_shift_en !== '0 || o_core_scan_en !== '0) tb_error("core controls high after i_rst_n");
  if (sm_lb_first >= 0)
    tb_error($sformatf("the waiting logic BIST shifted in cycle %0d", sm_lb_first));
endtask

task automatic test_sched_resets(); /*verilator no_inline_task*/
  longint delay;
  longint grant;
  sched_state_t expected;
  logic [31:0] word;
  logic slverr;

  sched_prepare();
  sched_resets_setup();

  // a reference run gives the grant's distance from the group's first access
  sched_start(4'b1010);
  sched_finish();
  sched_check_all("reference", 4'b1010);
  delay = sm_lbist_grant() - sm_first[1][0];
  if (delay != sm_last[1][0] - sm_first[1][0] + 2) begin
    tb_error($sformatf(
             "logic BIST granted %0d cycles after the group's first access, the group spans %0d",
             delay,
             sm_last[1][0] - sm_first[1][0] + 1
             ));
  end

  // i_trst_n while the logic BIST waits
  sched_start(4'b1010);
  wait_cycles(60);
  tap_trst(3);
  expected.total   = 6;
  expected.waiting = SC_LBIST_BIT;
  expected.running = 4'b0010;
  expected.refused = '0;
  sched_access_after_reset(expected, "first cycle after i_trst_n in the wait");
  sched_finish();
  sched_check_all("i_trst_n in the wait", 4'b1010);

  // i_trst_n in the cycle of the grant
  sched_start(4'b1010);
  wait (sm_first[1][0] >= 0);
  grant = sm_first[1][0] + delay;
  wait_until_cycle(grant - 1);
  tap_trst(2);
  expected.total   = 6;
  expected.waiting = '0;
  expected.running = SC_LBIST_BIT;
  sched_access_after_reset(expected, "first cycle after i_trst_n at the grant");
  sched_finish();
  sched_check_all("i_trst_n at the grant", 4'b1010);
  if (sm_lbist_grant() != grant)
    tb_error($sformatf("grant in %0d, expected %0d", sm_lbist_grant(), grant));

  // A cancel that acts in the cycle of the grant has no effect, and one
  // that acts in the cycle before ends the run.
  sched_start(4'b1010);
  wait (sm_first[1][0] >= 0);
  grant = sm_first[1][0] + delay;
  apb_transfer(1'b1, SC_CTRL_ADDR, 32'h1, grant - 1, word, slverr);
  sched_finish();
  sched_check_all("cancel at the grant", 4'b1010);
  if (sm_lbist_grant() != grant)
    tb_error($sformatf("grant in %0d, expected %0d", sm_lbist_grant(), grant));

  sched_start(4'b1010);
  wait (sm_first[1][0] >= 0);
  grant = sm_first[1][0] + delay;
  apb_transfer(1'b1, SC_CTRL_ADDR, 32'h1, grant - 2, word, slverr);
  wait_cycles(40);
  lb_tracing = 1'b0;
  net_lbist_busy = 1'b0;
  lbist_check_quiet();
  lbist_apb_status(lb_state);
  if (lb_state.busy !== 1'b0 || lb_state.done !== 1'b0 || lb_state.refused !== 1'b1) begin
    tb_error(
        $sformatf(
        "logic BIST %s after a cancel in the cycle before its grant", lbist_state_text(lb_state)));
  end
  sc_started[SCHED_LBIST] = 1'b0;
  sched_finish();
  sched_check_all("cancel before the grant", 4'b0010);
  if (sm_lb_first >= 0) tb_error($sformatf("the cancelled run shifted in cycle %0d", sm_lb_first));

  // i_rst_n while the logic BIST waits
  sched_start(4'b1010);
  wait_cycles(60);
  sched_reset_at(-1);

  // i_rst_n in the cycle of the grant
  sched_resets_setup();
  sched_start(4'b1010);
  wait (sm_first[1][0] >= 0);
  sched_reset_at(sm_first[1][0] + delay);
endtask

// TWO CANCELS IN ONE CYCLE
// Controller 0 holds weight 5 of 8 behind its full log. The logic BIST (4)
// waits, and controllers 1 (3) and 2 (4) wait behind it. A cancel from the
// status segment and one from SCHED_CTRL act in the same cycle. They withdraw
// the logic BIST request alone, so controller 1 is granted in the next cycle
// and controller 2 keeps waiting, also through a later cancel. Then two
// cancels in one cycle while a logic BIST run shifts leave the run as it is.

// Fires both cancels so that they act in one cycle, the APB write placed
// from the Exit1-DR edge of the cancel scan. The status segment must be open.
task automatic sched_cancel_both(output longint cancel); /*verilator no_inline_task*/
  longint exit_edge;
  logic [31:0] word;
  logic slverr;
  exit_edge = -1;
  cancel = -1;
  fork
    sched_cancel_by_tap();
    begin
      do @(negedge clk); while (lb_tap_state != TAP_EXIT1_DR);
      exit_edge = bus_cycle - 1;
      cancel = exit_edge + 2 * tck_half + sc_update_delay;
      apb_transfer(1'b1, SC_CTRL_ADDR, 32'h1, cancel - 1, word, slverr);
      if (slverr !== 1'b0) tb_error($sformatf("SCHED_CTRL write: pslverr %b", slverr));
    end
  join
  if (lb_update_edge != exit_edge + 2 * tck_half || apb_done_cycle != cancel - 1) begin
    tb_error($sformatf(
             "the cancels are not in one cycle: Update-DR edge %0d after Exit1-DR %0d, APB access %0d",
             lb_update_edge,
             exit_edge,
             apb_done_cycle
             ));
  end
endtask

// The first rise of o_irq after a cycle, from the logic BIST trace
function automatic longint sched_irq_rise(longint after); /*verilator no_inline_task*/
  foreach (lb_irq_trace[i]) begin
    if (lb_trace_first + i > after && lb_irq_trace[i] === 1'b1) return lb_trace_first + i;
  end
  return -1;
endfunction

// The model with every request of the scenario. Each controller makes one
// request for its group 0, in update[c] + 10, and the logic BIST one in
// update[3] + 10 that a cancel in a cycle from 0 on withdraws.
function automatic void sched_compare_each(string label, longint update[SCHED_REQUESTERS],
                                           logic [3:0] started,
                                           longint cancel); /*verilator no_inline_task*/
  longint expected;
  longint limit;
  sched_model_sync();
  sched_plan_clear();
  limit = cancel < 0 ? sm_lb_last + 200 : cancel + 200;
  for (int c = 0; c < CONTROLLERS; c++) begin
    if (!started[c]) continue;
    sched_plan_request(c, update[c] + 10);
    void'(sched_plan_job_drop(c, sched_group_weight(c, 0), sm_last[c][0] + 2));
    if (sm_last[c][0] + 200 > limit) limit = sm_last[c][0] + 200;
  end
  sched_plan_request(SCHED_LBIST, update[SCHED_LBIST] + 10);
  void'(sched_plan_job(
      SCHED_LBIST, sched_lbist_weight(int'(sm_cores)), cancel < 0 ? int'(lbist_run_end()) - 1 : 100
  ));
  if (cancel >= 0) sched_plan_cancel(cancel);
  void'(sched_plan_run(limit));
  for (int c = 0; c < CONTROLLERS; c++) begin
    if (!started[c]) continue;
    expected = sched_grant_cycle(c, 0);
    if (expected != sm_group_grant(c, 0)) begin
      tb_error($sformatf(
               "%s: controller %0d granted in %0d, the model grants in %0d",
               label,
               c,
               sm_group_grant(
                   c, 0
               ),
               expected
               ));
    end
  end
  if (cancel < 0) begin
    expected = sched_grant_cycle(SCHED_LBIST, 0);
    if (expected != sm_lbist_grant()) begin
      tb_error($sformatf(
               "%s: logic BIST granted in %0d, the model grants in %0d",
               label,
               sm_lbist_grant(),
               expected
               ));
    end
    return;
  end
  if (sched_cancelled() != 1 || sched_grant_cycle(SCHED_LBIST, 0) >= 0) begin
    tb_error($sformatf("%s: the model does not cancel the logic BIST run", label));
  end
  if (sm_lb_first >= 0)
    tb_error($sformatf("%s: cancelled cores shifted in cycle %0d", label, sm_lb_first));
endfunction

task automatic sched_expect_cancelled(string when); /*verilator no_inline_task*/
  lbist_apb_status(lb_state);
  if (lb_state.busy !== 1'b0 || lb_state.done !== 1'b0 || lb_state.refused !== 1'b1 ||
      lb_state.overrun !== '0) begin
    tb_error($sformatf("%s: logic BIST %s", when, lbist_state_text(lb_state)));
  end
endtask

task automatic test_sched_cancel_twice(); /*verilator no_inline_task*/
  longint update[SCHED_REQUESTERS];
  longint cancel;
  longint rise;
  longint run_end;
  sched_state_t expected;
  logic slverr;

  sched_prepare();
  mem_init();
  lbist_irq_enable(1'b1);
  for (int n = 2; n < 4; n++) lbist_core_setup(n, 3, 6, 1, 1);
  sched_collar(0, 0, 5);
  mem_fault(0, FAULT_IO, 0, 1, 1);
  sched_collar(8, 0, 3);
  sched_collar(16, 0, 4);
  for (int c = 0; c < CONTROLLERS; c++) mem_configure(c);
  sc_core_weight[2] = 2;
  sc_core_weight[3] = 2;
  sc_budget = 8;
  sc_enable = 1'b1;
  sched_configure();

  // controller 0 fills its log, and its grant places the Update-DR
  sched_start(4'b0001);
  wait_cycles(300);
  update[0] = sched_derive_update(4'b0001);
  sched_check_update("two cancels", update[0]);

  // the logic BIST waits, and controllers 1 and 2 behind it
  lbist_use(nonzero_seed(), 3, 2, 10, 8'b0000_1100);
  sched_start_join(SC_LBIST_BIT, 1'b0);
  update[SCHED_LBIST] = sc_update_edge + sc_update_delay;
  sched_start_join(4'b0110);
  update[1] = sc_update_edge + sc_update_delay;
  update[2] = update[1];
  wait_cycles(20);
  expected.total   = 5;
  expected.waiting = 4'b1110;
  expected.running = 4'b0001;
  expected.refused = 4'(sched_refused_mask());
  sched_expect_apb(expected, "before the cancels");

  // both cancels in one cycle
  sched_read_status();
  sched_cancel_both(cancel);
  wait_cycles(10);
  lb_tracing = 1'b0;
  net_lbist_busy = 1'b0;
  sc_started[SCHED_LBIST] = 1'b0;
  lbist_check_quiet();
  rise = sched_irq_rise(cancel - 20);
  if (rise != cancel + 1) begin
    tb_error($sformatf("o_irq rose in cycle %0d, two cancels acted in %0d", rise, cancel));
  end
  sched_expect_cancelled("after two cancels in one cycle");
  expected.total   = 8;
  expected.waiting = 4'b0100;
  expected.running = 4'b0011;
  sched_expect_apb(expected, "after two cancels in one cycle");
  if (sm_group_grant(1, 0) != cancel + 1) begin
    tb_error(
        $sformatf(
        "controller 1 granted in cycle %0d, the cancels acted in %0d", sm_group_grant(1, 0), cancel
        ));
  end

  // a cancel with only controllers waiting changes nothing
  apb_write(SC_CTRL_ADDR, 32'h1, slverr);
  wait_cycles(2);
  sched_expect_apb(expected, "after a cancel with controller 2 waiting");
  lbist_irq_clear();

  sched_finish(1'b0);
  sched_monitor_weight("two cancels");
  sched_compare_each("two cancels", update, 4'b0111, cancel);
  sched_check_polls("two cancels");
  sched_expect_apb(sched_idle_state(), "after the drained March");

  // two cancels in one cycle while a run shifts
  lbist_use(nonzero_seed(), 300, 3, 10, 8'b0000_1100);
  sched_start(SC_LBIST_BIT);
  sched_cancel_both(cancel);
  wait (sm_lb_first >= 0);
  run_end   = sm_lb_first - 2 + lbist_run_end();
  if (cancel <= sm_lb_first || cancel >= run_end) begin
    tb_error($sformatf(
             "the cancels acted in cycle %0d, the run shifts from %0d and ends in %0d",
             cancel,
             sm_lb_first,
             run_end
             ));
  end
  sched_finish();
  sched_check_all("two cancels while running", SC_LBIST_BIT);
endtask

// A SECOND START IN THE START CHECK
// Controller 1 holds weight 5 of 8 and the logic BIST waits behind it. A
// sequencer program starts controllers 0 and 2 in one scan and, a few cycles
// later, runs a one-bit scan. That shift moves each captured bit one place
// toward TDO, so controller 0's start bit takes its busy, 1 during the check,
// and the scheduler's cancel bit takes bit 0 of the odd total. The second
// start must be ignored, so controller 0 still requests with controller 2
// and is granted first. The cancel marks the scan's Update-DR on o_irq.
// Then logic BIST starts refused for their seed set the mask bit by weight.
task automatic test_sched_start_twice(); /*verilator no_inline_task*/
  longint update[SCHED_REQUESTERS];
  longint second;
  int slots[$];
  int end_command;
  seg_array_t wvalues;
  sched_state_t expected;
  logic [1023:0] status;
  logic [1023:0] fifo_before;
  logic [1023:0] fifo_after;

  sched_prepare();
  mem_init();
  lbist_irq_enable(1'b1);
  for (int n = 2; n < 4; n++) lbist_core_setup(n, 3, 6, 1, 1);
  sched_collar(0, 0, 2);
  sched_collar(8, 0, 5);
  mem_fault(8, FAULT_IO, 0, 1, 1);
  sched_collar(16, 0, 1);
  for (int c = 0; c < CONTROLLERS; c++) mem_configure(c);
  sc_core_weight[2] = 2;
  sc_core_weight[3] = 2;
  sc_budget = 8;
  sc_enable = 1'b1;
  sched_configure();

  sched_start(4'b0010);
  wait_cycles(300);
  update[1] = sched_derive_update(4'b0010);
  sched_check_update("second start", update[1]);
  lbist_use(nonzero_seed(), 3, 2, 10, 8'b0000_1100);
  sched_start_join(SC_LBIST_BIT, 1'b0);
  update[SCHED_LBIST] = sc_update_edge + sc_update_delay;
  wait_cycles(20);
  expected.total   = 5;
  expected.waiting = SC_LBIST_BIT;
  expected.running = 4'b0010;
  expected.refused = 4'(sched_refused_mask());
  sched_expect_apb(expected, "before the program");

  // the program
  ist_prepare();
  tap_ir(IR_BYPASS);
  slots = '{ctrl_status_slot(0), ctrl_status_slot(2), SCHED_STATUS_SLOT};
  void'(ist_put_open(slots, 1'b0));
  wvalues = zero_values();
  wvalues[ctrl_status_slot(0)] = 1024'(1) << CTRL_START;
  wvalues[ctrl_status_slot(2)] = 1024'(1) << CTRL_START;
  void'(ist_put_scan(wvalues, ist_flags('{ctrl_status_slot(0), SCHED_STATUS_SLOT}), 1'b0));
  void'(ist_put_scan_bits('0, 1, 1'b0));
  end_command = ist_put_end();
  for (int c = 0; c < CONTROLLERS; c += 2) begin
    if (march_run(c) < 0) tb_error($sformatf("March simulator refused controller %0d's run", c));
    for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
      mem_model_clear_log(SLOTS_PER_CONTROLLER * c + j);
      got_records[SLOTS_PER_CONTROLLER*c+j].delete();
    end
    fifo_depth_seen[c] = 0;
    sm_count_records(c);
    if (sched_controller_start(c) != 0) tb_error($sformatf("the model refuses controller %0d", c));
  end
  sc_started |= 4'b0101;
  ist_run(32'h0070_0000, 32'h0071_0000);
  ist_check_end(0, end_command, 0);
  ist_finish_checks();

  // the Update-DRs of the program, from controller 2's grant and o_irq
  wait_cycles(40);
  lb_tracing = 1'b0;
  net_lbist_busy = 1'b0;
  sc_started[SCHED_LBIST] = 1'b0;
  lbist_check_quiet();
  update[2] = sm_group_grant(2, 0) - 12;
  update[0] = update[2];
  second = sched_irq_rise(update[SCHED_LBIST]) - 1;
  $display("start in cycle %0d, second Update-DR in cycle %0d", update[2], second);
  if (second - update[2] < 1 || second - update[2] > 8) begin
    tb_error($sformatf(
             "the second scan's Update-DR came %0d cycles after the start, not in the start check",
             second - update[2]
             ));
  end
  if (sm_group_grant(0, 0) != update[2] + 11) begin
    tb_error($sformatf(
             "controller 0 granted in cycle %0d, the start acted in %0d and the second start in %0d",
             sm_group_grant(
                 0, 0
             ),
             update[2],
             second
             ));
  end
  sched_expect_cancelled("after the one-bit scan");
  lbist_irq_clear();

  sched_finish(1'b0);
  sched_monitor_weight("second start");
  sched_compare_each("second start", update, 4'b0111, second);
  sched_check_polls("second start");
  sched_expect_apb(sched_idle_state(), "after the runs");

  // Starts refused for their seed: the mask bit follows the weight alone.
  sc_budget = 3;
  sched_configure();
  lbist_use(0, 3, 2, 10, 8'b0000_1100);
  lbist_start_refused("seed 0 over the budget");
  void'(sched_lbist_start(8'b0000_1100));
  sched_expect_apb(sched_idle_state(), "after a start with seed 0 over the budget");
  if (sched_refused_mask() != 8) tb_error($sformatf("model mask %b", 4'(sched_refused_mask())));
  sc_budget = 8;
  sched_configure();
  lbist_start_refused("seed 0 within the budget");
  void'(sched_lbist_start(8'b0000_1100));
  sched_expect_apb(sched_idle_state(), "after a start with seed 0 within the budget");
  lbist_irq_clear();

  // With analysis on, a start refused for weight starts no analysis test,
  // during the check or after it.
  sched_collar(16, 0, 9);
  repair_configure(2);
  sched_configure();
  slots = '{ctrl_status_slot(2), fifo_status_slot(2)};
  mem_open(slots);
  mem_seg_read(fifo_status_slot(2), fifo_before);
  fork
    sched_probe_check(sc_update_delay + 4, sc_update_delay + 12, 2);
    mem_seg_rw(ctrl_status_slot(2), 1024'(1) << CTRL_START, status);
  join
  if (sched_controller_start(2) != 1) tb_error("the model accepts controller 2's start");
  if (sc_probe[0][1:0] !== 2'b01 || sc_probe[0][11:10] !== 2'b00 || sc_probe[1][0] !== 1'b0 ||
      sc_probe[1][11:10] !== 2'b01) begin
    tb_error($sformatf(
             "BIST_STATUS[2] %h in the check and %h after it, expected busy, then refused",
             sc_probe[0],
             sc_probe[1]
             ));
  end
  mem_seg_read(fifo_status_slot(2), fifo_after);
  if (fifo_after[FIFO_ANALYSIS_BUSY] !== 1'b0 || fifo_after[56:33] !== fifo_before[56:33]) begin
    tb_error($sformatf(
             "FIFO 2 results %h and analysis_busy %b after the refused start, results %h before",
             fifo_after[56:33],
             fifo_after[FIFO_ANALYSIS_BUSY],
             fifo_before[56:33]
             ));
  end
  slots.delete();
  mem_open(slots);
  sched_expect_apb(sched_idle_state(), "after a refused start with analysis on");
endtask

// RELEASE AFTER AN OVERRUN
// A logic BIST run with a window of 0 ends at its first capture. Its weight
// drops in the cycle in which busy falls, and a controller started later,
// which does not fit beside it, is granted in that cycle.
task automatic test_sched_release(); /*verilator no_inline_task*/
  longint update[SCHED_REQUESTERS];
  longint lbist_edge;
  longint join_edge;
  longint run_end;

  sched_prepare();
  mem_init();
  for (int n = 0; n < 2; n++) lbist_core_setup(n, 3, 6, 1, 1);
  sc_core_weight[0] = 3;
  sc_core_weight[1] = 3;
  sched_collar(0, 0, 4);
  mem_configure(0);
  sc_budget = 8;
  sc_enable = 1'b1;
  sched_configure();
  lbist_use(nonzero_seed(), 2000, 2, 0, 8'b0000_0011);
  sched_start(SC_LBIST_BIT);
  lbist_edge = sc_update_edge;
  if (lbist_run_overrun() == 0) tb_error("the model's run does not overrun");
  sched_start_join(4'b0001);
  join_edge = sc_update_edge;
  sched_finish();
  update[SCHED_LBIST] = sched_derive_update(SC_LBIST_BIT);
  sc_update_edge = lbist_edge;
  sched_check_update("release after an overrun", update[SCHED_LBIST]);
  update[0] = join_edge + sc_update_delay;
  run_end = sm_lb_first - 2 + lbist_run_end();
  if (sm_group_grant(0, 0) != run_end) begin
    tb_error($sformatf(
             "controller 0 granted in cycle %0d, the overrun run ends in %0d",
             sm_group_grant(
                 0, 0
             ),
             run_end
             ));
  end
  sched_monitor_weight("release after an overrun");
  sched_compare_each("release after an overrun", update, 4'b0001, -1);
  sched_expect_apb(sched_idle_state(), "after the runs");
endtask

// A GROUP AFTER A FULL LOG
// Controller 0's group 0 fails on every read, and its log is popped over
// APB more slowly than it fills, so group 1 can find the FIFO full and start
// late. Its grant is then bounded by its first access, and the status polls
// check it against the model.
task automatic test_sched_paused(); /*verilator no_inline_task*/
  longint pause;
  sched_prepare();
  mem_init();
  sched_collar(0, 0, 4);
  mem_fault(0, FAULT_IO, 0, 1, 1);
  sched_collar(1, 1, 4);
  sched_collar(8, 0, 4);
  mem_configure(0);
  mem_configure(1);
  sc_budget = 8;
  sc_enable = 1'b1;
  sched_configure();
  sched_start(4'b0011);
  sched_finish(1'b0);
  sched_check_all("after a full log", 4'b0011);
  if (sm_grant_seen(0, 1))
    tb_error("group 1 of controller 0 follows fewer than FIFO_DEPTH records");
  pause = sm_first[0][1] - sched_grant_cycle(0, 1) - 2;
  $display("controller 0 group 1 paused %0d cycles before its first access", pause);
endtask

// RETENTION PAUSES
// The model plans each group from its controller's microcode, a pause moving
// every later access and the request for the next group by its length. The
// first and last access of every group at the ports must be the model's.
function automatic int sched_group_depth(int c, int g); /*verilator no_inline_task*/
  int depth;
  depth = 0;
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
    int m = SLOTS_PER_CONTROLLER * c + j;
    if (plan_enable[m] && plan_group[m] == g && mem_depth(m) > depth) depth = mem_depth(m);
  end
  return depth;
endfunction

// Cycles from a group's grant to its first access
function automatic longint sched_first_offset(int c, int depth); /*verilator no_inline_task*/
  for (int e = 0; e <= plan_last[c]; e++) begin
    if (((plan_element[c][e] >> 1) & 7) != 0) return sched_element_start(c, depth, e);
  end
  return -1;
endfunction

int sp_jobs[CONTROLLERS][8];

// The first group of the lowest started controller is granted in cycle
// u + 11, which places the Update-DR.
task automatic sched_compare_timed(string label, logic [2:0] started); /*verilator no_inline_task*/
  int first_controller;
  int first_group;
  int errors;
  longint update;
  longint expected_first;
  longint expected_last;

  first_controller = -1;
  first_group = -1;
  for (int c = CONTROLLERS - 1; c >= 0; c--) begin
    if (!started[c]) continue;
    for (int g = 7; g >= 0; g--) begin
      if (!sm_collar_used(c, g)) continue;
      first_controller = c;
      first_group = g;
    end
  end
  if (first_controller < 0 || sm_first[first_controller][first_group] < 0) begin
    tb_error($sformatf("%s: no access of the first group seen", label));
    return;
  end
  update = sm_first[first_controller][first_group] -
      sched_first_offset(first_controller, sched_group_depth(first_controller, first_group)) - 11;
  sched_check_update(label, update);

  sched_model_sync();
  sched_plan_clear();
  for (int c = 0; c < CONTROLLERS; c++) begin
    for (int g = 0; g < 8; g++) sp_jobs[c][g] = -1;
    if (!started[c]) continue;
    sched_plan_request(c, update + 10);
    for (int g = 0; g < 8; g++) begin
      if (!sm_collar_used(c, g)) continue;
      sp_jobs[c][g] = sched_plan_group(c, sched_group_weight(c, g), sched_group_depth(c, g));
      if (sp_jobs[c][g] < 0) tb_error($sformatf("%s: the model refused controller %0d", label, c));
    end
  end
  void'(sched_plan_run(bus_cycle + 10));

  errors = 0;
  for (int c = 0; c < CONTROLLERS; c++) begin
    for (int g = 0; g < 8; g++) begin
      if (sp_jobs[c][g] < 0) continue;
      expected_first = sched_first_access(c, sp_jobs[c][g]);
      expected_last  = sched_last_access(c, sp_jobs[c][g]);
      $display("%s: controller %0d group %0d weight %0d, request %0d, grant %0d, accesses %0d to %0d, seen %0d to %0d",
               label, c, g, sched_group_weight(c, g), sched_request_cycle(c, sp_jobs[c][g]),
               sched_grant_cycle(c, sp_jobs[c][g]), expected_first, expected_last, sm_first[c][g],
               sm_last[c][g]);
      // the March simulator's own timing of the group, from its grant
      if (expected_first - sched_grant_cycle(c, sp_jobs[c][g]) != march_group_first(c, g) ||
          expected_last - sched_grant_cycle(c, sp_jobs[c][g]) != march_group_last(c, g)) begin
        tb_error($sformatf(
                 "%s: controller %0d group %0d, the scheduler model has accesses %0d to %0d after the grant, the March simulator %0d to %0d",
                 label,
                 c,
                 g,
                 expected_first - sched_grant_cycle(
                     c, sp_jobs[c][g]
                 ),
                 expected_last - sched_grant_cycle(
                     c, sp_jobs[c][g]
                 ),
                 march_group_first(
                     c, g
                 ),
                 march_group_last(
                     c, g
                 )
                 ));
      end
      if (sm_first[c][g] != expected_first || sm_last[c][g] != expected_last) begin
        errors++;
        tb_error($sformatf(
                 "%s: controller %0d group %0d accessed in cycles %0d to %0d, the model has %0d to %0d",
                 label,
                 c,
                 g,
                 sm_first[c][g],
                 sm_last[c][g],
                 expected_first,
                 expected_last
                 ));
      end
    end
  end
  if (sched_max_total() > sc_budget) begin
    tb_error($sformatf("%s: the model's total reached %0d, budget %0d", label, sched_max_total(),
                       sc_budget));
  end
  sched_monitor_weight(label);
  sched_check_polls(label);
  sched_expect_apb(sched_idle_state(), {label, ", at the end"});
endtask

// A MID PAUSE KEEPS ITS WEIGHT
// Controller 0's group 0 (6 of 10) pauses between its access elements, once
// alone and once with two pauses in a row. Controller 1's group (6) waits
// through both and is granted at the release after the group's last access,
// and controller 2's light group waits behind it. Controller 1 begins with a
// leading pause, through which it holds its weight.
task automatic test_sched_pause_mid(); /*verilator no_inline_task*/
  longint release_cycle;
  sched_prepare();
  mem_init();
  sched_collar(0, 0, 3);
  sched_collar(1, 0, 3);
  sched_collar(2, 1, 4);
  sched_collar(8, 0, 6);
  sched_collar(16, 0, 2);
  plan_element[0][0] = element_value(1'b0, '{OP_W0});
  plan_element[0][1] = pause_code(5, 1);
  plan_element[0][2] = element_value(1'b0, '{OP_R0, OP_W1});
  plan_element[0][3] = pause_code(0, 0);
  plan_element[0][4] = pause_code(2, 0) | 1;
  plan_element[0][5] = element_value(1'b1, '{OP_R1});
  plan_last[0] = 5;
  plan_element[1][0] = pause_code(1, 2);
  plan_element[1][1] = element_value(1'b0, '{OP_W1});
  plan_element[1][2] = element_value(1'b1, '{OP_R1, OP_W0});
  plan_element[1][3] = element_value(1'b0, '{OP_R0});
  plan_last[1] = 3;
  for (int c = 0; c < CONTROLLERS; c++) mem_configure(c);
  sc_budget = 10;
  sc_enable = 1'b1;
  sched_configure();
  sched_start(4'b0111);
  sched_finish(1'b0);
  sched_compare_timed("mid pause", 3'b111);

  // the scenario as the model plans it
  release_cycle = sched_last_access(0, sp_jobs[0][0]) + 2;
  if (sched_grant_cycle(1, sp_jobs[1][0]) != release_cycle ||
      sched_grant_cycle(2, sp_jobs[2][0]) <= release_cycle) begin
    tb_error($sformatf("mid pause: the model grants controllers 1 and 2 in %0d and %0d, not after the release in %0d",
                       sched_grant_cycle(1, sp_jobs[1][0]), sched_grant_cycle(2, sp_jobs[2][0]),
                       release_cycle));
  end
endtask

// A TRAILING PAUSE HOLDS NO WEIGHT
// Controller 0's groups end with a pause of 160 cycles. Controller 1's
// group (5 of 8) waits for controller 0's group 0 (5) and is granted at its
// release, two cycles after its last access and inside the trailing pause.
// Controller 0's group 1 (3) is requested once the pause has ended, and fits
// beside controller 1's group.
task automatic test_sched_pause_trail(); /*verilator no_inline_task*/
  longint last_access;
  longint length;
  sched_prepare();
  mem_init();
  sched_collar(0, 0, 3);
  sched_collar(1, 0, 2);
  sched_collar(2, 1, 3);
  sched_collar(8, 0, 5);
  plan_element[0][0] = element_value(1'b0, '{OP_W0});
  plan_element[0][1] = element_value(1'b1, '{OP_R0});
  plan_element[0][2] = pause_code(4, 1);
  plan_last[0] = 2;
  for (int c = 0; c < 2; c++) mem_configure(c);
  sc_budget = 8;
  sc_enable = 1'b1;
  sched_configure();
  sched_start(4'b0011);
  sched_finish(1'b0);
  sched_compare_timed("trailing pause", 3'b011);

  // the scenario as the model plans it
  last_access = sched_last_access(0, sp_jobs[0][0]);
  length = sched_pause_cycles(plan_element[0][2]);
  if (length != 160 || sched_grant_cycle(1, sp_jobs[1][0]) != last_access + 2 ||
      sched_request_cycle(0, sp_jobs[0][1]) != last_access + length + 1 ||
      sched_grant_cycle(0, sp_jobs[0][1]) != last_access + length + 2) begin
    tb_error($sformatf(
             "trailing pause: last access %0d, pause %0d, the model grants controller 1 in %0d and requests group 1 in %0d",
             last_access,
             length,
             sched_grant_cycle(
                 1, sp_jobs[1][0]
             ),
             sched_request_cycle(
                 0, sp_jobs[0][1]
             )
             ));
  end
endtask

// DISPATCH
task automatic run_sched_test(input string name, output bit found); /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "sched_build": test_sched_build();
    "sched_enable_off": test_sched_enable_off();
    "sched_binding": test_sched_binding();
    "sched_four": test_sched_four();
    "sched_oversize": test_sched_oversize();
    "sched_cancel": test_sched_cancel();
    "sched_keyon": test_sched_keyon();
    "sched_resets": test_sched_resets();
    "sched_cancel_twice": test_sched_cancel_twice();
    "sched_start_twice": test_sched_start_twice();
    "sched_paused": test_sched_paused();
    "sched_release": test_sched_release();
    "sched_pause_mid": test_sched_pause_mid();
    "sched_pause_trail": test_sched_pause_trail();
    default: found = 1'b0;
  endcase
endtask
