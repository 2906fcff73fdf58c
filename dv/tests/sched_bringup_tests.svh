// Bring-up of the power-budgeted scheduler with two controllers whose groups cannot overlap.

localparam int SCHED_BUDGET_LSB = 128;
localparam int SCHED_ENABLE_BIT = 137;
localparam int SCHED_TOTAL_LSB = 1;
localparam int SCHED_RUNNING_LSB = 14;

// First and last macro access of each group of a controller, from the memory models' logs.
task automatic sched_group_spans(input int c, output longint first[8], output longint last[8]); /*verilator no_inline_task*/
  for (int g = 0; g < 8; g++) begin
    first[g] = -1;
    last[g]  = -1;
  end
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
    int m = SLOTS_PER_CONTROLLER * c + j;
    int g = plan_group[m];
    int size;
    if (!plan_enable[m]) continue;
    mem_model_log_size(m, size);
    for (int i = 0; i < size; i++) begin
      longint cycle;
      bit write;
      logic [13:0] addr;
      logic [63:0] wdata;
      mem_model_access(m, i, cycle, write, addr, wdata);
      if (first[g] < 0 || cycle < first[g]) first[g] = cycle;
      if (cycle > last[g]) last[g] = cycle;
    end
  end
endtask

// Starts controllers 1 and 2 with one Update-DR, so that their first requests meet.
task automatic sched_start_both(); /*verilator no_inline_task*/
  int slots[$];
  seg_array_t wvalues;
  seg_array_t rvalues;
  for (int c = 1; c <= 2; c++) begin
    if (march_run(c) < 0) tb_error($sformatf("March simulator refused controller %0d's run", c));
    for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
      int m = SLOTS_PER_CONTROLLER * c + j;
      mem_model_clear_log(m);
      got_records[m].delete();
    end
    fifo_depth_seen[c] = 0;
    slots.push_back(ctrl_status_slot(c));
    slots.push_back(fifo_status_slot(c));
  end
  slots.push_back(SCHED_STATUS_SLOT);
  mem_open(slots);
  net_chain_locked = 1'b1;
  foreach (wvalues[s]) wvalues[s] = seg_is_config(s) ? net_config[s] : '0;
  wvalues[ctrl_status_slot(1)] = 1 << CTRL_START;
  wvalues[ctrl_status_slot(2)] = 1 << CTRL_START;
  mem_rw_all(wvalues, rvalues);
endtask

// Controllers 1 and 2 each run two groups of weight 18 under a budget of 20, so no two groups
// may be under test in one cycle, and every result must still equal the model's. The groups
// take turns in the order of their requests, each starting four cycles after the last access
// of the one before.
task automatic test_sched_bringup(); /*verilator no_inline_task*/
  logic [1023:0] config_value = '0;
  logic [1023:0] status;
  longint first[3][8];
  longint last[3][8];

  mem_init();
  for (int m = 8; m < 16; m++) begin
    plan_enable[m] = 1'b1;
    plan_group[m]  = m < 12 ? 0 : 1;
  end
  for (int m = 16; m < 24; m++) begin
    plan_enable[m] = 1'b1;
    plan_group[m]  = m < 20 ? 0 : 3;
  end
  mem_configure(1);
  mem_configure(2);

  // Each group of four weighs 1 + 8 + 1 + 8 = 18, and two would need 36.
  for (int m = 0; m < NUM_MEMS; m++) config_value[4*m+:4] = m % 2 ? 4'd8 : 4'd1;
  config_value[SCHED_BUDGET_LSB+:9] = 9'd20;
  config_value[SCHED_ENABLE_BIT] = 1'b1;
  mem_open({SCHED_CONFIG_SLOT});
  mem_seg_write(SCHED_CONFIG_SLOT, config_value);

  sched_start_both();
  mem_drain(1);
  mem_drain(2);
  mem_check_run(1, 1'b1);
  mem_check_run(2, 1'b1);

  // controller 1 group 0, controller 2 group 0, controller 1 group 1, controller 2 group 3
  sched_group_spans(1, first[1], last[1]);
  sched_group_spans(2, first[2], last[2]);
  foreach (first[1][g]) begin
    if (first[1][g] >= 0) $display("controller 1 group %0d: cycles %0d to %0d", g, first[1][g], last[1][g]);
    if (first[2][g] >= 0) $display("controller 2 group %0d: cycles %0d to %0d", g, first[2][g], last[2][g]);
  end
  if (first[2][0] != last[1][0] + 4 || first[1][1] != last[2][0] + 4 ||
      first[2][3] != last[1][1] + 4) begin
    tb_error("the groups did not take turns four cycles apart in the order of their requests");
  end

  mem_seg_read(SCHED_STATUS_SLOT, status);
  if (status[SCHED_TOTAL_LSB+:9] !== 9'd0 || status[SCHED_RUNNING_LSB+:4] !== 4'd0) begin
    tb_error($sformatf("scheduler total %0d running %b after both runs",
                       status[SCHED_TOTAL_LSB+:9], status[SCHED_RUNNING_LSB+:4]));
  end
endtask

// DISPATCH
task automatic run_sched_bringup_test(input string name, output bit found); /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "sched_bringup": test_sched_bringup();
    default: found = 1'b0;
  endcase
endtask
