// Memory side of the whole-block random test: March runs, results path, scheduler and repair.

// DRAWN SCENARIO
localparam int RM_PRINTS = 8;
localparam int RM_ANALYSIS_POLLS = 2000;
localparam int RM_FAULT_PROFILES = 7;

bit rm_active = 1'b0;  // a scenario is drawn and not forgotten
bit rm_ctrl_on[CONTROLLERS];
bit rm_log_only[CONTROLLERS];
int rm_diag_mask = 0;  // diagnosed controllers
int rm_diag_limit = 0;  // entries per diagnosis run, 0 for no limit
rand_diag_t rm_diag = RAND_DIAG_NONE;
bit rm_repair_end = 1'b0;
bit rm_pause_used = 1'b0;
int rm_fault_profile[MEMORIES];
int rm_retention_mem[CONTROLLERS];  // memory with a retention cell, -1 for none
longint rm_retention_limit[CONTROLLERS];
bit rm_timed[CONTROLLERS];  // nothing can hold the run, so its times are exact
logic [NUM_NODES-1:0] rm_lbist_cores = '0;
logic [31:0] rm_buffer_base;
int rm_buffer_size;
bit rm_collar_fail[MEMORIES];  // collar fail bits as the last run left them
int rm_records[CONTROLLERS];  // model records of each controller's run
int rm_fifo_most[CONTROLLERS];  // largest fail-log count the popper saw
longint rm_pop_cycles[CONTROLLERS][$];  // cycles of the popper's and the drain's pops
bit rm_trst = 1'b0;

// MEMORY TABLE
function automatic int rm_rows(int m); /*verilator no_inline_task*/
  return 1 << spec_row_bits(m);
endfunction

function automatic int rm_mux(int m); /*verilator no_inline_task*/
  return 1 << mem_col_bits(m);
endfunction

// MICROCODE
// Every read expects what the elements before it left in the cell, so only
// the injected faults make a read fail.
function automatic int rm_random_pause(); /*verilator no_inline_task*/
  return pause_code($urandom_range(0, 15), $urandom_range(0, 2));
endfunction

function automatic void rm_draw_microcode(int c); /*verilator no_inline_task*/
  int codes[$];
  int accesses;
  int state = -1;  // cell value after the elements so far, -1 before the first write

  if ($urandom_range(0, 99) < 25) begin
    logic [1023:0] reset_value = march_c_minus();
    for (int e = 0; e < 6; e++) codes.push_back(int'(reset_value[16*e+:16]));
  end else begin
    accesses = $urandom_range(1, 5);
    for (int a = 0; a < accesses; a++) begin
      int ops[$];
      int count = $urandom_range(1, a == 0 ? 2 : 4);
      for (int k = 0; k < count; k++) begin
        int value = $urandom_range(0, 1);
        if (state < 0 || $urandom_range(0, 1) == 0) begin
          ops.push_back(value ? OP_W1 : OP_W0);
          state = value;
        end else begin
          ops.push_back(state ? OP_R1 : OP_R0);
        end
      end
      codes.push_back(element_value($urandom_range(0, 1), ops));
    end
  end

  // short pauses anywhere, the first and the last place included
  if ($urandom_range(0, 99) < 35) begin
    int pauses = $urandom_range(1, 2);
    for (int p = 0; p < pauses && codes.size() < 16; p++) begin
      codes.insert($urandom_range(0, codes.size()), rm_random_pause());
    end
    rm_pause_used = 1'b1;
  end

  for (int e = 0; e < 16; e++) plan_element[c][e] = e < codes.size() ? codes[e] : 0;
  plan_last[c] = codes.size() - 1;
  plan_background[c] = $urandom_range(0, 3);
  plan_fast_row[c] = 1'($urandom_range(0, 1));
  plan_xor_mask[c] = $urandom_range(0, 99) < 50 ? 0 : int'($urandom() & 14'h3FFF);
endfunction

function automatic string rm_microcode_text(int c); /*verilator no_inline_task*/
  string names[4] = '{"r0", "w0", "r1", "w1"};
  string text = "";
  for (int e = 0; e <= plan_last[c]; e++) begin
    int value = plan_element[c][e];
    int count = (value >> 1) & 7;
    if (count == 0) begin
      text = {text, $sformatf(" pause(%0d)", march_pause_duration(value))};
      continue;
    end
    text = {text, value[0] ? " down(" : " up("};
    for (int k = 0; k < count; k++) text = {text, k ? "," : "", names[(value >> (2 * k + 4)) & 3]};
    text = {text, ")"};
  end
  return text;
endfunction

// Cycles of one pass of controller c's microcode over depth words, no hold
function automatic longint rm_pass_cycles(int c, int depth); /*verilator no_inline_task*/
  longint cycles = 4;
  for (int e = 0; e <= plan_last[c]; e++) begin
    int count = (plan_element[c][e] >> 1) & 7;
    if (count == 0) cycles += march_pause_duration(plan_element[c][e]);
    else cycles += longint'(count) * depth;
  end
  return cycles;
endfunction

function automatic int rm_reads_per_pass(int c); /*verilator no_inline_task*/
  int reads = 0;
  for (int e = 0; e <= plan_last[c]; e++) begin
    int count = (plan_element[c][e] >> 1) & 7;
    for (int k = 0; k < count; k++) if (((plan_element[c][e] >> (2 * k + 4)) & 1) == 0) reads++;
  end
  return reads;
endfunction

// COLLARS AND GROUPS
function automatic void rm_draw_collars(int c); /*verilator no_inline_task*/
  int groups[3];
  int used = $urandom_range(1, 3);
  bit any = 1'b0;
  foreach (groups[i]) groups[i] = $urandom_range(0, 7);
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
    int m = SLOTS_PER_CONTROLLER * c + j;
    plan_enable[m] = rm_ctrl_on[c] && $urandom_range(0, 99) < 45;
    plan_group[m] = groups[$urandom_range(0, used - 1)];
    plan_latency2[m] = spec_read_latency(m) == 2 && $urandom_range(0, 1) == 1;
    any |= plan_enable[m];
  end
  if (rm_ctrl_on[c] && !any) plan_enable[SLOTS_PER_CONTROLLER * c + $urandom_range(0, 7)] = 1'b1;
endfunction

// Words of the groups of controller c, each group as deep as its deepest memory
function automatic longint rm_run_cycles(int c, int records); /*verilator no_inline_task*/
  longint cycles = 0;
  for (int g = 0; g < 8; g++) begin
    int depth = 0;
    for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
      int m = SLOTS_PER_CONTROLLER * c + j;
      if (plan_enable[m] && plan_group[m] == g && mem_depth(m) > depth) depth = mem_depth(m);
    end
    if (depth != 0) cycles += rm_pass_cycles(c, depth) + 40;
  end
  if (rm_diag_mask[c]) records *= rm_diag == RAND_DIAG_PINS ? 24 : 60;
  else if (rm_log_only[c]) records *= 40;
  else records *= 2;
  return cycles + records;
endfunction

