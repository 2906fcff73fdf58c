// Bring-up of the power-budgeted scheduler with two controllers whose groups cannot overlap.

localparam int SCHED_BUDGET_LSB = 128;
localparam int SCHED_ENABLE_BIT = 137;
localparam int SCHED_TOTAL_LSB = 1;
localparam int SCHED_RUNNING_LSB = 14;

// First and last macro access of each group of a controller, from the memory models' logs.
task automatic sched_group_spans(input int c, output longint first[8], output longint last[8]);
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

// Controllers 0 and 2 each run two groups of weight 12 under a budget of 20, so no two groups
// may be under test in one cycle, and every result must still equal the model's.
task automatic test_sched_bringup();
  logic [1023:0] config_value = '0;
  logic [1023:0] status;
  longint first[3][8];
  longint last[3][8];

  mem_init();
  for (int m = 0; m < 8; m++) begin
    plan_enable[m] = 1'b1;
    plan_group[m]  = m < 4 ? 0 : 1;
  end
  for (int m = 16; m < 24; m++) begin
    plan_enable[m] = 1'b1;
    plan_group[m]  = m < 20 ? 0 : 3;
  end
  mem_configure(0);
  mem_configure(2);

  for (int m = 0; m < NUM_MEMS; m++) config_value[4*m+:4] = 4'd3;
  config_value[SCHED_BUDGET_LSB+:9] = 9'd20;
  config_value[SCHED_ENABLE_BIT] = 1'b1;
  mem_open({SCHED_CONFIG_SLOT});
  mem_seg_write(SCHED_CONFIG_SLOT, config_value);

  mem_start(0);
  mem_start(2);
  mem_open({ctrl_status_slot(0), fifo_status_slot(0), ctrl_status_slot(2), fifo_status_slot(2),
            SCHED_STATUS_SLOT});
  mem_drain(0);
  mem_drain(2);
  mem_check_run(0, 1'b1);
  mem_check_run(2, 1'b1);

  sched_group_spans(0, first[0], last[0]);
  sched_group_spans(2, first[2], last[2]);
  foreach (first[0][g]) begin
    if (first[0][g] >= 0) $display("controller 0 group %0d: cycles %0d to %0d", g, first[0][g], last[0][g]);
    if (first[2][g] >= 0) $display("controller 2 group %0d: cycles %0d to %0d", g, first[2][g], last[2][g]);
  end
  foreach (first[0][a]) begin
    foreach (first[2][b]) begin
      if (first[0][a] < 0 || first[2][b] < 0) continue;
      if (first[0][a] <= last[2][b] && first[2][b] <= last[0][a]) begin
        tb_error($sformatf("controller 0 group %0d (cycles %0d to %0d) overlaps controller 2 group %0d (%0d to %0d)",
                           a, first[0][a], last[0][a], b, first[2][b], last[2][b]));
      end
    end
  end

  mem_seg_read(SCHED_STATUS_SLOT, status);
  if (status[SCHED_TOTAL_LSB+:9] !== 9'd0 || status[SCHED_RUNNING_LSB+:4] !== 4'd0) begin
    tb_error($sformatf("scheduler total %0d running %b after both runs",
                       status[SCHED_TOTAL_LSB+:9], status[SCHED_RUNNING_LSB+:4]));
  end
endtask

// DISPATCH
task automatic run_sched_bringup_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "sched_bringup": test_sched_bringup();
    default: found = 1'b0;
  endcase
endtask
