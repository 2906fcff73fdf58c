// Fail-bitmap upload tests, with the entries checked against the March simulator.

localparam int FBM_PINS = 0;
localparam int FBM_MEMORY = 1;
localparam int FBM_POLL_LIMIT = 20_000;

// FAULTS
// Every cell of a row stuck at value
task automatic fbm_stuck_row(input int m, input int row, input int value); /*verilator no_inline_task*/
  for (int p = 0; p < mem_width(m) * (1 << mem_col_bits(m)); p++) begin
    mem_fault(m, FAULT_STUCK, row, p, value);
  end
endtask

// A cell of I/O io at the last address, which fails the last read of March C-
task automatic fbm_stuck_last(input int m, input int io); /*verilator no_inline_task*/
  int mux = 1 << mem_col_bits(m);
  mem_fault(m, FAULT_STUCK, (1 << spec_row_bits(m)) - 1, io * mux + mux - 1, 1);
endtask

// Memory m's cells of I/O io stuck at 1 in rows 0 to count - 1, column 0
task automatic fbm_stuck_cells(input int m, input int io, input int count); /*verilator no_inline_task*/
  for (int r = 0; r < count; r++) mem_fault(m, FAULT_STUCK, r, io * (1 << mem_col_bits(m)), 1);
endtask

// APB POLLING
bit fbm_busy_seen;

task automatic fbm_wait_written(input int count); /*verilator no_inline_task*/
  logic [31:0] word;
  logic [31:0] status;
  int polls = 0;
  fbm_busy_seen = 1'b0;
  do begin
    reg_read("FBM_STATUS", status);
    if (reg_get(status, "FBM_STATUS.busy") == 1) fbm_busy_seen = 1'b1;
    reg_read("FBM_WRITTEN", word);
    polls++;
  end while (reg_get(word, "FBM_WRITTEN.entries") < count && polls < FBM_POLL_LIMIT);
  if (polls >= FBM_POLL_LIMIT) tb_error($sformatf("fewer than %0d entries written", count));
endtask

task automatic fbm_wait_pin_words(input int count); /*verilator no_inline_task*/
  int waited = 0;
  while (fbm_pin_words.size() < count && waited < 200_000) begin
    @(negedge clk);
    waited++;
  end
  if (fbm_pin_words.size() < count) tb_error($sformatf("fewer than %0d words on the pins", count));
endtask