// FAULTS
// Fault profiles of a memory: clean, one cell, a few cells, a coupling, a
// stuck I/O (a failing read at every address), five cells on distinct rows
// and I/Os (beyond the two spare rows and two spare I/Os), and many cells.
function automatic int rm_draw_profile(); /*verilator no_inline_task*/
  int roll = $urandom_range(0, 99);
  if (roll < 45) return 0;
  if (roll < 60) return 1;
  if (roll < 70) return 2;
  if (roll < 77) return 3;
  if (roll < 85) return 4;
  if (roll < 93) return 5;
  return 6;
endfunction

// Failing reads a profile can give at most, for the run-time estimate
function automatic int rm_profile_reads(int m, int profile, int reads); /*verilator no_inline_task*/
  case (profile)
    0: return 0;
    1: return reads;
    2: return 4 * reads;
    3: return 2 * reads;
    4: return reads * mem_depth(m);
    5: return 5 * reads;
    default: return 10 * reads;
  endcase
endfunction

task automatic rm_cell_fault(input int m, input int kind, input int row, input int io,
                             input int column); /*verilator no_inline_task*/
  mem_fault(m, kind, row, io * rm_mux(m) + column, $urandom_range(0, 1));
endtask

task automatic rm_inject(input int m, input int profile); /*verilator no_inline_task*/
  int rows = rm_rows(m);
  int width = mem_width(m);
  int mux = rm_mux(m);
  int kinds[3] = '{FAULT_STUCK, FAULT_NO_RISE, FAULT_NO_FALL};
  case (profile)
    1: rm_cell_fault(m, FAULT_STUCK, $urandom_range(0, rows - 1), $urandom_range(0, width - 1),
                     $urandom_range(0, mux - 1));
    2: begin
      int cells = $urandom_range(2, 4);
      for (int i = 0; i < cells; i++) begin
        rm_cell_fault(m, kinds[$urandom_range(0, 2)], $urandom_range(0, rows - 1),
                      $urandom_range(0, width - 1), $urandom_range(0, mux - 1));
      end
    end
    3: begin
      int physical = width * mux;
      int victim = $urandom_range(0, physical - 1);
      int aggressor = (victim + $urandom_range(1, physical - 1)) % physical;
      mem_fault(m, $urandom_range(0, 1) ? FAULT_COUPLE_RISE : FAULT_COUPLE_FALL,
                $urandom_range(0, rows - 1), victim, $urandom_range(0, 2),
                $urandom_range(0, rows - 1), aggressor);
    end
    4: mem_fault(m, FAULT_IO, 0, $urandom_range(0, width - 1), $urandom_range(0, 1));
    5: begin
      int first_row = $urandom_range(0, rows - 1);
      int first_io = $urandom_range(0, width - 1);
      for (int i = 0; i < 5; i++) begin
        mem_fault(m, FAULT_STUCK, (first_row + i * (rows / 5)) % rows,
                  ((first_io + i) % width) * mux + $urandom_range(0, mux - 1), $urandom_range(0, 1));
      end
    end
    6: begin
      int cells = $urandom_range(6, 10);
      for (int i = 0; i < cells; i++) begin
        rm_cell_fault(m, kinds[$urandom_range(0, 2)], $urandom_range(0, rows - 1),
                      $urandom_range(0, width - 1), $urandom_range(0, mux - 1));
      end
    end
    default: ;
  endcase
endtask

// Cycles of the longest run, from the worst failing-read counts of the profiles
function automatic longint rm_estimate(); /*verilator no_inline_task*/
  longint longest = 0;
  for (int c = 0; c < CONTROLLERS; c++) begin
    int reads = 0;
    longint cycles;
    if (!rm_ctrl_on[c]) continue;
    for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
      int m = SLOTS_PER_CONTROLLER * c + j;
      if (plan_enable[m])
        reads += rm_profile_reads(m, rm_fault_profile[m], rm_reads_per_pass(c));
    end
    cycles = rm_run_cycles(c, reads);
    if (cycles > longest) longest = cycles;
  end
  return longest;
endfunction

// DRAW
function automatic void rand_mem_draw(inout rand_ctx_t ctx); /*verilator no_inline_task*/
  int running[$];
  longint longest = 0;
  int repair_end;

  rm_active = 1'b1;
  rm_trst = 1'b0;
  rm_pause_used = 1'b0;
  rm_lbist_cores = ctx.lbist_cores;

  // controllers, their result path and their microcode
  for (int c = 0; c < CONTROLLERS; c++) begin
    rm_ctrl_on[c] = $urandom_range(0, 99) < 85;
    if (rm_ctrl_on[c]) running.push_back(c);
  end
  if (running.size() == 0) begin
    int c = $urandom_range(0, CONTROLLERS - 1);
    rm_ctrl_on[c] = 1'b1;
    running.push_back(c);
  end
  for (int c = 0; c < CONTROLLERS; c++) begin
    rm_log_only[c] = log_only_fixed() || $urandom_range(0, 99) < 40;
    rm_retention_mem[c] = -1;
    rm_retention_limit[c] = 0;
    rm_draw_collars(c);
    rm_draw_microcode(c);
  end

  // diagnosis, the pins only where pin pair 0 returns no pattern set
  rm_diag_mask = 0;
  rm_diag_limit = 0;
  rm_diag = RAND_DIAG_NONE;
  if (FBM_EN && $urandom_range(0, 99) < 60) begin
    if (!ctx.pair0_busy && (!IST_EN || $urandom_range(0, 99) < 75)) rm_diag = RAND_DIAG_PINS;
    else if (IST_EN) rm_diag = RAND_DIAG_MEMORY;
    if (rm_diag != RAND_DIAG_NONE) begin
      foreach (running[i]) if ($urandom_range(0, 1) == 1) rm_diag_mask[running[i]] = 1'b1;
      if (rm_diag_mask == 0) rm_diag_mask[running[$urandom_range(0, running.size() - 1)]] = 1'b1;
      rm_diag_limit = $urandom_range(0, 99) < 25 ? $urandom_range(1, 60) : 0;
    end
  end

  // Retention cells: either alone on a controller whose run cannot hold
  // (analysis, no diagnosis, no other failing memory), or beside anything,
  // where the March simulator takes the access times that the memory model
  // saw.
  for (int m = 0; m < MEMORIES; m++) rm_fault_profile[m] = rm_draw_profile();
  foreach (running[i]) begin
    int c = running[i];
    int members[$];
    bit alone = !rm_log_only[c] && !rm_diag_mask[c] && $urandom_range(0, 1) == 1;
    if ($urandom_range(0, 99) >= 40) continue;
    for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
      int m = SLOTS_PER_CONTROLLER * c + j;
      if (plan_enable[m]) members.push_back(m);
    end
    if (members.size() == 0) continue;
    rm_retention_mem[c] = members[$urandom_range(0, members.size() - 1)];
    if (alone) for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) rm_fault_profile[SLOTS_PER_CONTROLLER*c+j] = 0;
  end

  // scheduler: every group and the logic BIST run fit the budget on their own
  sched_plan_reset();
  if (SCHED_EN) begin
    int heaviest = 0;
    sc_enable = $urandom_range(0, 99) < 60;
    for (int m = 0; m < MEMORIES; m++) sc_collar_weight[m] = $urandom_range(0, 15);
    for (int n = 0; n < NUM_NODES; n++) sc_core_weight[n] = $urandom_range(0, 15);
    for (int c = 0; c < CONTROLLERS; c++) begin
      for (int g = 0; g < 8; g++) begin
        int weight = 0;
        for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
          int m = SLOTS_PER_CONTROLLER * c + j;
          if (plan_enable[m] && plan_group[m] == g) weight += sc_collar_weight[m];
        end
        if (weight > heaviest) heaviest = weight;
      end
    end
    if (sched_plan_core_weight(ctx.lbist_cores) > heaviest)
      heaviest = sched_plan_core_weight(ctx.lbist_cores);
    sc_budget = heaviest + ($urandom_range(0, 1) ? 0 : $urandom_range(0, 60));
    if (sc_budget > 511) sc_budget = 511;
  end

  // time, from the worst failing-read counts of the profiles; a stuck I/O or
  // many cells become one cell where the estimate passes the budget
  longest = rm_estimate();
  if (ctx.cycle_budget > 0 && 2 * longest + 4000 > ctx.cycle_budget) begin
    for (int m = 0; m < MEMORIES; m++) if (rm_fault_profile[m] inside {4, 6}) rm_fault_profile[m] = 1;
    longest = rm_estimate();
  end
  rm_buffer_base = (ctx.axi_free_base + 32'h0F) & ~32'h0F;
  rm_buffer_size = int'((ctx.axi_free_limit - rm_buffer_base) / FBM_ENTRY_BYTES);
  if (rm_buffer_size > 65535) rm_buffer_size = 65535;

  rm_repair_end = !log_only_fixed() && $urandom_range(0, 99) < 20;
  if (ctx.scenario == 0 && $value$plusargs("RAND_REPAIR_END=%d", repair_end)) begin
    if (repair_end != 0 && log_only_fixed())
      tb_error("a repair end was asked for, but this build has no analysis");
    rm_repair_end = repair_end != 0 && !log_only_fixed();
  end
  ctx.diag = rm_diag;
  ctx.repair_end = rm_repair_end;
  ctx.mem_cycles = int'(2 * longest + 4000);
  $display("memory side: controllers %b%b%b, log only %b%b%b, diagnosis %s of %b limit %0d, scheduler %0d budget %0d, repair end %0d, about %0d cycles",
           rm_ctrl_on[2], rm_ctrl_on[1], rm_ctrl_on[0], rm_log_only[2], rm_log_only[1],
           rm_log_only[0], rm_diag.name(), 3'(rm_diag_mask), rm_diag_limit, sc_enable, sc_budget,
           rm_repair_end, ctx.mem_cycles);
endfunction

// PREPARE
// Memory models and faults, the March simulator's prediction, the analysis
// model's records and the diagnosis writer.
task automatic rm_wait_ready(); /*verilator no_inline_task*/
  int waited = 0;
  while (o_mem_ready !== '1 && waited < 5000) begin
    @(negedge clk);
    waited++;
  end
  if (o_mem_ready !== '1) tb_error($sformatf("memories not ready before the scenario: %b", o_mem_ready));
endtask

task automatic rm_retention(input int c); /*verilator no_inline_task*/
  int m = rm_retention_mem[c];
  longint gap;
  int row;
  int column;
  if (m < 0) return;
  // A trial run gives the gaps, and the cells are emptied again after it, as
  // the memory models are, because faults such as a cell that cannot rise
  // act on the contents that a run starts from.
  if (march_run(c) < 0) tb_error($sformatf("March simulator refused controller %0d's run", c));
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
    int k = SLOTS_PER_CONTROLLER * c + j;
    void'(march_set_memory(k, spec_row_bits(k), mem_col_bits(k), mem_width(k)));
  end
  row = $urandom_range(0, rm_rows(m) - 1);
  column = $urandom_range(0, mem_width(m) * rm_mux(m) - 1);
  gap = march_longest_gap(m, (row << mem_col_bits(m)) | (column % rm_mux(m)));
  if (gap < 8) begin
    rm_retention_mem[c] = -1;
    return;
  end
  // mostly below the cell's longest gap, so that it loses a value it holds
  if ($urandom_range(0, 99) < 80) rm_retention_limit[c] = longint'($urandom_range(int'(gap / 2), int'(gap - 1)));
  else rm_retention_limit[c] = longint'($urandom_range(int'(gap), int'(gap + gap / 4)));
  mem_retention(m, row, column, $urandom_range(0, 1), rm_retention_limit[c]);
  $display("memory %0d: retention cell at row %0d column %0d holds %0d cycles, its longest gap %0d",
           m, row, column, rm_retention_limit[c], gap);
endtask

task automatic rand_mem_prepare(); /*verilator no_inline_task*/
  logic [31:0] word;
  rm_wait_ready();

  // models of the memories, from the fuse content the last load gave
  march_reset();
  march_record_rule(1);
  fuse_model_table(int'(REPAIR_DEFAULT_TABLE));
  repair_model_reset();
  repair_expect_load();
  repair_sync();
  for (int m = 0; m < MEMORIES; m++) begin
    if (march_set_memory(m, spec_row_bits(m), mem_col_bits(m), mem_width(m)) != 0)
      tb_error($sformatf("March simulator refused memory %0d", m));
    mem_model_clear(m);
    mem_model_latency(m, plan_latency2[m] ? 2 : 1);
    march_set_latency2(m, int'(plan_latency2[m]));
    got_records[m].delete();
    rm_collar_fail[m] = 1'b0;
    march_set_collar(m, int'(plan_enable[m]), plan_group[m]);
  end
  repair_sync();
  for (int c = 0; c < CONTROLLERS; c++) begin
    for (int e = 0; e < 16; e++) march_set_element(c, e, plan_element[c][e]);
    march_set_control(c, plan_last[c], plan_background[c], int'(plan_fast_row[c]),
                      plan_xor_mask[c]);
    bira_model_reset(c);
  end
  for (int m = 0; m < MEMORIES; m++) begin
    rm_inject(m, rm_fault_profile[m]);
    if (plan_enable[m] && rm_fault_profile[m] != 0)
      $display("memory %0d: fault profile %0d%s", m, rm_fault_profile[m], plan_latency2[m] ? ", read latency 2" : "");
  end
  for (int c = 0; c < CONTROLLERS; c++) if (rm_ctrl_on[c]) rm_retention(c);

  // prediction
  for (int c = 0; c < CONTROLLERS; c++) begin
    int failing = 0;
    rm_records[c] = 0;
    rm_timed[c] = 1'b0;
    if (!rm_ctrl_on[c]) continue;
    for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
      int m = SLOTS_PER_CONTROLLER * c + j;
      bira_tested[c][j] = 1'b0;
      if (!plan_enable[m] || rm_log_only[c]) continue;
      bira_model_start(c, j, longint'(repair_value[m]));
      bira_tested[c][j] = 1'b1;
      bira_shadow[c][j] = repair_value[m];
    end
    if (march_run(c) < 0) tb_error($sformatf("March simulator refused controller %0d's run", c));
    for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
      int m = SLOTS_PER_CONTROLLER * c + j;
      rm_records[c] += march_record_count(m);
      if (march_record_count(m) > 0) failing++;
      if (!rm_log_only[c]) begin
        for (int i = 0; i < march_record_count(m); i++) bira_model_record(c, march_record(m, i));
      end
      if (rm_retention_mem[c] == m && march_retention_found(m) > 0)
        $display("memory %0d: %0d reads see the retention cell lose its value", m,
                 march_retention_found(m));
    end
    // Holds come from a full FIFO, from failing reads of several memories and
    // from diagnosis. Without them a record is taken in the cycle after its
    // compare, so the access times are the stated ones, with the cycle that a
    // failing read of a latency-2 collar leaves out when a read follows it.
    rm_timed[c] = failing == 0 || (failing == 1 && !rm_log_only[c] && !rm_diag_mask[c]);
    $display("controller %0d: %0d records expected, %0d memories failing, %s, times %s", c,
             rm_records[c], failing, rm_log_only[c] ? "log only" : "analysis",
             rm_timed[c] ? "checked" : "free");
    $display("controller %0d: microcode %s, background %0d, fast row %0d, XOR mask %h", c,
             rm_microcode_text(c), plan_background[c], plan_fast_row[c], plan_xor_mask[c]);
  end
  sched_model_sync();

  // the fail log's leftovers and the interrupt of the last runs
  reg_write("IRQ_STATUS", reg_put("IRQ_STATUS.bist_done", 1) | reg_put("IRQ_STATUS.fuse_done", 1));
  for (int c = 0; c < CONTROLLERS; c++) rm_faillog_drain(c, 1'b0);
  foreach (rm_fifo_most[c]) begin
    rm_fifo_most[c] = 0;
    rm_pop_cycles[c].delete();
  end

  // diagnosis: the writer's buffer, or the pins' configuration written here so
  // that the recording starts after its scan
  fbm_clear_got();
  fbm_errors = 0;
  if (rm_diag == RAND_DIAG_MEMORY) begin
    fbm_writer(rm_buffer_base, rm_buffer_size, 1'b1);
  end else if (rm_diag == RAND_DIAG_PINS) begin
    int none[$];
    int slots[$];
    slots.push_back(FBM_CONFIG_SLOT);
    fbm_pin_quiet = 1'b1;
    mem_open(slots);
    mem_seg_write(FBM_CONFIG_SLOT, fbm_config_value(rm_diag_mask, 1'b0, rm_diag_limit));
    mem_open(none);
    wait_cycles(4);
    fbm_pin_words.delete();
    fbm_pin_quiet = 1'b0;
    fbm_pin_capture = 1'b1;
  end
  for (int m = 0; m < MEMORIES; m++) mem_model_clear_log(m);
endtask

// CONFIGURATION
function automatic void rm_put(inout seg_array_t w, inout int slots[$], input int slot,
                               input logic [1023:0] value); /*verilator no_inline_task*/
  if (!seg_built(slot)) return;
  w[slot] = value & seg_mask(slot);
  slots.push_back(slot);
endfunction

function automatic void rand_mem_config(inout seg_array_t w, inout int slots[$]); /*verilator no_inline_task*/
  for (int c = 0; c < CONTROLLERS; c++) begin
    if (!rm_ctrl_on[c]) continue;
    rm_put(w, slots, ctrl_config_slot(c), ctrl_config_value(c));
    rm_put(w, slots, fifo_config_slot(c), 1024'(rm_log_only[c]));
    for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
      int m = SLOTS_PER_CONTROLLER * c + j;
      rm_put(w, slots, collar_config_slot(m), collar_config_value(m));
    end
  end
  if (rm_diag != RAND_DIAG_PINS) rm_put(w, slots, FBM_CONFIG_SLOT,
                                        fbm_config_value(rm_diag_mask, 1'b1, rm_diag_limit));
  rm_put(w, slots, SCHED_CONFIG_SLOT, sched_config_value());
endfunction

// The setup model takes the values the master wrote, so that later TAP scans
// check against them whichever master wrote them.
function automatic void rm_sync_net_model(); /*verilator no_inline_task*/
  seg_array_t w;
  int slots[$];
  rand_mem_config(w, slots);
  foreach (slots[i]) net_model_set(slots[i], w[slots[i]]);
endfunction

// START
bit rm_pop_on = 1'b0;  // the fail-log popper runs
bit rm_popping = 1'b0;
longint rm_pop_stop = -1;

function automatic void rand_mem_start(inout seg_array_t w, inout int slots[$]); /*verilator no_inline_task*/
  for (int c = 0; c < CONTROLLERS; c++) begin
    if (!rm_ctrl_on[c]) continue;
    w[ctrl_status_slot(c)] = 1024'(1) << CTRL_START;
    slots.push_back(ctrl_status_slot(c));
  end
  sched_monitor_begin(rm_lbist_cores);
  foreach (rm_hold_cycles[c]) begin
    rm_hold_cycles[c].delete();
    rm_record_cycles[c].delete();
    rm_stored_cycles[c].delete();
    rm_fifo_pops[c].delete();
  end
  rm_pop_on = 1'b1;
  rm_tck_first = -1;
endfunction

function automatic int rand_mem_done_mask(); /*verilator no_inline_task*/
  int mask = 0;
  for (int c = 0; c < CONTROLLERS; c++) mask[c] = rm_ctrl_on[c];
  return mask;
endfunction

function automatic void rand_mem_status_slots(inout int slots[$]); /*verilator no_inline_task*/
  for (int c = 0; c < CONTROLLERS; c++) begin
    if (!rm_ctrl_on[c]) continue;
    slots.push_back(ctrl_status_slot(c));
    slots.push_back(fifo_status_slot(c));
    for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
      if (plan_enable[SLOTS_PER_CONTROLLER*c+j])
        slots.push_back(collar_status_slot(SLOTS_PER_CONTROLLER * c + j));
    end
  end
  if (seg_built(FBM_STATUS_SLOT)) slots.push_back(FBM_STATUS_SLOT);
  if (seg_built(SCHED_STATUS_SLOT)) slots.push_back(SCHED_STATUS_SLOT);
endfunction

// FAIL LOG OVER APB
// Takes the head record of FIFO c and pops it. Returns 0 when the FIFO is empty.
task automatic rm_faillog_pop(input int c, input bit keep, output bit taken); /*verilator no_inline_task*/
  logic [31:0] head;
  logic [26:0] record;
  rand_apb_take();
  reg_read("FAILLOG_HEAD", head, c);
  taken = reg_get(head, "FAILLOG_HEAD.valid") == 1;
  if (taken) reg_write("FAILLOG_POP", reg_put("FAILLOG_POP.pop", 1), c);
  if (taken && rm_pop_cycles[c].size() < 4096) rm_pop_cycles[c].push_back(apb_done_cycle);
  rand_apb_give();
  if (!taken || !keep) return;
  record = 27'(reg_get(head, "FAILLOG_HEAD.record"));
  if (int'(reg_get(head, "FAILLOG_HEAD.count")) > rm_fifo_most[c])
    rm_fifo_most[c] = int'(reg_get(head, "FAILLOG_HEAD.count"));
  if (int'(reg_get(head, "FAILLOG_HEAD.count")) < 1) begin
    tb_error($sformatf("FAILLOG_HEAD[%0d] %h: a record with count 0", c, head));
  end
  got_records[SLOTS_PER_CONTROLLER*c+int'(record[26:24])].push_back(int'(record));
endtask

task automatic rm_faillog_drain(input int c, input bit keep); /*verilator no_inline_task*/
  bit taken;
  int pops = 0;
  do begin
    rm_faillog_pop(c, keep, taken);
    pops++;
  end while (taken && pops < 4096);
endtask

// Pops the fail logs of the log-only controllers while the runs go on, with
// random pauses, so that a full FIFO holds the March for a while.
initial begin : rand_mem_popper
  forever begin
    wait (rm_pop_on);
    rm_popping = 1'b1;
    while (rm_pop_on) begin
      bit taken = 1'b0;
      for (int c = 0; c < CONTROLLERS && rm_pop_on; c++) begin
        if (rm_ctrl_on[c] && rm_log_only[c] && rm_records[c] > 0) rm_faillog_pop(c, 1'b1, taken);
      end
      repeat ($urandom_range(taken ? 0 : 20, taken ? 30 : 80)) @(negedge clk);
    end
    rm_popping = 1'b0;
  end
end

// HOLD TRACE
// The hold checker's view of each controller's hold, the records it moves into
// its FIFO and a FIFO holding a record, kept to explain a timing mismatch.
// Cycles are bus cycles, and a memory model logs an access in cycle t as t + 1.
longint rm_hold_cycles[CONTROLLERS][$];
longint rm_record_cycles[CONTROLLERS][$];
longint rm_stored_cycles[CONTROLLERS][$];
longint rm_fifo_pops[CONTROLLERS][$];  // cycles in which a FIFO gives up its head

`ifndef GATE_NETLIST
always @(posedge clk) begin : rm_hold_trace
  if (rm_pop_on && i_rst_n === 1'b1) begin
    for (int c = 0; c < CONTROLLERS; c++) begin
      if (u_dut.u_hold_check.mem_hold[c] === 1'b1 && rm_hold_cycles[c].size() < 4096)
        rm_hold_cycles[c].push_back(bus_cycle);
      if (u_dut.u_hold_check.record_valid[c] === 1'b1 && rm_record_cycles[c].size() < 4096)
        rm_record_cycles[c].push_back(bus_cycle);
      if (u_dut.u_hold_check.log_head_valid[c] === 1'b1 && rm_stored_cycles[c].size() < 4096)
        rm_stored_cycles[c].push_back(bus_cycle);
    end
    if (u_dut.u_hold_check.g_ctrl_check[0].pop === 1'b1) rm_fifo_pops[0].push_back(bus_cycle);
    if (u_dut.u_hold_check.g_ctrl_check[1].pop === 1'b1) rm_fifo_pops[1].push_back(bus_cycle);
    if (u_dut.u_hold_check.g_ctrl_check[2].pop === 1'b1) rm_fifo_pops[2].push_back(bus_cycle);
    for (int c = 0; c < CONTROLLERS; c++) begin
    end
  end
end
`endif

function automatic void rm_show_trace(int c, longint from, longint to); /*verilator no_inline_task*/
  string text = "";
  for (int i = 0; i < rm_hold_cycles[c].size(); i++)
    if (rm_hold_cycles[c][i] >= from && rm_hold_cycles[c][i] <= to) text = {text, $sformatf(" %0d", rm_hold_cycles[c][i])};
  $display("controller %0d: hold in cycles%s", c, text);
  text = "";
  for (int i = 0; i < rm_record_cycles[c].size(); i++)
    if (rm_record_cycles[c][i] >= from && rm_record_cycles[c][i] <= to) text = {text, $sformatf(" %0d", rm_record_cycles[c][i])};
  $display("controller %0d: records moved in cycles%s", c, text);
  text = "";
  for (int i = 0; i < rm_stored_cycles[c].size(); i++)
    if (rm_stored_cycles[c][i] >= from && rm_stored_cycles[c][i] <= to) text = {text, $sformatf(" %0d", rm_stored_cycles[c][i])};
  $display("controller %0d: FIFO holds a record in cycles%s", c, text);
endfunction

// The last records moved into fail log c and the last pops, for a lost record
function automatic void rm_show_pops(int c); /*verilator no_inline_task*/
  string moved = "";
  string popped = "";
  for (int i = 0; i < rm_record_cycles[c].size(); i++)
    moved = {moved, $sformatf(" %0d", rm_record_cycles[c][i])};
  for (int i = 0; i < rm_pop_cycles[c].size(); i++)
    popped = {popped, $sformatf(" %0d", rm_pop_cycles[c][i])};
  $display("fail log %0d: %0d records moved, last in cycles%s", c, rm_record_cycles[c].size(), moved);
  rm_show_trace(c, 0, bus_cycle);
  $display("fail log %0d: %0d pops, last in cycles%s; popper stopped in cycle %0d", c,
           rm_pop_cycles[c].size(), popped, rm_pop_stop);
  $display("fail log %0d: first TCK rise after the start in cycle %0d, sequencer done in cycle %0d", c,
           rm_tck_first, ist_done_cycle);
  // pops of the FIFO that no APB pop of the popper explains
  foreach (rm_fifo_pops[c][i]) begin
    bit mine = 1'b0;
    foreach (rm_pop_cycles[c][k]) if (rm_fifo_pops[c][i] >= rm_pop_cycles[c][k] - 2 && rm_fifo_pops[c][i] <= rm_pop_cycles[c][k] + 3) mine = 1'b1;
    if (!mine) $display("fail log %0d: the FIFO gave up a record in cycle %0d without a pop of the popper", c, rm_fifo_pops[c][i]);
  end
endfunction

// APB SHARING
// While the popper runs, every APB transfer must hold the lock, or it may
// meet a pop on the bus.
int rm_apb_unlocked = 0;
longint rm_tck_first = -1;  // first rising TCK edge while the popper runs
logic rm_tck_before = 1'b0;

always @(posedge clk) begin : rm_tck_watch
  if (rm_pop_on && i_tck === 1'b1 && rm_tck_before === 1'b0 && rm_tck_first < 0) rm_tck_first = bus_cycle;
  rm_tck_before = i_tck;
end

always @(posedge clk) begin : rm_apb_watch
  if (rm_pop_on && i_rst_n === 1'b1 && i_apb_psel === 1'b1 && i_apb_penable === 1'b1 &&
      o_apb_pready === 1'b1 && !rand_apb_busy) begin
    if (rm_apb_unlocked++ < RM_PRINTS)
      tb_error($sformatf("cycle %0d: APB %s of %h without the APB lock while the fail-log popper runs",
                         bus_cycle, i_apb_pwrite ? "write" : "read", i_apb_paddr));
  end
end

// CHECKS
task automatic rm_wait_analysis(); /*verilator no_inline_task*/
  logic [31:0] word;
  for (int c = 0; c < CONTROLLERS; c++) begin
    int polls = 0;
    if (!rm_ctrl_on[c]) continue;
    do begin
      rand_apb_take();
      reg_read("BIST_STATUS", word, c);
      rand_apb_give();
      polls++;
    end while ((reg_get(word, "BIST_STATUS.busy") == 1 ||
                reg_get(word, "BIST_STATUS.analysis_busy") == 1) && polls < RM_ANALYSIS_POLLS);
    if (polls >= RM_ANALYSIS_POLLS) tb_error($sformatf("controller %0d: BIST_STATUS %h, still busy", c, word));
  end
endtask

// Entries that leave the unit: every failing read of the diagnosed
// controllers, or the first limit of them
function automatic int rm_entries_sent(); /*verilator no_inline_task*/
  int total;
  if (rm_diag == RAND_DIAG_NONE) return 0;
  total = fbm_model_total(rm_diag_mask);
  return rm_diag_limit != 0 && rm_diag_limit < total ? rm_diag_limit : total;
endfunction

// The status segments as the master read them after the runs
task automatic rm_check_status(input seg_array_t r); /*verilator no_inline_task*/
  for (int c = 0; c < CONTROLLERS; c++) begin
    logic [1023:0] fifo = r[fifo_status_slot(c)];
    if (!rm_ctrl_on[c]) continue;
    run_status[c] = r[ctrl_status_slot(c)];
    check_status(c);
    if (run_status[c][15] !== 1'b0) tb_error($sformatf("controller %0d pausing after its run", c));
    if (!rm_log_only[c] && fifo[FIFO_ANALYSIS_BUSY] === 1'b0) begin
      if (fifo[FIFO_HEAD_VALID] !== 1'b0 || fifo_count(fifo) != 0)
        tb_error($sformatf("FIFO %0d holds %0d records after its analysis", c, fifo_count(fifo)));
      for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
        logic [2:0] expected = {1'(bira_model_changed(c, j)), 2'(bira_model_status(c, j))};
        if (fifo_result(fifo, j) !== expected) begin
          tb_error($sformatf("controller %0d slot %0d result {changed, status} %b, expected %b", c,
                             j, fifo_result(fifo, j), expected));
        end
      end
    end
    for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
      int m = SLOTS_PER_CONTROLLER * c + j;
      logic [1023:0] collar = r[collar_status_slot(m)];
      if (!plan_enable[m]) continue;
      rm_collar_fail[m] = march_record_count(m) > 0;
      if (collar[COLLAR_FAIL] !== rm_collar_fail[m] || collar[COLLAR_READY] !== 1'b1) begin
        tb_error($sformatf("collar %0d status fail %b ready %b, expected %b 1", m,
                           collar[COLLAR_FAIL], collar[COLLAR_READY], rm_collar_fail[m]));
      end
    end
  end
  if (seg_built(FBM_STATUS_SLOT)) begin
    logic [1023:0] status = r[FBM_STATUS_SLOT];
    int total = rm_diag == RAND_DIAG_NONE ? 0 : fbm_model_total(rm_diag_mask);
    if (status[FBM_EMPTY] !== 1'b1 || fbm_uploaded(status) != rm_entries_sent() ||
        fbm_dropped(status) != total - rm_entries_sent()) begin
      tb_error($sformatf("fail-bitmap status empty %b uploaded %0d dropped %0d, expected 1 %0d %0d",
                         status[FBM_EMPTY], fbm_uploaded(status), fbm_dropped(status),
                         rm_entries_sent(), total - rm_entries_sent()));
    end
  end
  if (seg_built(SCHED_STATUS_SLOT)) begin
    sched_state_t state = sched_decode_segment(r[SCHED_STATUS_SLOT]);
    if (state.total != 0 || state.waiting !== '0 || state.running !== '0 || state.refused !== '0) begin
      tb_error($sformatf("scheduler status after the runs: %s, expected all 0",
                         sched_state_text(state)));
    end
  end
endtask

// Grants against the budget and the scheduler model. A leading pause moves a
// group's first access D cycles past its grant, and a hold can move it
// further, so a diagnosed group after failing reads has its grant only
// bounded. A trailing pause moves the request for the next group by its D, so
// the model takes each request from the ports' last access and the March
// simulator's trailing pauses.
import "DPI-C" function int sched_plan_job_next(input int requester, input int weight,
                                                input longint drop, input longint next_request);

function automatic void rm_sched_compare(string label, logic [3:0] started, longint update); /*verilator no_inline_task*/
  int jobs[CONTROLLERS][8];
  int errors = 0;
  longint limit = update + 200;
  sched_model_sync();
  sched_plan_clear();
  for (int c = 0; c < CONTROLLERS; c++) begin
    if (!started[c]) continue;
    sched_plan_request(c, update + (sc_enable ? 10 : 2));
    for (int g = 0; g < 8; g++) begin
      longint trail;
      jobs[c][g] = -1;
      if (!sm_collar_used(c, g)) continue;
      trail = march_group_end(c, g) - march_group_last(c, g) - 1;
      if (sm_last[c][g] < 0) jobs[c][g] = sched_plan_job(c, sched_group_weight(c, g), -1);
      else jobs[c][g] = sched_plan_job_next(c, sched_group_weight(c, g), sm_last[c][g] + 2,
                                            sm_last[c][g] + 1 + trail);
      if (sm_last[c][g] + trail + 200 > limit) limit = sm_last[c][g] + trail + 200;
    end
  end
  if (started[SCHED_LBIST]) begin
    sched_plan_request(SCHED_LBIST, update + (sc_enable ? 10 : 1));
    void'(sched_plan_job(SCHED_LBIST, sched_lbist_weight(int'(sm_cores)), int'(lbist_run_end()) - 1));
    if (sm_lb_last + 200 > limit) limit = sm_lb_last + 200;
  end
  void'(sched_plan_run(limit));
  for (int c = 0; c < CONTROLLERS; c++) begin
    for (int g = 0; g < 8; g++) begin
      longint expected;
      longint seen;
      if (!started[c] || jobs[c][g] < 0) continue;
      expected = sched_grant_cycle(c, jobs[c][g]);
      seen = sm_group_grant(c, g);
      if (sm_grant_seen(c, g) ? seen != expected : (expected < 0 || seen < expected)) begin
        if (errors++ < RM_PRINTS)
          tb_error($sformatf("%s: controller %0d group %0d granted in cycle %0d, the model grants in %0d%s",
                             label, c, g, seen, expected, sm_grant_seen(c, g) ? "" : " or earlier"));
      end
    end
  end
  if (started[SCHED_LBIST] && sched_grant_cycle(SCHED_LBIST, 0) != sm_lbist_grant()) begin
    tb_error($sformatf("%s: logic BIST granted in cycle %0d, the model grants in %0d", label,
                       sm_lbist_grant(), sched_grant_cycle(SCHED_LBIST, 0)));
  end
  if (sched_max_total() > sc_budget && sc_enable)
    tb_error($sformatf("%s: the model's total reached %0d, budget %0d", label, sched_max_total(), sc_budget));
  $display("%s: %0d grants as the model gives them, model largest total %0d, update in cycle %0d",
           label, sched_grant_count(), sched_max_total(), update);
endfunction

function automatic void rm_check_scheduler(); /*verilator no_inline_task*/
  logic [3:0] started = '0;
  longint update;
  sm_on = 1'b0;
  for (int c = 0; c < CONTROLLERS; c++) begin
    started[c] = rm_ctrl_on[c];
    for (int g = 0; g < 8; g++) begin
      if (sm_first[c][g] >= 0 && march_depth(c, g) != 0)
        sm_first[c][g] -= march_group_first(c, g) - 2;
      if (rm_diag_mask[c] && sm_records_before[c][g] > 0) sm_records_before[c][g] = FIFO_DEPTH;
    end
  end
  started[SCHED_LBIST] = rm_lbist_cores != '0 && sm_lb_first >= 0;
  sched_monitor_weight("random scenario");
  update = rand_ctx.start_exact ? rand_ctx.start_cycle : sched_derive_update(started);
  if (rand_ctx.start_exact || !started[SCHED_LBIST]) rm_sched_compare("random scenario", started, update);
endfunction

task automatic rm_check_repair_status(); /*verilator no_inline_task*/
  logic [31:0] word;
  int shown = 0;
  for (int m = 0; m < MEMORIES; m++) begin
    int c = m / SLOTS_PER_CONTROLLER;
    int j = m % SLOTS_PER_CONTROLLER;
    logic [3:0] expected = {repair_unfused[m], 1'(bira_model_changed(c, j)),
                            2'(bira_model_status(c, j))};
    rand_apb_take();
    reg_read("REPAIR_STATUS", word, m);
    rand_apb_give();
    if (word[3:0] !== expected && shown++ < RM_PRINTS) begin
      tb_error($sformatf("REPAIR_STATUS[%0d] %h, expected %b", m, word, expected));
    end
  end
endtask

// SEEN ACCESS TIMES
// A controller that may hold has its retention cells judged at the access
// times that the memory models saw. The run is simulated again with them, and
// the analysis model takes its records again.
import "DPI-C" function void march_seen_clear(input int mem);
import "DPI-C" function void march_seen_add(input int mem, input longint cycle);
import "DPI-C" function int march_run_seen(input int controller);

function automatic void rm_rerun_seen(int c); /*verilator no_inline_task*/
  int predicted = rm_records[c];
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
    int m = SLOTS_PER_CONTROLLER * c + j;
    void'(march_set_memory(m, spec_row_bits(m), mem_col_bits(m), mem_width(m)));
    march_seen_clear(m);
    for (int i = 0; i < mem_log_length(m); i++) march_seen_add(m, mem_access_cycle(m, i));
  end
  if (march_run_seen(c) < 0) tb_error($sformatf("March simulator refused controller %0d's run", c));
  rm_records[c] = 0;
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
    int m = SLOTS_PER_CONTROLLER * c + j;
    rm_records[c] += march_record_count(m);
    if (rm_log_only[c] || !plan_enable[m]) continue;
    bira_model_start(c, j, longint'(repair_value[m]));
    for (int i = 0; i < march_record_count(m); i++) bira_model_record(c, march_record(m, i));
  end
  $display("controller %0d: at the seen access times %0d records, %0d predicted without holds, %0d reads see memory %0d's retention cell lose its value",
           c, rm_records[c], predicted, march_retention_found(rm_retention_mem[c]), rm_retention_mem[c]);
endfunction

// Where the run may hold, the gaps between a memory's accesses never shrink
// below the stated ones without holds, and before the controller's first
// failing read they are the stated ones. The pauses that the record rule gives
// with a FIFO that has room count as holds here, because other holds can move
// the reads around them.
function automatic int rm_check_gaps(int c); /*verilator no_inline_task*/
  int first_group = 8;
  longint first_time = 0;
  int errors = 0;
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
    int m = SLOTS_PER_CONTROLLER * c + j;
    for (int i = 0; i < march_access_count(m); i++) begin
      if (march_access_fail(m, i) == 0) continue;
      if (plan_group[m] < first_group || (plan_group[m] == first_group && march_access_time(m, i) < first_time)) begin
        first_group = plan_group[m];
        first_time = march_access_time(m, i);
      end
      break;
    end
  end
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
    int m = SLOTS_PER_CONTROLLER * c + j;
    if (!plan_enable[m] || mem_log_length(m) != march_access_count(m)) continue;
    for (int i = 0; i + 1 < march_access_count(m); i++) begin
      longint stated = march_access_time(m, i + 1) - march_access_time(m, i) -
          march_access_delayed(m, i + 1);
      longint seen = mem_access_cycle(m, i + 1) - mem_access_cycle(m, i);
      bit quiet = plan_group[m] < first_group ||
          (plan_group[m] == first_group && march_access_time(m, i + 1) <= first_time);
      if (seen < stated || (quiet && seen != stated)) begin
        if (errors++ < RM_PRINTS)
          tb_error($sformatf("memory %0d: accesses %0d and %0d %0d cycles apart, stated %0d%s", m, i,
                             i + 1, seen, stated, quiet ? ", before any failing read" : ""));
      end
    end
  end
  return errors;
endfunction

// The model's failing reads of controller c, by their time after the grant
function automatic void rm_show_failing_reads(int c); /*verilator no_inline_task*/
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
    int m = SLOTS_PER_CONTROLLER * c + j;
    int shown = 0;
    if (march_access_count(m) > 0 && mem_log_length(m) > 0)
      rm_show_trace(c, mem_access_cycle(m, 0) - 1, mem_access_cycle(m, mem_log_length(m) - 1));
    for (int i = 0; i < march_access_count(m) && shown < RM_PRINTS; i++) begin
      if (march_access_fail(m, i) == 0) continue;
      $display("memory %0d (latency %0d): failing read %0d at model cycle %0d, element %0d operation %0d, seen in cycle %0d",
               m, plan_latency2[m] ? 2 : 1, i, march_access_time(m, i), march_access_element(m, i),
               march_access_operation(m, i), i < mem_log_length(m) ? mem_access_cycle(m, i) : -1);
      shown++;
    end
  end
endfunction

task automatic rand_mem_check(input seg_array_t r); /*verilator no_inline_task*/
  logic [31:0] word;
  int total;
  if (!rm_active) return;
  rm_sync_net_model();
  rm_wait_analysis();

  // fail logs: the popper stops, and the leftovers are taken
  rm_pop_on = 1'b0;
  rm_pop_stop = bus_cycle;
  wait (!rm_popping);
  for (int c = 0; c < CONTROLLERS; c++) if (rm_ctrl_on[c] && rm_log_only[c]) rm_faillog_drain(c, 1'b1);

  for (int c = 0; c < CONTROLLERS; c++) begin
    if (rm_ctrl_on[c] && rm_retention_mem[c] >= 0 && !rm_timed[c]) rm_rerun_seen(c);
  end
  rm_check_status(r);
  for (int c = 0; c < CONTROLLERS; c++) begin
    if (!rm_ctrl_on[c]) continue;
    if (!rm_timed[c] && rm_check_gaps(c) == 0)
      $display("controller %0d: no access gap shorter than stated, none longer before the first failing read", c);
    for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) check_accesses(SLOTS_PER_CONTROLLER * c + j);
    if (rm_log_only[c]) begin
      check_records(c);
      if (rm_pop_cycles[c].size() != rm_records[c]) begin
        rm_show_pops(c);
        $display("fail log %0d: the master's status read showed %0d records, head valid %b", c,
                 fifo_count(r[fifo_status_slot(c)]), r[fifo_status_slot(c)][FIFO_HEAD_VALID]);
      end
      $display("fail log %0d: %0d records, at most %0d held at once%s", c, rm_records[c],
               rm_fifo_most[c], rm_fifo_most[c] >= FIFO_DEPTH ? ", full" : "");
    end
    else bira_check(c);
    if (rm_timed[c]) begin
      int errors = 0;
      for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
        int m = SLOTS_PER_CONTROLLER * c + j;
        if (plan_enable[m]) errors += mem_check_times(m, "random scenario");
      end
      if (errors == 0) $display("controller %0d: every access time as the model gives it", c);
      else for (int k = 0; k < CONTROLLERS; k++) if (rm_ctrl_on[k]) rm_show_failing_reads(k);
    end
    if (rm_retention_mem[c] >= 0) begin
      $display("controller %0d: retention cell of memory %0d, %0d failing reads from it", c,
               rm_retention_mem[c], march_retention_found(rm_retention_mem[c]));
    end
  end

  // fail entries, each memory's in the order of its failing reads
  // With a limit, which failing reads get entries depends on the order of
  // their moves across memories, so each memory's entries must be the start
  // of its model entries, and together exactly as many as the limit allows.
  if (rm_diag == RAND_DIAG_PINS) begin
    fbm_pins_end(1'b1);
    total = fbm_compare(rm_diag_mask, rm_diag_limit == 0);
    $display("%0d fail entries on the pins, limit %0d", total, rm_diag_limit);
  end else if (rm_diag == RAND_DIAG_MEMORY) begin
    rand_apb_take();
    fbm_expect_writer(rm_entries_sent(), 0, 1'b0, 1'b0, 1'b1, "diagnosis writer");
    rand_apb_give();
    fbm_read_buffer(rm_buffer_base, rm_entries_sent());
    total = fbm_compare(rm_diag_mask, rm_diag_limit == 0);
    $display("%0d fail entries in the buffer, limit %0d", total, rm_diag_limit);
  end
  if (rm_diag != RAND_DIAG_NONE && total != rm_entries_sent())
    tb_error($sformatf("%0d fail entries, expected %0d", total, rm_entries_sent()));

  if (SCHED_EN) rm_check_scheduler();
  else sm_on = 1'b0;
  rm_check_repair_status();

  // bist_done, and no fuse operation during the runs
  rand_apb_take();
  reg_read("IRQ_STATUS", word);
  if (reg_get(word, "IRQ_STATUS.bist_done") != 1 || reg_get(word, "IRQ_STATUS.fuse_done") != 0)
    tb_error($sformatf("IRQ_STATUS %h after the runs, expected bist_done 1 and fuse_done 0", word));
  reg_write("IRQ_STATUS", reg_put("IRQ_STATUS.bist_done", 1));
  rand_apb_give();
endtask

// REPAIR END
// Apply puts the analysis solutions into the shadow registers, Program fuses
// them, and a power-on load must bring back exactly the applied repairs.
task automatic rand_mem_repair_end(); /*verilator no_inline_task*/
  logic [37:0] applied[MEMORIES];
  logic [31:0] word;
  if (!rm_active) return;
  repair_apply();
  repair_program();
  foreach (applied[m]) applied[m] = repair_value[m];
  rand_apb_take();
  reg_read("IRQ_STATUS", word);
  if (reg_get(word, "IRQ_STATUS.fuse_done") != 1) tb_error($sformatf("IRQ_STATUS %h after Program, expected fuse_done", word));
  reg_write("IRQ_STATUS", reg_put("IRQ_STATUS.fuse_done", 1));
  rand_apb_give();
  sys_reset(5);
  repair_load(1'b1);
  for (int m = 0; m < MEMORIES; m++) begin
    if (repair_value[m] !== applied[m])
      tb_error($sformatf("memory %0d loads %s, Apply gave %s", m, repair_text(repair_value[m]),
                         repair_text(applied[m])));
  end
  $display("repair end: %0d fuse bits used after Program and the load", repair_fuse_used);
  rm_active = 1'b0;
endtask

// RESETS
function automatic void rand_mem_reset(bit trst); /*verilator no_inline_task*/
  if (trst) begin
    rm_trst = 1'b1;
    return;
  end
  rm_active = 1'b0;
  rm_pop_on = 1'b0;
  fbm_pin_capture = 1'b0;
  sm_on = 1'b0;
endfunction

function automatic void rand_mem_features(inout rand_features_t f); /*verilator no_inline_task*/
  for (int c = 0; c < CONTROLLERS; c++) f.ctrl_running[c] = rm_ctrl_on[c];
  f.pause_used = rm_pause_used;
  f.diag = rm_diag;
  f.sched_on = SCHED_EN && sc_enable;
  f.repair_end = rm_repair_end;
endfunction

// HARNESS
// One scenario of the memory side alone, with the TAP as master and no scan
task automatic test_rand_mem_solo(); /*verilator no_inline_task*/
  rand_ctx_t ctx;
  seg_array_t w;
  seg_array_t start;
  seg_array_t r;
  int slots[$];
  int none[$];
  int mask;
  int polls = 0;
  bit running;

  ctx.scenario = 0;
  ctx.master = RAND_MASTER_TAP;
  ctx.parallel = 1'b0;
  ctx.scan_nodes = '0;
  ctx.pair0_busy = 1'($urandom_range(0, 1));
  ctx.lbist_cores = '0;
  ctx.cycle_budget = 400000;
  ctx.axi_free_base = 32'h0008_0000;
  ctx.axi_free_limit = 32'h000C_0000;
  ctx.diag = RAND_DIAG_NONE;
  ctx.repair_end = 1'b0;
  ctx.mem_cycles = 0;
  ctx.start_cycle = -1;
  ctx.start_exact = 1'b0;
  rand_mem_draw(ctx);
  rand_ctx = ctx;
  pair0_check = ctx.diag != RAND_DIAG_PINS;
  u_axi_mem.clear();
  u_axi_mem.set_random(8, 70);
  u_axi_mem.checking = 1'b1;
  rand_mem_prepare();

  w = net_shift_back_values();
  rand_mem_config(w, slots);
  mem_open(slots);
  mem_rw_all(w, r);

  slots.delete();
  start = net_shift_back_values();
  rand_mem_start(start, slots);
  mem_open(slots);
  w = net_shift_back_values();
  foreach (slots[i]) w[slots[i]] = start[slots[i]];
  mem_rw_all(w, r);

  mask = rand_mem_done_mask();
  do begin
    mem_rw_all(net_shift_back_values(), r);
    running = 1'b0;
    for (int c = 0; c < CONTROLLERS; c++) begin
      if (mask[c] && (r[ctrl_status_slot(c)][CTRL_BUSY] !== 1'b0 || r[ctrl_status_slot(c)][CTRL_DONE] !== 1'b1))
        running = 1'b1;
    end
    polls++;
  end while (running && polls < 2000);
  if (running) tb_error("the runs did not end");

  slots.delete();
  rand_mem_status_slots(slots);
  mem_open(slots);
  mem_rw_all(net_shift_back_values(), r);
  mem_open(none);
  rand_mem_check(r);
  if (ctx.repair_end) rand_mem_repair_end();
endtask