// WRITES TO THE BUFFER
function automatic void fbm_check_bursts(int expected); /*verilator no_inline_task*/
  if (u_axi_mem.buffer_bursts != expected) begin
    tb_error($sformatf("%0d bursts into the buffer, expected %0d", u_axi_mem.buffer_bursts,
                       expected));
  end
  foreach (u_axi_mem.write_log[i]) begin
    if (u_axi_mem.in_buffer(u_axi_mem.write_log[i].addr, u_axi_mem.write_log[i].len) &&
        (u_axi_mem.write_log[i].len != 3 || u_axi_mem.write_log[i].addr[3:0] != 4'h0)) begin
      tb_error($sformatf("buffer burst at %h of %0d beats", u_axi_mem.write_log[i].addr,
                         u_axi_mem.write_log[i].len + 1));
    end
  end
endfunction

// Polls BIST_STATUS until every controller in mask is idle. When a
// controller's busy has fallen, all of its entries must be out on the pins.
task automatic fbm_watch_busy(input int mask); /*verilator no_inline_task*/
  logic [31:0] word;
  bit idle[CONTROLLERS];
  int polls = 0;
  int entries;
  foreach (idle[c]) idle[c] = !mask[c];
  while (!(idle[0] && idle[1] && idle[2]) && polls < FBM_POLL_LIMIT) begin
    for (int c = 0; c < CONTROLLERS; c++) begin
      if (idle[c]) continue;
      reg_read("BIST_STATUS", word, c);
      polls++;
      if (reg_get(word, "BIST_STATUS.busy") != 0) continue;
      idle[c] = 1'b1;
      entries = 0;
      for (int i = 0; i + FBM_PIN_WORDS <= fbm_pin_words.size(); i += FBM_PIN_WORDS) begin
        if (int'(fbm_pin_words[i].data[13:12]) == c) entries++;
      end
      if (entries != fbm_model_total(1 << c)) begin
        tb_error($sformatf("controller %0d not busy with %0d of its %0d entries on the pins", c,
                           entries, fbm_model_total(1 << c)));
      end
    end
  end
  if (polls >= FBM_POLL_LIMIT) tb_error("a diagnosed controller stays busy");
endtask

// PINS
// Stuck-at, transition and coupling faults, a stuck row and a stuck I/O, at
// read latency 1 and 2, on all three controllers with controller 2 not
// diagnosed. The fail logs are popped slowly through the TAP, so the FIFOs
// fill while entries wait.
task automatic test_fbm_pins_faults(); /*verilator no_inline_task*/
  int total;
  int diagnosed = 3'b011;
  mem_init();
  foreach (plan_enable[m]) plan_enable[m] = m inside {0, 1, 2, 4, 5, 9, 13, 16, 17};
  plan_latency2[4]  = 1'b1;
  plan_latency2[5]  = 1'b1;
  plan_latency2[13] = 1'b1;

  mem_fault(0, FAULT_STUCK, 3, 9, 1);
  mem_fault(0, FAULT_STUCK, 10, 20, 0);
  mem_fault(1, FAULT_NO_RISE, 2, 5, 0);
  mem_fault(1, FAULT_NO_FALL, 7, 33, 0);
  mem_fault(2, FAULT_COUPLE_RISE, 9, 12, 2, 4, 12);
  mem_fault(2, FAULT_COUPLE_FALL, 1, 40, 1, 14, 7);
  fbm_stuck_row(4, 5, 1);
  mem_fault(5, FAULT_STUCK, 2, 10, 1);
  mem_fault(5, FAULT_NO_FALL, 6, 33, 0);
  mem_fault(9, FAULT_STUCK, 5, 3, 1);
  mem_fault(9, FAULT_COUPLE_FALL, 2, 6, 0, 10, 3);
  mem_fault(13, FAULT_IO, 0, 2, 0);
  mem_fault(16, FAULT_STUCK, 2, 17, 1);
  mem_fault(17, FAULT_NO_RISE, 4, 100, 0);
  for (int c = 0; c < CONTROLLERS; c++) mem_configure(c);

  fbm_config_write(diagnosed, FBM_PINS, 0);
  fbm_pins_begin();
  for (int c = 0; c < CONTROLLERS; c++) mem_start(c);
  for (int c = 0; c < CONTROLLERS; c++) begin
    mem_open('{ctrl_status_slot(c), fifo_status_slot(c)});
    mem_drain(c);
  end
  fbm_pins_end(1'b1);
  for (int c = 0; c < CONTROLLERS; c++) begin
    mem_check_run(c, 1'b0);
    if (diagnosed[c] && fifo_depth_seen[c] < FIFO_DEPTH) begin
      tb_error($sformatf("FIFO %0d never filled (at most %0d records)", c, fifo_depth_seen[c]));
    end
  end
  total = fbm_compare(diagnosed, 1'b1);
  if (total == 0) tb_error("no entry checked");
  fbm_expect_status(total, 0, "after the runs");
endtask

// Analysis with diagnosis gives the same repairs as without it.
task automatic test_fbm_pins_bira(); /*verilator no_inline_task*/
  int mask = 3'b101;
  int total;
  logic [37:0] solution[CONTROLLERS][SLOTS_PER_CONTROLLER];
  logic [2:0] result[CONTROLLERS][SLOTS_PER_CONTROLLER];
  bira_init();

  // reads at later operations of their elements, back to back reads, and
  // other backgrounds and address orders
  plan_element[0][0] = element_value(1'b0, '{OP_W0});
  plan_element[0][1] = element_value(1'b0, '{OP_R0, OP_W1, OP_R1});
  plan_element[0][2] = element_value(1'b1, '{OP_R1, OP_W0, OP_W1, OP_R1, OP_W0, OP_R0});
  plan_element[0][3] = element_value(1'b0, '{OP_R0});
  plan_last[0] = 3;
  plan_background[0] = 1;
  plan_fast_row[0] = 1'b1;
  plan_xor_mask[0] = $urandom_range(16383, 1);
  plan_element[2][0] = element_value(1'b1, '{OP_W1});
  plan_element[2][1] = element_value(1'b0, '{OP_R1, OP_R1, OP_W0, OP_R0});
  plan_element[2][2] = element_value(1'b1, '{OP_W1, OP_R1});
  plan_element[2][3] = element_value(1'b0, '{OP_R1, OP_W0, OP_R0, OP_R0});
  plan_last[2] = 3;
  plan_background[2] = 3;
  for (int c = 0; c < CONTROLLERS; c++) begin
    if (!mask[c]) continue;
    for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
      int m = SLOTS_PER_CONTROLLER * c + j;
      plan_enable[m] = 1'b1;
      plan_latency2[m] = spec_read_latency(m) == 2;
      if (j != 3) bira_random_map(m);
    end
    repair_configure(c);
  end

  fbm_start_together(mask);
  fbm_finish_together(mask);
  solution = bira_solution;
  result = bira_result;

  fbm_config_write(mask, FBM_PINS, 0);
  fbm_pins_begin();
  fbm_start_together(mask);
  fbm_finish_together(mask);
  fbm_pins_end(1'b1);
  foreach (result[c, j]) begin
    if (mask[c] && (bira_result[c][j] !== result[c][j] || bira_solution[c][j] !== solution[c][j])) begin
      tb_error($sformatf("memory %0d: result %b %s with diagnosis, %b %s without",
                         SLOTS_PER_CONTROLLER * c + j, bira_result[c][j],
                         repair_text(bira_solution[c][j]), result[c][j],
                         repair_text(solution[c][j])));
    end
  end
  total = fbm_compare(mask, 1'b1);
  if (total == 0) tb_error("no entry checked");
  fbm_expect_status(total, 0, "after the runs");
endtask

// Three diagnosed controllers fail on every r0 read at once. The entries are
// framed and matched, and the rate is measured against the plan's 8 cycles an
// entry on the pins and 24 a controller with three uploading.
task automatic test_fbm_pins_rate(); /*verilator no_inline_task*/
  int memory[CONTROLLERS] = '{2, 10, 18};
  longint quiet_first[CONTROLLERS];
  longint quiet_last[CONTROLLERS];
  longint quiet_gap[CONTROLLERS][$];
  longint first;
  longint last;
  longint longest;
  longint waited;
  longint window_end;
  longint window_start;
  int total;
  int words;

  bira_init();
  foreach (memory[c]) begin
    plan_enable[memory[c]] = 1'b1;
    repair_configure(c);
  end
  fbm_start_together(3'b111);
  fbm_finish_together(3'b111);
  foreach (memory[c]) begin
    fbm_span(memory[c], quiet_first[c], quiet_last[c]);
    pause_take_quiet(memory[c]);
    quiet_gap[c] = pause_quiet_gap;
  end

  foreach (memory[c]) mem_fault(memory[c], FAULT_IO, 0, 3 + c, 1);
  fbm_config_write(3'b111, FBM_PINS, 0);
  fbm_pins_begin();
  fbm_start_together(3'b111);
  fbm_watch_busy(3'b111);
  fbm_finish_together(3'b111);
  fbm_pins_end(1'b1);
  total = fbm_compare(3'b111, 1'b1);
  fbm_expect_status(total, 0, "after the runs");

  // each controller's run time and longest hold
  window_end = -1;
  foreach (memory[c]) begin
    int entries = fbm_entries[memory[c]].size();
    fbm_span(memory[c], first, last);
    pause_quiet_gap = quiet_gap[c];
    fbm_longest_pause(memory[c], longest);
    fbm_longest_wait(memory[c], waited);
    $display("controller %0d: %0d entries, run of %0d cycles against %0d without failures, %0.1f cycles more an entry, longest hold %0d, longest wait %0d",
             c, entries, last - first + 1, quiet_last[c] - quiet_first[c] + 1,
             real'((last - first) - (quiet_last[c] - quiet_first[c])) / real'(entries), longest,
             waited);
    if ((last - first) - (quiet_last[c] - quiet_first[c]) > 3 * FBM_PIN_CYCLES * entries + 64) begin
      tb_error($sformatf("controller %0d: run longer than 24 cycles an entry", c));
    end
    if (waited > FBM_HOLD_LIMIT) begin
      tb_error($sformatf("memory %0d: a read waited %0d cycles for its entry register", memory[c],
                         waited));
    end
    if (entries > 0 && (window_end < 0 || fbm_entry_cycle[memory[c]][$] < window_end)) begin
      window_end = fbm_entry_cycle[memory[c]][$];
    end
  end

  // the rate while all three upload
  window_start = fbm_pin_words.size() > 0 ? fbm_pin_words[0].cycle : 0;
  words = 0;
  foreach (fbm_pin_words[i]) if (fbm_pin_words[i].cycle <= window_end) words++;
  $display("pins: %0d words in %0d cycles while three controllers upload", words,
           window_end - window_start + 1);
  foreach (memory[c]) begin
    int entries = 0;
    real spacing;
    for (int i = 0; i < fbm_entry_cycle[memory[c]].size(); i++) begin
      if (fbm_entry_cycle[memory[c]][i] <= window_end) entries++;
    end
    spacing = real'(window_end - window_start + 1) / real'(entries);
    $display("controller %0d: %0d entries in that time, one every %0.1f cycles (plan %0d)", c,
             entries, spacing, 3 * FBM_PIN_CYCLES);
    if (spacing > 3 * FBM_PIN_CYCLES + 1) begin
      tb_error($sformatf("controller %0d uploads one entry every %0.1f cycles", c, spacing));
    end
  end

  // controller 0 alone
  fbm_config_write(3'b001, FBM_PINS, 0);
  fbm_pins_begin();
  fbm_start_together(3'b001);
  fbm_finish_together(3'b001);
  fbm_pins_end(1'b1);
  total = fbm_compare(3'b001, 1'b1);
  fbm_span(memory[0], first, last);
  pause_quiet_gap = quiet_gap[0];
  fbm_longest_wait(memory[0], waited);
  $display("controller 0 alone: %0d entries, run of %0d cycles, %0.1f cycles more an entry (plan %0d), longest wait %0d",
           total, last - first + 1,
           real'((last - first) - (quiet_last[0] - quiet_first[0])) / real'(total), FBM_PIN_CYCLES,
           waited);
  if (waited > FBM_HOLD_LIMIT) begin
    tb_error($sformatf("controller 0 alone: a read waited %0d cycles for its entry register",
                       waited));
  end
  if ((last - first) - (quiet_last[0] - quiet_first[0]) > FBM_PIN_CYCLES * total + 64) begin
    tb_error("controller 0 alone: run longer than 8 cycles an entry");
  end
endtask

// A pattern set runs through two nodes, one of them with compare off, while a
// controller uploads. The nodes and cores follow the stream model, and only
// entries reach the pins.
task automatic test_fbm_pins_stream(); /*verilator no_inline_task*/
  int nodes[$] = '{1, 4};
  int status_slots[$];
  int total;
  bira_init();
  plan_enable[2] = 1'b1;
  mem_fault(2, FAULT_IO, 0, 6, 1);
  repair_configure(0);
  fbm_config_write(3'b001, FBM_PINS, 0);

  net_random_cores(20);
  net_random_layout(nodes, 8, 0);
  node_cfg[nodes[1]].compare = 1'b0;
  net_print_layout();
  node_apply();
  pinbus_set(1'b1);
  stream_reset_words();
  put_pattern_set(6, 50, 1'b1);
  stream_spread(10);
  stream_fill_expected();

  fbm_pins_begin();
  node_check = 1'b1;
  fbm_start_together(3'b001);
  stream_launch();
  stream_finish();
  foreach (nodes[i]) status_slots.push_back(2 + 2 * nodes[i]);
  net_open(status_slots);
  node_check_status();
  pinbus_set(1'b0);
  fbm_finish_together(3'b001);
  fbm_pins_end(1'b1);
  total = fbm_compare(3'b001, 1'b1);
  fbm_expect_status(total, 0, "after the run");
  if (fbm_entry_cycle[2].size() == 0 || fbm_entry_cycle[2][$] < run_start + bus_stream.size()) begin
    tb_error("the upload ended before the pattern set");
  end

  // without diagnosis the returned stream reaches the pins again
  fbm_config_write(0, FBM_PINS, 0);
  bus_check = 1'b1;
  node_apply();
  pinbus_set(1'b1);
  stream_reset_words();
  put_pattern_set(3, 50, 1'b1);
  stream_spread(10);
  stream_fill_expected();
  stream_run();
  pinbus_set(1'b0);
endtask

// RANDOM RUNS
// Random collars, faults, algorithms, diagnosed controllers, target and
// limit, with every controller started at once. Each memory's entries must be
// the start of the model's, all of them without a limit, and the counts must
// add up.
task automatic fbm_random_algorithm(input int c); /*verilator no_inline_task*/
  int value = 0;
  for (int e = 0; e < 16; e++) begin
    int ops[$];
    repeat ($urandom_range(6, 1)) begin
      if ((e == 0 && ops.size() == 0) || $urandom_range(2) == 0) begin
        value = $urandom_range(1);
        ops.push_back(value ? OP_W1 : OP_W0);
      end else begin
        ops.push_back(value ? OP_R1 : OP_R0);
      end
    end
    plan_element[c][e] = element_value(1'($urandom_range(1)), ops);
  end
  plan_last[c] = $urandom_range(15, 2);
  plan_background[c] = $urandom_range(3);
  plan_fast_row[c] = 1'($urandom_range(1));
  plan_xor_mask[c] = $urandom_range(16383);
endtask

task automatic test_fbm_random(); /*verilator no_inline_task*/
  for (int run = 0; run < 2; run++) begin
    int diagnose = $urandom_range(7, 1);
    bit target = IST_EN && $urandom_range(1);
    int limit;
    int total;
    int got;
    logic [1023:0] status;
    // the engine keeps the results of slots that a run leaves out
    if (run > 0) sys_reset(5);
    bira_init();
    if (target) fbm_axi_prepare();
    for (int c = 0; c < CONTROLLERS; c++) begin
      for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
        int m = SLOTS_PER_CONTROLLER * c + j;
        if ($urandom_range(2) != 0) continue;
        plan_enable[m] = 1'b1;
        plan_group[m] = $urandom_range(1);
        plan_latency2[m] = spec_read_latency(m) == 2 && $urandom_range(1);
        repeat ($urandom_range(4)) begin
          mem_fault(m, FAULT_STUCK, $urandom_range((1 << spec_row_bits(m)) - 1),
                    $urandom_range(mem_width(m) * (1 << mem_col_bits(m)) - 1), $urandom_range(1));
        end
        if ($urandom_range(5) == 0) mem_fault(m, FAULT_IO, 0, $urandom_range(mem_width(m) - 1), $urandom_range(1));
      end
      fbm_random_algorithm(c);
      repair_configure(c);
      if (march_run(c) < 0) tb_error($sformatf("March simulator refused controller %0d's run", c));
    end
    total = fbm_model_total(diagnose);
    limit = $urandom_range(1) ? 0 : $urandom_range(total + 2);
    $display("run %0d: diagnose %b, target %0d, limit %0d, %0d failing reads diagnosed", run,
             diagnose, target, limit, total);
    if (target) fbm_writer(32'h0010_0FF0, 2048, 1'b1);
    fbm_config_write(diagnose, target, limit);
    if (!target) fbm_pins_begin();
    else fbm_clear_got();
    fbm_start_together(3'b111);
    fbm_finish_together(3'b111);
    if (!target) fbm_pins_end(1'b1);
    if (limit != 0 && limit < total) total = limit;
    if (target) begin
      fbm_expect_writer(total, 0, 1'b0, 1'b0, 1'b1, "after the run");
      fbm_read_buffer(fbm_base, total);
      fbm_check_bursts(total);
    end
    got = fbm_compare(diagnose, limit == 0);
    if (got != total) tb_error($sformatf("%0d entries, expected %0d", got, total));
    fbm_expect_status(total, fbm_model_total(diagnose) - total, "after the run");
    bus_check = 1'b1;
  end
  ist_finish_checks();
endtask

// MEMORY
// More than 256 entries into a buffer that spans a 4 KB boundary. The AXI
// model checks every burst against the boundary and the buffer.
task automatic test_fbm_mem_boundary(); /*verilator no_inline_task*/
  int total;
  bira_init();
  fbm_axi_prepare();
  plan_enable[6] = 1'b1;
  plan_latency2[6] = 1'b1;
  plan_enable[20] = 1'b1;
  mem_fault(6, FAULT_IO, 0, 4, 1);
  fbm_stuck_cells(20, 9, 5);
  repair_configure(0);
  repair_configure(2);
  fbm_writer(32'h0005_0F40, 420, 1'b1);
  fbm_config_write(3'b101, FBM_MEMORY, 0);
  fbm_start_together(3'b101);
  fbm_finish_together(3'b101);
  total = fbm_model_total(3'b101);
  if (total <= 256) tb_error($sformatf("only %0d entries planned", total));
  fbm_expect_writer(total, 0, 1'b0, 1'b0, 1'b1, "after the runs");
  fbm_read_buffer(fbm_base, total);
  void'(fbm_compare(3'b101, 1'b1));
  fbm_check_bursts(total);
  fbm_expect_status(total, 0, "after the runs");
  ist_finish_checks();
endtask

// A buffer that fills exactly, one that overflows, an error response, a
// disabled writer and a size of 0. The March always ends.
task automatic fbm_mem_case(input int size, input bit enable, input int error_at, input int written,
                            input bit overflow, input string step); /*verilator no_inline_task*/
  int total = fbm_model_total(3'b010);
  u_axi_mem.forget_words(32'h0006_0000, 4 * 64);
  u_axi_mem.buffer_bursts = 0;
  u_axi_mem.write_log.delete();
  u_axi_mem.write_error.delete();
  if (error_at >= 0) u_axi_mem.inject_write_error(32'h0006_0000 + 32'(16 * error_at), 2'b10);
  fbm_writer(32'h0006_0000, size, enable);
  fbm_config_write(3'b010, FBM_MEMORY, 0);
  fbm_start_together(3'b010);
  fbm_finish_together(3'b010);
  fbm_expect_writer(written, total - written, overflow, error_at >= 0, enable && error_at < 0, step);
  fbm_clear_got();
  fbm_read_buffer(fbm_base, written);
  void'(fbm_compare(3'b010, written == total));
  fbm_check_bursts(error_at >= 0 ? written + 1 : written);
  fbm_expect_status(total, 0, step);
endtask

// The writer disabled in mid-run: the entry in flight completes and counts,
// and every later one is dropped.
task automatic fbm_mem_disable(input int total); /*verilator no_inline_task*/
  logic [31:0] word;
  int written;
  u_axi_mem.forget_words(32'h0006_0000, 4 * 64);
  u_axi_mem.write_log.delete();
  u_axi_mem.write_error.delete();
  u_axi_mem.buffer_bursts = 0;
  u_axi_mem.write_latency_max = 30;
  fbm_writer(32'h0006_0000, 64, 1'b1);
  fbm_config_write(3'b010, FBM_MEMORY, 0);
  fbm_start_together(3'b010);
  fbm_wait_written(4);
  reg_write("FBM_CTRL", 0);
  fbm_finish_together(3'b010);
  reg_read("FBM_WRITTEN", word);
  written = int'(reg_get(word, "FBM_WRITTEN.entries"));
  if (written < 4 || written >= total) tb_error($sformatf("%0d entries written", written));
  fbm_expect_writer(written, total - written, 1'b0, 1'b0, 1'b0, "writer disabled in mid-run");
  fbm_clear_got();
  fbm_read_buffer(fbm_base, written);
  void'(fbm_compare(3'b010, 1'b0));
  fbm_check_bursts(written);
  fbm_expect_status(total, 0, "writer disabled in mid-run");
  u_axi_mem.write_latency_max = 6;
endtask

// A write of FBM_CTRL with bit 0 while busy is 1, with a response held back so
// that busy stays 1: enable stays set and nothing is cleared.
task automatic fbm_mem_clear_busy(input int total); /*verilator no_inline_task*/
  logic [31:0] status;
  logic [31:0] written;
  logic [31:0] dropped;
  int polls = 0;
  u_axi_mem.forget_words(32'h0006_0000, 4 * 64);
  u_axi_mem.write_log.delete();
  u_axi_mem.buffer_bursts = 0;
  fbm_writer(32'h0006_0000, 64, 1'b1);
  fbm_config_write(3'b010, FBM_MEMORY, 0);
  fbm_start_together(3'b010);
  fbm_wait_written(3);
  u_axi_mem.b_hold_until = u_axi_mem.cycle + 400;
  do begin
    reg_read("FBM_STATUS", status);
    polls++;
  end while (reg_get(status, "FBM_STATUS.busy") != 1 && polls < 100);
  reg_read("FBM_WRITTEN", written);
  reg_read("FBM_DROPPED", dropped);
  reg_write("FBM_CTRL", reg_put("FBM_CTRL.enable", 1));
  reg_expect("FBM_WRITTEN", written);
  reg_expect("FBM_DROPPED", dropped);
  reg_expect("FBM_STATUS", status, 0, reg_put("FBM_STATUS.busy", 1));
  fbm_finish_together(3'b010);
  u_axi_mem.b_hold_until = -1;
  fbm_expect_writer(total, 0, 1'b0, 1'b0, 1'b1, "bit 0 written while busy");
  fbm_clear_got();
  fbm_read_buffer(fbm_base, total);
  void'(fbm_compare(3'b010, 1'b1));
  fbm_check_bursts(total);
endtask

task automatic test_fbm_mem_limits(); /*verilator no_inline_task*/
  int total;
  bira_init();
  fbm_axi_prepare();
  plan_enable[9] = 1'b1;
  plan_enable[11] = 1'b1;
  fbm_stuck_cells(9, 2, 4);
  fbm_stuck_cells(11, 5, 3);
  repair_configure(1);
  if (march_run(1) < 0) tb_error("March simulator refused controller 1's run");
  total = fbm_model_total(3'b010);
  $display("%0d entries a run", total);
  fbm_mem_case(total, 1'b1, -1, total, 1'b0, "buffer filled exactly");
  fbm_mem_case(total - 5, 1'b1, -1, total - 5, 1'b1, "buffer overflow");
  fbm_mem_case(64, 1'b1, 7, 7, 1'b0, "error response to entry 7");
  fbm_mem_case(64, 1'b0, -1, 0, 1'b0, "writer disabled");
  fbm_mem_case(0, 1'b1, -1, 0, 1'b1, "size 0");
  fbm_mem_disable(total);
  fbm_mem_clear_busy(total);
  ist_finish_checks();
endtask

// The sequencer lock, or no writer in a build without the sequencer: every
// entry is dropped and the March ends.
task automatic test_fbm_mem_lock(); /*verilator no_inline_task*/
  int total;
  logic [31:0] word;
  bira_init();
  fbm_axi_prepare();
  plan_enable[17] = 1'b1;
  fbm_stuck_cells(17, 20, 3);
  repair_configure(2);
  fbm_writer(32'h0007_0000, 64, 1'b1);
  if (IST_EN) reg_write("IST_CTRL", reg_put("IST_CTRL.lock", 1));
  fbm_config_write(3'b100, FBM_MEMORY, 0);
  fbm_start_together(3'b100);
  fbm_finish_together(3'b100);
  total = fbm_model_total(3'b100);
  fbm_expect_writer(0, total, 1'b0, 1'b0, IST_EN, IST_EN ? "sequencer locked" : "no writer");
  fbm_check_bursts(0);
  fbm_expect_status(total, 0, "after the run");
  if (!IST_EN) begin
    reg_write("FBM_CTRL", reg_put("FBM_CTRL.enable", 1));
    reg_read("FBM_DROPPED", word);
    if (word != 0) tb_error($sformatf("FBM_DROPPED %h after a write of FBM_CTRL bit 0", word));
  end
  if (u_axi_mem.write_log.size() != 0) tb_error("AXI writes without a writer");
  ist_finish_checks();
endtask

// A sequence starts the diagnosed March and ends while the writer works: by a
// WAIT_DONE timeout, by a TAP preemption, or by an error response to its
// first recorded word. The writer goes on each time.
localparam int FBM_END_TIMEOUT = 0;
localparam int FBM_END_PREEMPT = 1;
localparam int FBM_END_WRITE_ERROR = 2;

task automatic fbm_mem_sequence(input int ending); /*verilator no_inline_task*/
  seg_array_t wvalues;
  logic [31:0] word;
  string step;
  int wait_command;
  int total;
  bit done;
  step = ending == FBM_END_TIMEOUT ? "WAIT_DONE timeout" :
      ending == FBM_END_PREEMPT ? "TAP preemption" : "result write error";
  ist_program_reset();
  void'(ist_put_open('{ctrl_status_slot(0)}, 1'b0));
  wvalues = zero_values();
  wvalues[ctrl_status_slot(0)] = 1024'(1) << CTRL_START;
  void'(ist_put_access(wvalues, 1'b0));
  repeat (3) void'(ist_put_access(zero_values(), 1'b1));
  if (ending == FBM_END_PREEMPT) wait_command = ist_put_wait(1_000_000);
  else if (ending == FBM_END_TIMEOUT) wait_command = ist_put_wait_done(1, 300);
  else wait_command = ist_put_wait_done(1, 200_000);
  void'(ist_put_end());

  u_axi_mem.forget_words(32'h0008_0000, 4 * 256);
  u_axi_mem.buffer_bursts = 0;
  u_axi_mem.write_error.delete();
  reg_write("FBM_CTRL", reg_put("FBM_CTRL.enable", 1));
  fbm_config_write(3'b001, FBM_MEMORY, 0);
  tap_ir(IR_BYPASS);
  repair_sync();
  fbm_predict(0);
  ist_load(32'h0009_0000, 32'h000A_0000);
  if (ending == FBM_END_WRITE_ERROR) u_axi_mem.inject_write_error(32'h000A_0008, 2'b10);
  ist_start();
  case (ending)
    FBM_END_PREEMPT: begin
      fbm_wait_written(30);
      if (!fbm_busy_seen) tb_error("FBM_STATUS.busy never read as 1 while entries were written");
      tap_ir(IR_SETUP);
      net_close();
      ist_wait(IST_WAIT_LIMIT, done);
      ist_check_end(5, wait_command, ist_recorded_words);
    end
    FBM_END_TIMEOUT: begin
      ist_wait(IST_WAIT_LIMIT, done);
      ist_check_end(4, wait_command, ist_recorded_words);
    end
    default: begin
      ist_wait(IST_WAIT_LIMIT, done);
      reg_expect("IST_STATUS", reg_put("IST_STATUS.done", 1) | reg_put("IST_STATUS.error", 2));
      reg_write("IRQ_STATUS", reg_put("IRQ_STATUS.ist_done", 1));
    end
  endcase
  reg_read("BIST_STATUS", word, 0);
  if (reg_get(word, "BIST_STATUS.busy") != 1) begin
    tb_error($sformatf("%s: the March was over when the sequence ended", step));
  end
  fbm_finish_together(3'b001);
  total = fbm_model_total(3'b001);
  fbm_expect_writer(total, 0, 1'b0, 1'b0, 1'b1, step);
  fbm_clear_got();
  fbm_read_buffer(fbm_base, total);
  void'(fbm_compare(3'b001, 1'b1));
  fbm_check_bursts(total);
  fbm_expect_status(total, 0, step);
endtask

task automatic test_fbm_mem_preempt(); /*verilator no_inline_task*/
  bira_init();
  fbm_axi_prepare(16, 70);
  plan_enable[2] = 1'b1;
  mem_fault(2, FAULT_IO, 0, 6, 1);
  repair_configure(0);
  fbm_writer(32'h0008_0000, 256, 1'b1);
  fbm_mem_sequence(FBM_END_TIMEOUT);
  fbm_mem_sequence(FBM_END_PREEMPT);
  fbm_mem_sequence(FBM_END_WRITE_ERROR);
  tap_ir(IR_BYPASS);
  ist_finish_checks();
endtask

// KEY-ON PROGRAM
// The writer is enabled, and a program starts two diagnosed controllers whose
// last reads fail in several memories, waits for them and ends. Write
// responses are slow, so the last entries are still in flight at the end of
// the March. Every entry must be in the buffer when the run is done.
task automatic test_fbm_keyon(); /*verilator no_inline_task*/
  seg_array_t wvalues;
  logic [31:0] word;
  int end_command;
  int total;
  bit done;
  int memories[$] = '{0, 2, 5, 16, 21};
  longint first;
  longint last;
  longint last_access = 0;
  longint last_burst = 0;
  bira_init();
  fbm_axi_prepare(16, 70);
  u_axi_mem.write_latency_max = 40;
  foreach (memories[i]) begin
    plan_enable[memories[i]] = 1'b1;
    fbm_stuck_last(memories[i], i + 1);
  end
  mem_fault(2, FAULT_STUCK, 4, 13, 1);
  repair_configure(0);
  repair_configure(2);
  fbm_writer(32'h000B_0000, 64, 1'b1);
  fbm_config_write(3'b101, FBM_MEMORY, 0);

  tap_ir(IR_BYPASS);
  ist_program_reset();
  void'(ist_put_open('{ctrl_status_slot(0), ctrl_status_slot(2)}, 1'b0));
  wvalues = zero_values();
  wvalues[ctrl_status_slot(0)] = 1024'(1) << CTRL_START;
  wvalues[ctrl_status_slot(2)] = 1024'(1) << CTRL_START;
  void'(ist_put_access(wvalues, 1'b0));
  void'(ist_put_wait_done(3'b101, 200_000));
  end_command = ist_put_end();
  repair_sync();
  fbm_predict(0);
  fbm_predict(2);
  ist_load(32'h000C_0000, 32'h000D_0000);
  ist_start();
  ist_wait(IST_WAIT_LIMIT, done);

  // software reads the buffer at once
  total = fbm_model_total(3'b101);
  reg_read("FBM_WRITTEN", word);
  if (reg_get(word, "FBM_WRITTEN.entries") != total) begin
    tb_error($sformatf("FBM_WRITTEN %0d when the program is done, %0d entries planned",
                       reg_get(word, "FBM_WRITTEN.entries"), total));
  end
  fbm_read_buffer(fbm_base, total);
  void'(fbm_compare(3'b101, 1'b1));
  ist_check_end(0, end_command, 0);

  // the case needs an entry still in flight after the last macro access
  foreach (memories[i]) begin
    fbm_span(memories[i], first, last);
    if (last > last_access) last_access = last;
  end
  foreach (u_axi_mem.write_log[i]) begin
    if (u_axi_mem.in_buffer(u_axi_mem.write_log[i].addr, u_axi_mem.write_log[i].len)) begin
      last_burst = u_axi_mem.write_log[i].cycle;
    end
  end
  $display("last entry burst %0d cycles after the last macro access", last_burst - last_access);
  if (last_burst <= last_access) tb_error("no entry was in flight at the end of the March");
  fbm_finish_together(3'b101);
  fbm_expect_writer(total, 0, 1'b0, 1'b0, 1'b1, "after the program");
  ist_finish_checks();
endtask

// LIMIT
// Controllers 1 and 2 start together and fail on every r0 read in the same
// cycles, so the limit is reached in the cycle of a take. Then the count runs
// on into a second March, and limit 0 gives every entry.
task automatic fbm_limit_run(input int limit, input bit configure, input int expected[MEMORIES],
                             input int uploaded, input int dropped, input string step); /*verilator no_inline_task*/
  longint cycle[2];
  bit write;
  logic [13:0] addr;
  logic [63:0] wdata;
  if (configure) fbm_config_write(3'b110, FBM_PINS, limit);
  fbm_pins_begin();
  fbm_start_together(3'b110);
  fbm_finish_together(3'b110);
  fbm_pins_end(1'b1);
  void'(fbm_compare(3'b110, limit == 0));
  for (int m = 0; m < MEMORIES; m++) begin
    if (expected[m] >= 0 && fbm_entries[m].size() != expected[m]) begin
      tb_error($sformatf("%s: memory %0d has %0d entries, expected %0d", step, m,
                         fbm_entries[m].size(), expected[m]));
    end
  end
  fbm_expect_status(uploaded, dropped, step);

  // the first r0 read of element 1 is access N of each memory
  mem_model_access(8, 32, cycle[0], write, addr, wdata);
  mem_model_access(16, 32, cycle[1], write, addr, wdata);
  if (cycle[0] != cycle[1]) begin
    tb_error($sformatf("%s: the first failing reads are in cycles %0d and %0d", step, cycle[0],
                       cycle[1]));
  end
endtask

task automatic test_fbm_limit(); /*verilator no_inline_task*/
  int expected[MEMORIES];
  int total;
  longint first;
  longint last;
  longint quiet[2];
  longint span[2];
  bira_init();
  plan_enable[8] = 1'b1;
  plan_enable[16] = 1'b1;
  mem_fault(8, FAULT_IO, 0, 0, 1);
  mem_fault(16, FAULT_IO, 0, 0, 1);
  repair_configure(1);
  repair_configure(2);
  if (march_run(1) < 0 || march_run(2) < 0) tb_error("March simulator refused a run");
  total = fbm_model_total(3'b110);

  // without diagnosis, for the run time of reads past the limit
  fbm_start_together(3'b110);
  fbm_finish_together(3'b110);
  fbm_span(8, first, last);
  quiet[0] = last - first;
  fbm_span(16, first, last);
  quiet[1] = last - first;

  foreach (expected[m]) expected[m] = 0;
  expected[8] = 1;
  fbm_limit_run(1, 1'b1, expected, 1, total - 1, "limit 1");
  expected[16] = 1;
  fbm_limit_run(2, 1'b1, expected, 2, total - 2, "limit 2");
  expected[8]  = 0;
  expected[16] = 0;
  fbm_limit_run(2, 1'b0, expected, 2, 2 * total - 2, "limit 2, second March");
  fbm_span(8, first, last);
  span[0] = last - first;
  fbm_span(16, first, last);
  span[1] = last - first;
  if (span[0] != quiet[0] || span[1] != quiet[1]) begin
    tb_error($sformatf("runs past the limit took %0d and %0d cycles, %0d and %0d without diagnosis",
                       span[0], span[1], quiet[0], quiet[1]));
  end
  expected[8]  = march_entry_count(8);
  expected[16] = march_entry_count(16);
  fbm_limit_run(0, 1'b1, expected, total, 0, "limit 0");
endtask

// RESETS
// i_trst_n in mid-upload changes nothing. i_rst_n cuts the entry off, and
// the unit, the writer's registers and the pins are back at reset from the
// first cycle after it. The writer then counts the next March's entries from
// 0, dropped while disabled and written once enabled.
task automatic test_fbm_resets(); /*verilator no_inline_task*/
  logic [31:0] word;
  logic [1023:0] status;
  int words_after;
  int writes;
  int total;
  bira_init();
  plan_enable[2] = 1'b1;
  mem_fault(2, FAULT_IO, 0, 6, 1);
  repair_configure(0);

  // TRST
  fbm_config_write(3'b001, FBM_PINS, 0);
  fbm_pins_begin();
  fbm_start_together(3'b001);
  fbm_wait_pin_words(8 * 10 + 3);
  tap_trst(3);
  tap_rise_next();
  fbm_read_status(status);
  if (fbm_uploaded(status) < 10 || fbm_uploaded(status) >= fbm_model_total(3'b001)) begin
    tb_error($sformatf("status right after TRST: uploaded %0d", fbm_uploaded(status)));
  end
  fbm_finish_together(3'b001);
  fbm_pins_end(1'b1);
  void'(fbm_compare(3'b001, 1'b1));
  fbm_expect_status(fbm_model_total(3'b001), 0, "TRST in mid-upload");

  // system reset on the pins
  fbm_config_write(3'b001, FBM_PINS, 0);
  fbm_pins_begin();
  fbm_start_together(3'b001);
  fbm_wait_pin_words(8 * 12 + 5);
  sys_reset(5);
  fbm_pins_end(1'b0);
  reg_expect("FBM_STATUS", reg_put("FBM_STATUS.empty", 1));
  words_after = 0;
  repeat (200) begin
    @(posedge clk);
    if (o_tbus_valid !== 1'b0) words_after++;
  end
  if (words_after != 0) tb_error($sformatf("o_tbus_valid %0d times after the reset", words_after));
  void'(fbm_compare(3'b001, 1'b0));
  fbm_expect_status(0, 0, "after the reset");
  bus_check = 1'b1;

  // system reset while the writer works
  bira_init();
  fbm_axi_prepare();
  plan_enable[2] = 1'b1;
  mem_fault(2, FAULT_IO, 0, 6, 1);
  repair_configure(0);
  fbm_writer(32'h000E_0000, 256, 1'b1);
  fbm_config_write(3'b001, FBM_MEMORY, 0);
  fbm_start_together(3'b001);
  fbm_wait_written(12);
  sys_reset(5);
  reg_expect("FBM_WRITTEN", 0);
  reg_expect("FBM_CTRL", 0);
  reg_expect("FBM_BASE", 0);
  reg_expect("FBM_SIZE", 0);
  reg_expect("FBM_DROPPED", 0);
  reg_expect("FBM_STATUS", reg_put("FBM_STATUS.empty", 1));
  net_chain_locked = 1'b0;
  mem_wait_ready();
  fbm_expect_status(0, 0, "after the reset of the writer");

  // The writer holds no entry after the reset. With FBM_CTRL never written
  // since, it drops every entry of the next March, and once enabled it writes
  // the next ones from the base.
  writes = u_axi_mem.write_log.size();
  bira_init();
  plan_enable[2] = 1'b1;
  mem_fault(2, FAULT_IO, 0, 6, 1);
  repair_configure(0);
  fbm_config_write(3'b001, FBM_MEMORY, 0);
  fbm_count_run(3'b001, total);
  fbm_expect_writer(0, total, 1'b0, 1'b0, 1'b0, "first March after the reset");
  fbm_expect_status(total, 0, "first March after the reset");
  if (u_axi_mem.write_log.size() != writes) tb_error("AXI writes by the writer after the reset");
  fbm_writer(32'h000E_8000, 256, 1'b1);
  fbm_config_write(3'b001, FBM_MEMORY, 0);
  fbm_count_run(3'b001, total);
  fbm_expect_writer(total, 0, 1'b0, 1'b0, 1'b1, "second March after the reset");
  fbm_clear_got();
  fbm_read_buffer(fbm_base, total);
  void'(fbm_compare(3'b001, 1'b1));
  fbm_expect_status(total, 0, "second March after the reset");
  ist_finish_checks();
endtask

// PATH AND BUILDS
// The closed path, then every slot open, which places every SIB and segment,
// then the closed path again, each slot's position checked against the
// specification's slot table.
function automatic int fbm_spec_width(int slot); /*verilator no_inline_task*/
  if (slot == 0) return 35;
  if (slot <= 16) return slot % 2 == 1 ? 46 : 37;
  if (slot < 77) begin
    case ((slot - 17) % 20)
      0: return 277;
      1: return 16;
      2: return 4;
      3: return 96;
      default: return (slot - 17) % 2 == 0 ? 5 : 2;
    endcase
  end
  case (slot)
    77: return 1;
    78: return 46;
`ifdef DEFAULT_TABLE
    79: return 832;
`else
    79: return 460;
`endif
    80: return LBIST_EN ? 80 : 0;
    81: return LBIST_EN ? 29 : 0;
    82: return LBIST_EN ? 256 : 0;
    83: return FBM_EN ? 20 : 0;
    84: return FBM_EN ? 33 : 0;
    85: return SCHED_EN ? 138 : 0;
    86: return SCHED_EN ? 22 : 0;
    87: return BUS_SEGMENTS == 2 ? 33 : 0;
    default: return 0;
  endcase
endfunction

task automatic test_fbm_path(); /*verilator no_inline_task*/
  int slots[$];
  int position;
  logic [31:0] word;
  logic slverr;

  mem_wait_ready();
  net_close();
  if (net_path_length() != NUM_SLOTS) tb_error($sformatf("closed path %0d", net_path_length()));
  for (int s = 0; s < NUM_SLOTS; s++) slots.push_back(s);
  net_open(slots);
  position = 0;
  for (int s = 0; s < NUM_SLOTS; s++) begin
    if (net_sib_position(s) != position) begin
      tb_error($sformatf("slot %0d at %0d, the slot table gives %0d", s, net_sib_position(s),
                         position));
    end
    position += 1 + fbm_spec_width(s);
  end
  if (net_path_length() != position) begin
    tb_error($sformatf("open path %0d bits, the slot table gives %0d", net_path_length(), position));
  end
  $display("open path %0d bits, slot 83 at %0d, 84 at %0d, 85 at %0d", net_path_length(),
           net_sib_position(FBM_CONFIG_SLOT), net_sib_position(FBM_STATUS_SLOT),
           net_sib_position(SCHED_CONFIG_SLOT));
  net_close();
  net_close();

  apb_read(reg_addr("BUILD"), word, slverr);
  if (word[7:0] !== {BUS_SEGMENTS == 2, SCHED_EN, FBM_EN, AUTH_EN, LBIST_EN, COMPARE_EN, BIRA_EN,
                     IST_EN} ||
      slverr !== 1'b0) begin
    tb_error($sformatf("BUILD %h", word));
  end
  reg_expect("FBM_STATUS", reg_put("FBM_STATUS.empty", 1));
endtask

// Without the unit its slots never open, failing reads give records only, the
// pins carry the returned stream and the writer's registers see no entry.
task automatic test_fbm_off(); /*verilator no_inline_task*/
  int slots[$];
  bira_init();
  slots.push_back(FBM_CONFIG_SLOT);
  slots.push_back(FBM_STATUS_SLOT);
  mem_open(slots);
  slots.delete();
  mem_open(slots);
  if (IST_EN) begin
    fbm_axi_prepare();
    fbm_writer(32'h000F_0000, 64, 1'b1);
  end
  plan_enable[9] = 1'b1;
  plan_enable[13] = 1'b1;
  plan_latency2[13] = 1'b1;
  fbm_stuck_cells(9, 1, 3);
  mem_fault(13, FAULT_IO, 0, 2, 0);
  mem_configure(1);
  mem_run(1, 1'b0);
  reg_expect("BUILD", 0, 0, reg_put("BUILD.fbm_en", 1));
  reg_expect("FBM_WRITTEN", 0);
  reg_expect("FBM_DROPPED", 0);
  reg_expect("FBM_STATUS", reg_put("FBM_STATUS.empty", 1));
  if (u_axi_mem.write_log.size() != 0) tb_error("AXI writes without the unit");
endtask

// DEFAULT TABLE
// Rows above 255 and failing bits above 31 reach the upper fields of the
// entry only with the default table. A short algorithm keeps the runs of 4K
// words short, on the pins and then into the buffer.
task automatic test_fbm_default_table(); /*verilator no_inline_task*/
  int total;
  bira_init();
  plan_enable[8] = 1'b1;
  plan_enable[9] = 1'b1;
  plan_element[1][0] = element_value(1'b0, '{OP_W1});
  plan_element[1][1] = element_value(1'b1, '{OP_R1, OP_W0});
  plan_element[1][2] = element_value(1'b0, '{OP_R0});
  plan_last[1] = 2;
  mem_fault(8, FAULT_STUCK, 1023, 63 * 4 + 3, 0);
  mem_fault(8, FAULT_STUCK, 517, 40 * 4 + 1, 1);
  mem_fault(8, FAULT_STUCK, 517, 33 * 4 + 1, 1);
  mem_fault(9, FAULT_STUCK, 3, 0, 1);
  mem_fault(9, FAULT_STUCK, 800, 47 * 4 + 2, 0);
  repair_configure(1);

  fbm_config_write(3'b010, FBM_PINS, 0);
  fbm_pins_begin();
  fbm_start_together(3'b010);
  fbm_finish_together(3'b010);
  fbm_pins_end(1'b1);
  total = fbm_compare(3'b010, 1'b1);
  fbm_expect_status(total, 0, "on the pins");
  bus_check = 1'b1;

  if (IST_EN) begin
    fbm_axi_prepare();
    fbm_writer(32'h0011_0000, 64, 1'b1);
    fbm_config_write(3'b010, FBM_MEMORY, 0);
    fbm_start_together(3'b010);
    fbm_finish_together(3'b010);
    fbm_expect_writer(total, 0, 1'b0, 1'b0, 1'b1, "into the buffer");
    fbm_clear_got();
    fbm_read_buffer(fbm_base, total);
    void'(fbm_compare(3'b010, 1'b1));
    fbm_expect_status(total, 0, "into the buffer");
    ist_finish_checks();
  end
  test_fbm_path();
endtask

// COUNTS AT THEIR LIMIT
// Every count saturates at 65,535. Element 0 writes 0 and elements 1 to 15
// read it back six times, so that with I/O 0 stuck at 1 every read fails, one
// a cycle in each controller. Each controller tests 256 words one memory after
// the other, which gives 23,040 failing reads a controller and 69,120 a March.
localparam int FBM_COUNT_MAX = 65_535;

task automatic fbm_failing_plan(input int c); /*verilator no_inline_task*/
  plan_element[c][0] = element_value(1'b0, '{OP_W0});
  for (int e = 1; e < 16; e++) begin
    plan_element[c][e] = element_value(1'(e % 2), '{OP_R0, OP_R0, OP_R0, OP_R0, OP_R0, OP_R0});
  end
  plan_last[c] = 15;
endtask

// Writes the controllers in mask, their FIFOs for analysis and their collars
// in one scan, and sets the March simulator to match.
task automatic fbm_configure_together(input int mask); /*verilator no_inline_task*/
  int slots[$];
  int none[$];
  seg_array_t wvalues;
  seg_array_t rvalues;
  for (int c = 0; c < CONTROLLERS; c++) begin
    if (!mask[c]) continue;
    slots.push_back(ctrl_config_slot(c));
    slots.push_back(fifo_config_slot(c));
    for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
      slots.push_back(collar_config_slot(SLOTS_PER_CONTROLLER * c + j));
    end
  end
  mem_open(slots);
  wvalues = net_shift_back_values();
  for (int c = 0; c < CONTROLLERS; c++) begin
    if (!mask[c]) continue;
    wvalues[ctrl_config_slot(c)] = ctrl_config_value(c);
    wvalues[fifo_config_slot(c)] = '0;
    for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
      int m = SLOTS_PER_CONTROLLER * c + j;
      wvalues[collar_config_slot(m)] = collar_config_value(m);
    end
  end
  mem_rw_all(wvalues, rvalues);
  mem_open(none);

  for (int c = 0; c < CONTROLLERS; c++) begin
    if (!mask[c]) continue;
    for (int e = 0; e < 16; e++) march_set_element(c, e, plan_element[c][e]);
    march_set_control(c, plan_last[c], plan_background[c], int'(plan_fast_row[c]),
                      plan_xor_mask[c]);
    for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
      int m = SLOTS_PER_CONTROLLER * c + j;
      march_set_collar(m, int'(plan_enable[m]), plan_group[m]);
      mem_model_latency(m, plan_latency2[m] ? 2 : 1);
    end
  end
endtask

// Memories 6 and 7 of controller 0 and every memory of controllers 1 and 2
task automatic fbm_failing_setup(); /*verilator no_inline_task*/
  bira_init();
  for (int m = 6; m < MEMORIES; m++) begin
    plan_enable[m] = 1'b1;
    plan_group[m]  = m % SLOTS_PER_CONTROLLER;
    mem_fault(m, FAULT_IO, 0, 0, 1);
  end
  for (int c = 0; c < CONTROLLERS; c++) fbm_failing_plan(c);
  fbm_configure_together(3'b111);
endtask

// Controller 2 back to March C- on memory 16 alone, 96 failing reads
task automatic fbm_short_setup(); /*verilator no_inline_task*/
  logic [1023:0] march = march_c_minus();
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) plan_enable[2*SLOTS_PER_CONTROLLER+j] = 1'b0;
  plan_enable[16] = 1'b1;
  plan_group[16] = 0;
  for (int e = 0; e < 16; e++) plan_element[2][e] = int'(march[16*e+:16]);
  plan_last[2] = 5;
  fbm_configure_together(3'b100);
endtask

// Polls BIST_STATUS until every controller in mask and its analysis are
// idle. The accesses and the analysis results are left to the other tests.
task automatic fbm_wait_idle(input int mask, input int limit = 200_000); /*verilator no_inline_task*/
  logic [31:0] word;
  longint give_up = bus_cycle + limit;
  for (int c = 0; c < CONTROLLERS; c++) begin
    if (!mask[c]) continue;
    do begin
      wait_cycles(20);
      reg_read("BIST_STATUS", word, c);
    end while ((reg_get(word, "BIST_STATUS.busy") != 0 ||
                reg_get(word, "BIST_STATUS.analysis_busy") != 0) && bus_cycle < give_up);
  end
  if (bus_cycle >= give_up) tb_error("a diagnosed controller or its analysis stays busy");
  net_chain_locked = 1'b0;
endtask

// Runs the controllers in mask together and returns their failing reads.
task automatic fbm_count_run(input int mask, output int reads,
                             input int limit = 200_000); /*verilator no_inline_task*/
  fbm_start_together(mask);
  fbm_wait_idle(mask, limit);
  reads = fbm_model_total(mask);
endtask

// TRST and Test-Logic-Reset leave the counts alone.
task automatic fbm_tap_resets(); /*verilator no_inline_task*/
  tap_trst(3);
  tap_rise_next();
  tap_reset();
endtask

// Limit 1 with three controllers failing at once drops up to three reads a
// cycle. The one entry goes to controller 1, whose first failing read ties
// with controller 2's and comes before controller 0's.
task automatic test_fbm_count_dropped(); /*verilator no_inline_task*/
  int reads;
  int total;
  longint cycle[2];
  bit write;
  logic [13:0] addr;
  logic [63:0] wdata;
  fbm_failing_setup();
  fbm_config_write(3'b111, FBM_PINS, 1);
  fbm_pins_begin();
  fbm_count_run(3'b111, reads);
  fbm_pins_end(1'b1);
  $display("%0d failing reads, %0d past the limit", reads, reads - 1);
  if (reads - 1 <= FBM_COUNT_MAX) tb_error("too few failing reads to saturate dropped");
  mem_model_access(8, 32, cycle[0], write, addr, wdata);
  mem_model_access(16, 32, cycle[1], write, addr, wdata);
  if (cycle[0] != cycle[1]) begin
    tb_error($sformatf("first failing reads of controllers 1 and 2 in cycles %0d and %0d",
                       cycle[0], cycle[1]));
  end
  total = fbm_compare(3'b111, 1'b0);
  if (total != 1 || fbm_entries[8].size() != 1) begin
    tb_error($sformatf("%0d entries, %0d of memory 8, expected its first alone", total,
                       fbm_entries[8].size()));
  end
  fbm_expect_status(1, FBM_COUNT_MAX, "dropped saturated");

  // the count stays at its limit in a second March
  fbm_short_setup();
  fbm_pins_begin();
  fbm_count_run(3'b100, reads);
  fbm_pins_end(1'b1);
  if (fbm_compare(3'b100, 1'b0) != 0) tb_error("an entry past the limit");
  fbm_expect_status(1, FBM_COUNT_MAX, "second March past the limit");
  fbm_tap_resets();
  reg_write("FBM_CTRL", reg_put("FBM_CTRL.enable", 1));
  reg_write("FBM_CTRL", 0);
  fbm_expect_status(1, FBM_COUNT_MAX, "TRST, Test-Logic-Reset and FBM_CTRL writes");
  bus_check = 1'b1;

  // the configuration write clears both counts and the limit's count
  fbm_config_write(3'b100, FBM_PINS, 2);
  fbm_pins_begin();
  fbm_count_run(3'b100, reads);
  fbm_pins_end(1'b1);
  if (fbm_compare(3'b100, 1'b0) != 2) tb_error("not two entries after the configuration write");
  fbm_expect_status(2, reads - 2, "after the configuration write");
  bus_check = 1'b1;
endtask

// Limit 0 and the memory target with the writer disabled, which takes every
// entry at once, saturate uploaded and FBM_DROPPED together. A configuration
// write clears uploaded alone, and a write of FBM_CTRL with bit 0 set clears
// FBM_DROPPED alone.
task automatic test_fbm_count_uploaded(); /*verilator no_inline_task*/
  int reads;
  fbm_failing_setup();
  fbm_axi_prepare();
  fbm_config_write(3'b111, FBM_MEMORY, 0);
  fbm_count_run(3'b111, reads);
  $display("%0d failing reads into the disabled writer", reads);
  if (reads <= FBM_COUNT_MAX) tb_error("too few failing reads to saturate uploaded");
  fbm_expect_status(FBM_COUNT_MAX, 0, "uploaded saturated");
  fbm_expect_writer(0, FBM_COUNT_MAX, 1'b0, 1'b0, 1'b0, "FBM_DROPPED saturated");

  // both stay at their limit
  fbm_short_setup();
  fbm_count_run(3'b100, reads);
  fbm_tap_resets();
  reg_write("FBM_CTRL", 0);
  fbm_expect_status(FBM_COUNT_MAX, 0, "second March, TRST and FBM_CTRL written with 0");
  fbm_expect_writer(0, FBM_COUNT_MAX, 1'b0, 1'b0, 1'b0,
                    "second March, TRST and FBM_CTRL written with 0");
  if (u_axi_mem.write_log.size() != 0) tb_error("AXI writes with the writer disabled");

  // each clearing rule touches its own count only
  fbm_config_write(3'b100, FBM_MEMORY, 0);
  fbm_expect_writer(0, FBM_COUNT_MAX, 1'b0, 1'b0, 1'b0, "after the configuration write");
  reg_write("FBM_CTRL", reg_put("FBM_CTRL.enable", 1));
  fbm_expect_writer(0, 0, 1'b0, 1'b0, 1'b1, "after FBM_CTRL bit 0");
  fbm_expect_status(0, 0, "after FBM_CTRL bit 0");

  // a short March then counts from 0 and writes from the base
  fbm_writer(32'h0015_0000, 256, 1'b1);
  fbm_count_run(3'b100, reads);
  fbm_expect_writer(reads, 0, 1'b0, 1'b0, 1'b1, "short March after the clears");
  fbm_clear_got();
  fbm_read_buffer(fbm_base, reads);
  void'(fbm_compare(3'b100, 1'b1));
  fbm_check_bursts(reads);
  fbm_expect_status(reads, 0, "short March after the clears");
  ist_finish_checks();
endtask

// Limit 65,535 over two Marches puts uploaded, dropped and FBM_DROPPED at
// 65,535 together, and a system reset clears all three with the
// configuration and the writer's registers.
task automatic test_fbm_count_reset(); /*verilator no_inline_task*/
  int reads[2];
  int none[$];
  logic [1023:0] config_value;
  fbm_failing_setup();
  fbm_axi_prepare();
  fbm_config_write(3'b111, FBM_MEMORY, FBM_COUNT_MAX);
  fbm_count_run(3'b111, reads[0]);
  fbm_count_run(3'b111, reads[1]);
  $display("%0d and %0d failing reads", reads[0], reads[1]);
  if (reads[0] <= FBM_COUNT_MAX || reads[0] + reads[1] - FBM_COUNT_MAX <= FBM_COUNT_MAX) begin
    tb_error("too few failing reads to reach every limit");
  end
  fbm_expect_status(FBM_COUNT_MAX, FBM_COUNT_MAX, "every count at its limit");
  fbm_expect_writer(0, FBM_COUNT_MAX, 1'b0, 1'b0, 1'b0, "every count at its limit");

  sys_reset(5);
  net_chain_locked = 1'b0;
  reg_expect("FBM_CTRL", 0);
  reg_expect("FBM_BASE", 0);
  reg_expect("FBM_SIZE", 0);
  reg_expect("FBM_WRITTEN", 0);
  reg_expect("FBM_DROPPED", 0);
  reg_expect("FBM_STATUS", reg_put("FBM_STATUS.empty", 1));
  mem_wait_ready();
  fbm_expect_status(0, 0, "after the reset");
  mem_open('{FBM_CONFIG_SLOT});
  mem_seg_read(FBM_CONFIG_SLOT, config_value);
  mem_open(none);
  if (config_value[19:0] !== '0) begin
    tb_error($sformatf("configuration %h after the reset", config_value[19:0]));
  end
  if (u_axi_mem.write_log.size() != 0) tb_error("AXI writes with the writer disabled");
  ist_finish_checks();
endtask

// FBM_WRITTEN at its limit, a buffer of 65,535 entries, takes about eight
// cycles an entry, so it runs in the long list. A 4K-word memory of the
// default table with three elements of six reads gives 73,728 failing reads.
// After a write of FBM_CTRL with bit 0 set, three stuck cells of memory 16
// give nine entries from the base.
task automatic test_fbm_count_written(); /*verilator no_inline_task*/
  int reads;
  longint start;
  bira_init();
  fbm_axi_prepare();
  u_axi_mem.set_fixed(4);
  plan_enable[8] = 1'b1;
  mem_fault(8, FAULT_IO, 0, 0, 1);
  plan_element[1][0] = element_value(1'b0, '{OP_W0});
  for (int e = 1; e < 4; e++) begin
    plan_element[1][e] = element_value(1'(e % 2), '{OP_R0, OP_R0, OP_R0, OP_R0, OP_R0, OP_R0});
  end
  plan_last[1] = 3;
  repair_configure(1);
  plan_enable[16] = 1'b1;
  fbm_stuck_cells(16, 0, 3);
  repair_configure(2);
  fbm_writer(32'h0100_0000, FBM_COUNT_MAX, 1'b1);
  fbm_config_write(3'b010, FBM_MEMORY, 0);
  start = bus_cycle;
  fbm_count_run(3'b010, reads, 1_000_000);
  $display("%0d failing reads into a buffer of %0d entries in %0d cycles", reads, FBM_COUNT_MAX,
           bus_cycle - start);
  if (reads <= FBM_COUNT_MAX) tb_error("too few failing reads to fill the buffer");
  fbm_expect_writer(FBM_COUNT_MAX, reads - FBM_COUNT_MAX, 1'b1, 1'b0, 1'b1, "buffer full");
  fbm_expect_status(FBM_COUNT_MAX, 0, "buffer full");
  fbm_clear_got();
  fbm_read_buffer(fbm_base, FBM_COUNT_MAX);
  void'(fbm_compare(3'b010, 1'b0));
  fbm_check_bursts(FBM_COUNT_MAX);

  // bit 0 clears the count, and the next entries go to the base again
  u_axi_mem.forget_words(fbm_base, 4 * 16);
  u_axi_mem.buffer_bursts = 0;
  u_axi_mem.write_log.delete();
  reg_write("FBM_CTRL", reg_put("FBM_CTRL.enable", 1));
  fbm_expect_writer(0, 0, 1'b0, 1'b0, 1'b1, "after FBM_CTRL bit 0");
  fbm_config_write(3'b100, FBM_MEMORY, 0);
  fbm_count_run(3'b100, reads);
  fbm_expect_writer(reads, 0, 1'b0, 1'b0, 1'b1, "after the clear");
  fbm_clear_got();
  fbm_read_buffer(fbm_base, reads);
  void'(fbm_compare(3'b100, 1'b1));
  fbm_check_bursts(reads);
  ist_finish_checks();
endtask

// WRITE CHANNEL
// A diagnosed March writes its entries while a sequence writes the results of
// many short recorded scans, so that entry bursts queue behind result bursts
// and their responses. FBM_WRITTEN is polled throughout.
localparam int FBM_CHANNEL_SCANS = 40;
localparam int FBM_CHANNEL_SHARED = 8;  // result bursts among the entry bursts, at least

task automatic fbm_channel_run(input int aw_percent, input int w_percent, input int b_percent,
                               input int latency_max, input string step); /*verilator no_inline_task*/
  seg_array_t wvalues;
  seg_array_t rvalues;
  logic [31:0] word;
  logic [31:0] status;
  int none[$];
  int end_command;
  int total;
  int shared;
  longint first_entry;
  longint last_entry;
  longint give_up;
  bit done;

  fbm_axi_prepare();
  u_axi_mem.aw_ready_percent = aw_percent;
  u_axi_mem.w_ready_percent = w_percent;
  u_axi_mem.b_valid_percent = b_percent;
  u_axi_mem.write_latency_max = latency_max;
  fbm_writer(32'h0012_0000, 512, 1'b1);
  fbm_entry_okay_cycle.delete();
  fbm_config_write(3'b001, FBM_MEMORY, 0);

  ist_program_reset();
  void'(ist_put_open('{ctrl_status_slot(0)}, 1'b0));
  wvalues = zero_values();
  wvalues[ctrl_status_slot(0)] = 1024'(1) << CTRL_START;
  void'(ist_put_access(wvalues, 1'b0));
  void'(ist_put_open(none, 1'b1));
  repeat (FBM_CHANNEL_SCANS) void'(ist_put_access(zero_values(), 1'b1));
  void'(ist_put_wait_done(1, 200_000));
  end_command = ist_put_end();
  tap_ir(IR_BYPASS);
  repair_sync();
  fbm_predict(0);
  ist_load(32'h0013_0000, 32'h0014_0000);
  ist_start();

  // FBM_WRITTEN against the responses until the sequence is done
  done = 1'b0;
  give_up = bus_cycle + IST_WAIT_LIMIT;
  while (!done && bus_cycle < give_up) begin
    reg_read("FBM_WRITTEN", word);
    fbm_check_written(int'(reg_get(word, "FBM_WRITTEN.entries")), apb_done_cycle, step);
    reg_read("IST_STATUS", status);
    done = reg_get(status, "IST_STATUS.busy") == 0 && reg_get(status, "IST_STATUS.done") == 1;
  end
  if (!done) tb_error($sformatf("%s: sequencer not done", step));
  ist_check_end(0, end_command, ist_recorded_words);
  foreach (ist_scans[i]) ist_scan_values(i, rvalues);

  fbm_wait_idle(3'b001);
  total = fbm_model_total(3'b001);
  fbm_expect_writer(total, 0, 1'b0, 1'b0, 1'b1, step);
  if (fbm_entry_okay_cycle.size() != total) begin
    tb_error($sformatf("%s: %0d OKAY responses to entry bursts, %0d entries", step,
                       fbm_entry_okay_cycle.size(), total));
  end
  fbm_clear_got();
  fbm_read_buffer(fbm_base, total);
  void'(fbm_compare(3'b001, 1'b1));
  fbm_check_bursts(total);
  fbm_expect_status(total, 0, step);

  // the case needs result bursts among the entry bursts
  first_entry = -1;
  last_entry = -1;
  foreach (u_axi_mem.write_log[i]) begin
    if (!u_axi_mem.in_buffer(u_axi_mem.write_log[i].addr, u_axi_mem.write_log[i].len)) continue;
    if (first_entry < 0) first_entry = u_axi_mem.write_log[i].cycle;
    last_entry = u_axi_mem.write_log[i].cycle;
  end
  shared = 0;
  foreach (u_axi_mem.write_log[i]) begin
    if (!u_axi_mem.in_buffer(u_axi_mem.write_log[i].addr, u_axi_mem.write_log[i].len) &&
        u_axi_mem.write_log[i].cycle > first_entry &&
        u_axi_mem.write_log[i].cycle < last_entry) begin
      shared++;
    end
  end
  $display("%s: %0d entries, %0d result bursts among them", step, total, shared);
  if (shared < FBM_CHANNEL_SHARED) begin
    tb_error($sformatf("%s: %0d result bursts among the entries", step, shared));
  end
  ist_finish_checks();
endtask

task automatic test_fbm_mem_channel(); /*verilator no_inline_task*/
  bira_init();
  plan_enable[6] = 1'b1;
  mem_fault(6, FAULT_IO, 0, 3, 1);
  repair_configure(0);
  fbm_channel_run(100, 100, 100, 1, "no wait");
  fbm_channel_run(15, 100, 100, 3, "slow address");
  fbm_channel_run(100, 15, 100, 3, "slow data");
  fbm_channel_run(60, 60, 30, 16, "slow responses");
  tap_ir(IR_BYPASS);
endtask

// RETENTION PAUSES
// Diagnosis across pauses, with analysis. Controller 0 runs a microcode with
// a leading pause, a mid pause, two pauses in a row and a trailing pause, in
// two groups, and controller 1 one with a single mid pause. Stuck cells fail
// reads before and after the pauses, the last read before a pause fails so
// that its entry leaves during the pause, and a retention cell fails only
// because of the pauses in a row. Every entry must be the model's, its
// element index counting the pauses.
task automatic fbm_pause_setup(); /*verilator no_inline_task*/
  bira_init();
  plan_element[0][0] = pause_code(0, 0);
  plan_element[0][1] = element_value(1'b0, '{OP_W0});
  plan_element[0][2] = element_value(1'b0, '{OP_R0, OP_W1});
  plan_element[0][3] = pause_code(4, 2);
  plan_element[0][4] = pause_code(0, 0);
  plan_element[0][5] = element_value(1'b1, '{OP_R1, OP_W0});
  plan_element[0][6] = pause_code(8, 0);
  plan_element[0][7] = element_value(1'b0, '{OP_R0});
  plan_element[0][8] = pause_code(0, 1);
  plan_last[0] = 8;
  for (int m = 0; m < 4; m++) plan_enable[m] = 1'b1;
  plan_enable[6] = 1'b1;
  plan_group[6] = 1;
  plan_latency2[6] = 1'b1;
  mem_fault(0, FAULT_STUCK, 3, 9, 1);
  mem_fault(1, FAULT_STUCK, 6, 20, 0);
  fbm_stuck_last(2, 3);
  // Written 1 in element 2 and read in element 5, at most 253 cycles apart
  // without the pauses and at least 385 with them
  mem_retention(3, 2, 5, 1, 300);
  mem_fault(6, FAULT_STUCK, 5, 17, 1);

  plan_element[1][0] = element_value(1'b1, '{OP_W1});
  plan_element[1][1] = pause_code(15, 0);
  plan_element[1][2] = element_value(1'b0, '{OP_R1, OP_W0, OP_R0});
  plan_last[1] = 2;
  plan_enable[8] = 1'b1;
  plan_enable[9] = 1'b1;
  plan_latency2[9] = spec_read_latency(9) == 2;
  mem_fault(8, FAULT_STUCK, 1, 4, 0);
  mem_fault(9, FAULT_NO_FALL, 2, 7, 0);
  for (int c = 0; c < 2; c++) repair_configure(c);
endtask

// Gaps at the macro ports across the mid pauses of memory m, against the
// model's gaps, which have no hold: exact on the pins, where every entry
// register frees within the pause, and a lower bound with the buffer.
// Adds the number of gaps checked to checked.
task automatic fbm_pause_gaps(input int m, input bit exact, inout int checked); /*verilator no_inline_task*/
  int c;
  int size;
  int earlier;
  int later;
  bit paused;
  longint seen;
  longint expected;
  c = m / SLOTS_PER_CONTROLLER;
  mem_model_log_size(m, size);
  if (size != march_access_count(m)) return;
  for (int i = 0; i + 1 < size; i++) begin
    earlier = march_access_element(m, i);
    later = march_access_element(m, i + 1);
    paused = 1'b0;
    for (int e = earlier + 1; e < later; e++) if (((plan_element[c][e] >> 1) & 7) == 0) paused = 1'b1;
    if (!paused) continue;
    seen = mem_access_cycle(m, i + 1) - mem_access_cycle(m, i);
    expected = march_access_time(m, i + 1) - march_access_time(m, i);
    checked++;
    if (seen != expected && (exact || seen < expected)) begin
      tb_error($sformatf(
               "memory %0d: %0d cycles from the last access of element %0d to the first of element %0d, the model has %0d",
               m,
               seen,
               earlier,
               later,
               expected
               ));
    end
  end
endtask

task automatic fbm_pause_run(input bit target); /*verilator no_inline_task*/
  int mask = 3'b011;
  int total;
  int gaps;
  bit element_seen[CONTROLLERS][16];
  fbm_entry_t entry;

  if (target) fbm_axi_prepare();
  fbm_pause_setup();
  if (target) fbm_writer(32'h0010_0F80, 256, 1'b1);
  fbm_config_write(mask, target, 0);
  if (!target) fbm_pins_begin();
  else fbm_clear_got();
  fbm_start_together(mask);
  fbm_finish_together(mask);
  if (!target) fbm_pins_end(1'b1);
  total = fbm_model_total(mask);
  if (target) begin
    fbm_expect_writer(total, 0, 1'b0, 1'b0, 1'b1, "after the runs");
    fbm_read_buffer(fbm_base, total);
    fbm_check_bursts(total);
  end
  if (fbm_compare(mask, 1'b1) != total) tb_error("entries missing");
  fbm_expect_status(total, 0, "after the runs");

  // the plan fails reads after each kind of pause, the retention cell included
  foreach (element_seen[c, e]) element_seen[c][e] = 1'b0;
  for (int m = 0; m < 2 * SLOTS_PER_CONTROLLER; m++) begin
    for (int i = 0; i < march_entry_count(m); i++) begin
      entry = fbm_model_entry(m, i);
      element_seen[m/SLOTS_PER_CONTROLLER][int'(entry[20:17])] = 1'b1;
    end
  end
  if (!element_seen[0][2] || !element_seen[0][5] || !element_seen[0][7] || !element_seen[1][2]) begin
    tb_error("the model fails no read in some element after a pause");
  end
  if (march_retention_found(3) == 0) tb_error("the model's retention cell never lost its value");

  gaps = 0;
  for (int m = 0; m < 2 * SLOTS_PER_CONTROLLER; m++) begin
    if (plan_enable[m]) fbm_pause_gaps(m, target == FBM_PINS, gaps);
  end
  $display("%0d entries, %0d gaps across pauses checked", total, gaps);
  if (gaps == 0) tb_error("no gap across a pause checked");
  ist_finish_checks();
endtask

task automatic test_fbm_pause_pins(); /*verilator no_inline_task*/
  fbm_pause_run(FBM_PINS);
endtask

task automatic test_fbm_pause_mem(); /*verilator no_inline_task*/
  fbm_pause_run(FBM_MEMORY);
endtask

// DISPATCH
task automatic run_fbm_test(input string name, output bit found); /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "fbm_pins_faults": test_fbm_pins_faults();
    "fbm_pins_bira": test_fbm_pins_bira();
    "fbm_pins_rate": test_fbm_pins_rate();
    "fbm_pins_stream": test_fbm_pins_stream();
    "fbm_random": test_fbm_random();
    "fbm_mem_boundary": test_fbm_mem_boundary();
    "fbm_mem_limits": test_fbm_mem_limits();
    "fbm_mem_lock": test_fbm_mem_lock();
    "fbm_mem_preempt": test_fbm_mem_preempt();
    "fbm_keyon": test_fbm_keyon();
    "fbm_limit": test_fbm_limit();
    "fbm_resets": test_fbm_resets();
    "fbm_path": test_fbm_path();
    "fbm_default_table": test_fbm_default_table();
    "fbm_off": test_fbm_off();
    "fbm_count_dropped": test_fbm_count_dropped();
    "fbm_count_uploaded": test_fbm_count_uploaded();
    "fbm_count_reset": test_fbm_count_reset();
    "fbm_count_written": test_fbm_count_written();
    "fbm_mem_channel": test_fbm_mem_channel();
    "fbm_pause_pins": test_fbm_pause_pins();
    "fbm_pause_mem": test_fbm_pause_mem();
    default: found = 1'b0;
  endcase
endtask
