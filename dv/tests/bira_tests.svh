// Redundancy-analysis tests at the top level, checked against the C engine model.

// FAULT MAPS
// Faults on at most two rows and two I/Os, which the spares can always cover
task automatic bira_random_map(input int m); /*verilator no_inline_task*/
  int rows = 1 << spec_row_bits(m);
  int ios = mem_width(m);
  int mux = 1 << mem_col_bits(m);
  int row_count = $urandom_range(2);
  int io_count = $urandom_range(2);
  int row_lines[$];
  int io_lines[$];
  bit used[int];

  while (row_lines.size() < row_count) begin
    int row = $urandom_range(rows - 1);
    if (!(row inside {row_lines})) row_lines.push_back(row);
  end
  while (io_lines.size() < io_count) begin
    int io = $urandom_range(ios - 1);
    if (!(io inside {io_lines})) io_lines.push_back(io);
  end
  foreach (row_lines[i]) begin
    repeat ($urandom_range(
        4, 1
    )) begin
      int io = $urandom_range(ios - 1);
      int column = $urandom_range(mux - 1);
      int key = (row_lines[i] * 64 + io) * 8 + column;
      if (used.exists(key)) continue;
      used[key] = 1'b1;
      bira_cell(m, row_lines[i], io, column, $urandom_range(1));
    end
  end
  foreach (io_lines[i]) begin
    repeat ($urandom_range(
        4, 1
    )) begin
      int row = $urandom_range(rows - 1);
      int column = $urandom_range(mux - 1);
      int key = (row * 64 + io_lines[i]) * 8 + column;
      if (used.exists(key)) continue;
      used[key] = 1'b1;
      bira_cell(m, row, io_lines[i], column, $urandom_range(1));
    end
  end
endtask

// A read of every address fails: I/O 0 is stuck at 1 and I/O 1 at 0.
task automatic bira_every_read_fails(input int m); /*verilator no_inline_task*/
  mem_fault(m, FAULT_IO, 0, 0, 1);
  mem_fault(m, FAULT_IO, 0, 1, 0);
endtask

function automatic void bira_expect_status(int c, int s, int status); /*verilator no_inline_task*/
  if (bira_result[c][s][1:0] !== 2'(status)) begin
    tb_error($sformatf(
             "memory %0d: status %0d, expected %0d",
             SLOTS_PER_CONTROLLER * c + s,
             bira_result[c][s][1:0],
             status
             ));
  end
endfunction

function automatic void bira_expect_lines(int c, int s, int rows[$], int ios[$]); /*verilator no_inline_task*/
  logic [37:0] solution = bira_solution[c][s];
  int m = SLOTS_PER_CONTROLLER * c + s;
  foreach (rows[i]) begin
    if (!repair_has_row(solution, rows[i])) begin
      tb_error($sformatf(
               "memory %0d: solution %s does not replace row %0d", m, repair_text(solution), rows[i]
               ));
    end
  end
  foreach (ios[i]) begin
    if (!repair_has_io(solution, ios[i])) begin
      tb_error($sformatf(
               "memory %0d: solution %s does not replace I/O %0d", m, repair_text(solution), ios[i]
               ));
    end
  end
  if (repair_spares(solution) != rows.size() + ios.size()) begin
    tb_error($sformatf(
             "memory %0d: solution %s, expected %0d spares",
             m,
             repair_text(
                 solution
             ),
             rows.size() + ios.size()
             ));
  end
endfunction

// TESTS
// Random faults within the spares on two controllers, analysed, repaired
// through the chain and tested again
task automatic test_bira_repair_flow(); /*verilator no_inline_task*/
  int controllers[2] = '{0, 2};
  bira_init();
  foreach (controllers[i]) begin
    for (int s = 0; s < SLOTS_PER_CONTROLLER; s++) begin
      int m = SLOTS_PER_CONTROLLER * controllers[i] + s;
      plan_enable[m] = 1'b1;
      if (s != 3) bira_random_map(m);
    end
    repair_configure(controllers[i]);
  end
  foreach (controllers[i]) bira_run(controllers[i]);
  foreach (controllers[i]) bira_expect_status(controllers[i], 3, STATUS_CLEAN);
  bira_apply_chain();
  foreach (controllers[i]) bira_verify(controllers[i]);
endtask

// Single cells in rows 1 to 4 on four I/Os take the spares in the letters of
// one order. Rows 5 and 6 then fail in the two I/Os of that order's spare
// I/Os, which drops every other order.
task automatic test_bira_orders(); /*verilator no_inline_task*/
  int none[$];
  int ios[4] = '{2, 5, 9, 13};
  logic [37:0] expected[6];
  bira_init();
  for (int order = 0; order < 6; order++) begin
    string letters = order_name(order);
    int rows[$];
    int columns[$];
    plan_enable[order] = 1'b1;
    for (int i = 0; i < 4; i++) begin
      bira_cell(order, i + 1, ios[i]);
      if (letters[i] == "R") rows.push_back(i + 1);
      else columns.push_back(ios[i]);
    end
    for (int r = 5; r < 7; r++) foreach (columns[i]) bira_cell(order, r, columns[i]);
    expected[order] = repair_value_of(3, rows[0], rows[1], 3, columns[0], columns[1]);
  end

  // an I/O failing in every row, and a clean memory
  plan_enable[6] = 1'b1;
  plan_enable[7] = 1'b1;
  mem_fault(6, FAULT_IO, 0, 4, 1);

  repair_configure(0);
  bira_run(0);
  for (int order = 0; order < 6; order++) begin
    bira_expect_winner(0, order, order);
    bira_expect_status(0, order, STATUS_REPAIRED);
    if (bira_solution[0][order] !== expected[order]) begin
      tb_error($sformatf(
               "memory %0d: solution %s, %s gives %s",
               order,
               repair_text(
                   bira_solution[0][order]
               ),
               order_name(
                   order
               ),
               repair_text(
                   expected[order]
               )
               ));
    end
  end
  bira_expect_lines(0, 6, none, '{4});
  bira_expect_status(0, 7, STATUS_CLEAN);
  bira_apply_chain();
  bira_verify(0);
endtask

// Rows forced by too many I/Os, in one record and across records, and I/Os
// failing in more rows than there are spare rows
task automatic test_bira_must_repair(); /*verilator no_inline_task*/
  int none[$];
  bira_init();
  for (int m = 0; m < 8; m++) plan_enable[m] = 1'b1;

  // three I/Os in one word (more), then single cells of one I/O
  bira_cell(0, 3, 1, 2);
  bira_cell(0, 3, 6, 2);
  bira_cell(0, 3, 11, 2);
  bira_cell(0, 7, 4, 1);
  bira_cell(0, 12, 4, 3);
  // three I/Os of one row in three words
  bira_cell(1, 2, 8, 3);
  bira_cell(1, 6, 2, 0);
  bira_cell(1, 6, 7, 1);
  bira_cell(1, 6, 12, 3);
  // one I/O in three rows
  bira_cell(2, 2, 5, 1);
  bira_cell(2, 8, 5, 2);
  bira_cell(2, 13, 5, 3, 0);
  // a stuck I/O and a row with more
  mem_fault(3, FAULT_IO, 0, 10, 0);
  bira_cell(3, 4, 0, 1);
  bira_cell(3, 4, 3, 1);
  bira_cell(3, 4, 15, 1);
  // two rows with more
  bira_cell(4, 1, 0, 0);
  bira_cell(4, 1, 1, 0);
  bira_cell(4, 1, 2, 0);
  bira_cell(4, 6, 7, 3);
  bira_cell(4, 6, 9, 3);
  bira_cell(4, 6, 14, 3);
  // two I/Os failing in every row of a 32-row memory
  mem_fault(6, FAULT_IO, 0, 2, 1);
  mem_fault(6, FAULT_IO, 0, 6, 0);
  // one I/O in five rows, and one row in three words
  for (int r = 10; r < 15; r++) bira_cell(7, r, 3, r % 4);
  bira_cell(7, 20, 1, 0);
  bira_cell(7, 20, 5, 1);
  bira_cell(7, 20, 7, 2);

  repair_configure(0);
  bira_run(0);
  bira_expect_lines(0, 0, '{3}, '{4});
  bira_expect_lines(0, 1, '{6, 2}, none);
  bira_expect_lines(0, 2, none, '{5});
  bira_expect_lines(0, 3, '{4}, '{10});
  bira_expect_lines(0, 4, '{1, 6}, none);
  bira_expect_status(0, 5, STATUS_CLEAN);
  bira_expect_lines(0, 6, none, '{2, 6});
  bira_expect_lines(0, 7, '{20}, '{3});
  bira_apply_chain();
  bira_verify(0);
endtask

// Maps beyond the spares beside repairable ones in the same run
task automatic test_bira_unrepairable(); /*verilator no_inline_task*/
  bira_init();
  for (int m = 0; m < 8; m++) plan_enable[m] = 1'b1;
  // three rows with more
  for (int r = 2; r < 8; r += 2) begin
    bira_cell(1, r, 1, 1);
    bira_cell(1, r, 4, 1);
    bira_cell(1, r, 9, 1);
  end
  // five cells on five rows and five I/Os
  for (int i = 0; i < 5; i++) bira_cell(3, 2 * i + 1, 3 * i, i % 4);
  // three stuck I/Os, two failing in r0 and one in r1 reads
  mem_fault(5, FAULT_IO, 0, 1, 1);
  mem_fault(5, FAULT_IO, 0, 3, 0);
  mem_fault(5, FAULT_IO, 0, 5, 1);
  for (int m = 0; m < 8; m += 2) bira_random_map(m);
  bira_random_map(7);

  repair_configure(0);
  bira_run(0);
  for (int s = 1; s < 6; s += 2) begin
    bira_expect_status(0, s, STATUS_UNREPAIRABLE);
    if (bira_result[0][s][2] !== 1'b0 || bira_solution[0][s] !== '0) begin
      tb_error($sformatf(
               "memory %0d: unrepairable with changed %b and solution %s",
               s,
               bira_result[0][s][2],
               repair_text(
                   bira_solution[0][s]
               )
               ));
    end
  end
  bira_apply_chain();
  bira_verify(0);
  for (int m = 1; m < 6; m += 2) begin
    if (march_record_count(m) == 0) tb_error($sformatf("memory %0d passes unrepaired", m));
  end
endtask

// Shadow values written through the chain before the run
task automatic test_bira_replaced(); /*verilator no_inline_task*/
  bira_init();
  for (int m = 0; m < 8; m++) plan_enable[m] = 1'b1;

  // a stuck I/O, first seen in the replaced row 0
  repair_value[0] = repair_value_of(1, 0, 0, 0, 0, 0);
  mem_fault(0, FAULT_IO, 0, 7, 1);
  // a cell of spare row 0, which serves row 5, and a cell elsewhere
  repair_value[1] = repair_value_of(1, 5, 0, 0, 0, 0);
  bira_cell(1, 16, 9, 1);
  bira_cell(1, 10, 2, 3);
  // a cell of spare I/O 0, which serves I/O 3, forces its row
  repair_value[2] = repair_value_of(0, 0, 0, 1, 3, 0);
  bira_cell(2, 8, 16, 2);
  // the cell where spare row 1 meets spare I/O 1
  repair_value[3] = repair_value_of(2, 0, 12, 2, 0, 6);
  bira_cell(3, 17, 17, 1);
  // more than two I/Os failing in spare row 0
  repair_value[4] = repair_value_of(1, 2, 0, 0, 0, 0);
  bira_cell(4, 8, 0, 3);
  bira_cell(4, 8, 5, 3);
  bira_cell(4, 8, 10, 3);
  // replaced lines and no fault
  repair_value[5] = repair_value_of(1, 3, 0, 1, 4, 0);
  // a replaced row on a memory whose I/O fails in every row
  repair_value[6] = repair_value_of(3, 30, 9, 0, 0, 0);
  mem_fault(6, FAULT_IO, 0, 2, 0);

  bira_write_chain();
  repair_configure(0);
  bira_run(0);
  bira_expect_lines(0, 0, '{0}, '{7});
  bira_expect_lines(0, 1, '{5, 10}, '{9});
  bira_expect_lines(0, 2, '{8}, '{3});
  bira_expect_status(0, 3, STATUS_UNREPAIRABLE);
  bira_expect_status(0, 4, STATUS_UNREPAIRABLE);
  bira_expect_status(0, 5, STATUS_CLEAN);
  if (bira_solution[0][5] !== repair_value[5])
    tb_error("memory 5: clean solution is not its shadow");
  bira_expect_lines(0, 6, '{30, 9}, '{2});
  if (bira_solution[0][1][14:4] != 5) tb_error("memory 1: replaced row left spare row 0");
  bira_apply_chain();
  bira_verify(0);
endtask

// A reset while records are analysed, then a clean analysis
task automatic test_bira_reset_mid(); /*verilator no_inline_task*/
  logic [31:0] word;
  bira_init();
  for (int m = 0; m < 8; m++) begin
    plan_enable[m] = 1'b1;
    bira_every_read_fails(m);
  end
  repair_configure(0);
  repair_start(0);
  wait_cycles(1500);
  reg_read("BIST_STATUS", word, 0);
  if (reg_get(
          word, "BIST_STATUS.busy"
      ) != 1 || reg_get(
          word, "BIST_STATUS.analysis_busy"
      ) != 1) begin
    tb_error($sformatf("BIST_STATUS[0] %h before the reset, expected busy and analysis_busy", word
             ));
  end
  sys_reset(5);

  bira_init();
  for (int c = 0; c < CONTROLLERS; c++) begin
    bira_check(c);
    for (int s = 0; s < SLOTS_PER_CONTROLLER; s++) begin
      if (bira_result[c][s] !== 3'b011) begin
        tb_error(
            $sformatf(
            "memory %0d result %b after the reset", SLOTS_PER_CONTROLLER * c + s, bira_result[c][s]
            ));
      end
    end
  end

  for (int m = 0; m < 8; m++) begin
    plan_enable[m] = 1'b1;
    bira_random_map(m);
  end
  repair_configure(0);
  bira_run(0);
  bira_apply_chain();
  bira_verify(0);
endtask

// Without the engine the FIFOs are fail logs whatever log_only is written
task automatic test_bira_build_off(); /*verilator no_inline_task*/
  logic [1023:0] value;
  int slots[$];
  bira_init();
  if (BIRA_EN) tb_error("this test needs a build with BIRA_EN 0");
  for (int c = 0; c < CONTROLLERS; c++) begin
    bira_check(c);
    for (int s = 0; s < SLOTS_PER_CONTROLLER; s++) begin
      if (bira_result[c][s] !== 3'b011 || bira_solution[c][s] !== '0) begin
        tb_error($sformatf(
                 "memory %0d result %b solution %s",
                 SLOTS_PER_CONTROLLER * c + s,
                 bira_result[c][s],
                 repair_text(
                     bira_solution[c][s]
                 )
                 ));
      end
    end
  end

  for (int m = 0; m < 4; m++) plan_enable[m] = 1'b1;
  bira_cell(1, 3, 2, 1);
  bira_cell(2, 9, 4, 0);
  bira_cell(2, 9, 6, 0);
  bira_cell(2, 9, 8, 0);
  repair_configure(0);
  slots.push_back(fifo_config_slot(0));
  mem_open(slots);
  mem_seg_read(fifo_config_slot(0), value);
  if (value[3:0] !== 4'b0001) tb_error($sformatf("FIFO configuration reads %b", value[3:0]));
  slots.delete();
  mem_open(slots);
  mem_start(0);
  mem_drain(0);
  mem_check_run(0, 1'b0);
  if (got_records[2].size() == 0) tb_error("no record reached the fail log");
  bira_check(0);
  for (int s = 0; s < SLOTS_PER_CONTROLLER; s++) begin
    if (bira_result[0][s] !== 3'b011)
      tb_error($sformatf("memory %0d result %b", s, bira_result[0][s]));
  end
endtask

// Starts a March with analysis and samples the FIFO count over APB until
// the run and its analysis are over
task automatic bira_watch_fifo(input int c, output int largest); /*verilator no_inline_task*/
  logic [31:0] head;
  int samples = 0;
  bit finished = 1'b0;
  largest = 0;
  for (int s = 0; s < SLOTS_PER_CONTROLLER; s++) begin
    if (!plan_enable[SLOTS_PER_CONTROLLER*c+s]) continue;
    bira_tested[c][s] = 1'b1;
    bira_shadow[c][s] = repair_value[SLOTS_PER_CONTROLLER*c+s];
  end
  repair_start(c);
  fork
    begin
      repair_finish(c);
      finished = 1'b1;
    end
    while (!finished) begin
      reg_read("FAILLOG_HEAD", head, c);
      samples++;
      if (int'(reg_get(head, "FAILLOG_HEAD.count")) > largest) begin
        largest = int'(reg_get(head, "FAILLOG_HEAD.count"));
      end
    end
  join
  $display("FIFO %0d: at most %0d records in %0d samples", c, largest, samples);
  if (samples < 100) tb_error($sformatf("only %0d FIFO samples", samples));
  bira_check(c);
endtask

// The FIFO with analysis on: eight collars, then one, failing on every read.
// The engine keeps up with the arbiter, so the FIFO never fills and the
// full-FIFO pause cannot arise. The bound is the largest count seen.
localparam int BIRA_FIFO_LARGEST = 2;

task automatic test_bira_fifo_fill(); /*verilator no_inline_task*/
  int none[$];
  int largest;
  int pauses;
  int spanning;
  bira_init();
  for (int m = 0; m < 8; m++) begin
    plan_enable[m] = 1'b1;
    bira_every_read_fails(m);
  end
  repair_configure(0);
  bira_watch_fifo(0, largest);
  if (largest > BIRA_FIFO_LARGEST) tb_error($sformatf("FIFO 0 held %0d records", largest));
  for (int s = 0; s < SLOTS_PER_CONTROLLER; s++) bira_expect_lines(0, s, none, '{0, 1});

  mem_init();
  plan_enable[0] = 1'b1;
  repair_configure(0);
  bira_run(0);
  pause_take_quiet(0);
  bira_every_read_fails(0);
  repair_configure(0);
  bira_watch_fifo(0, largest);
  if (largest > BIRA_FIFO_LARGEST) tb_error($sformatf("FIFO 0 held %0d records", largest));
  bira_expect_lines(0, 0, none, '{0, 1});
  pause_count(0, 0, 1, pauses, spanning);
  if (pauses != 0) tb_error($sformatf("one failing collar paused its March %0d times", pauses));
endtask

// A second start lands at offsets around the end of a run with analysis,
// one cycle apart. Starts during the run are ignored, those while
// analysis_busy is 1 refused, and later ones taken. Scans of the same path
// take the same time, so the offset between the two Update-DR cycles is the
// offset between the two calls.
localparam int START_IGNORED = 0;
localparam int START_REFUSED = 1;
localparam int START_TAKEN = 2;

task automatic bira_wait_idle(input int c, output logic [31:0] word); /*verilator no_inline_task*/
  int polls = 0;
  do begin
    reg_read("BIST_STATUS", word, c);
    polls++;
  end while ((reg_get(
      word, "BIST_STATUS.busy"
  ) != 0 || reg_get(
      word, "BIST_STATUS.analysis_busy"
  ) != 0) && polls < 5000);
  if (polls >= 5000) tb_error($sformatf("controller %0d stays busy", c));
endtask

task automatic test_bira_start_refused(); /*verilator no_inline_task*/
  int slots[$];
  logic [1023:0] status;
  logic [31:0] word;
  longint call;
  longint first;
  longint last;
  longint span;
  int window = 0;
  int busy_samples = 0;
  int idle_samples = 0;
  longint cycles[$];
  int run_accesses;
  int outcome;
  int previous = START_IGNORED;
  int counts[3] = '{0, 0, 0};

  bira_init();
  for (int m = 0; m < 8; m++) plan_enable[m] = 1'b1;
  // the last read of the run fails on memories 6 and 7 (row 31, column 3)
  for (int m = 6; m < 8; m++) begin
    bira_cell(m, 31, 0, 3);
    bira_cell(m, 31, 5, 3);
  end
  repair_configure(0);
  if (march_run(0) < 0) tb_error("March simulator refused controller 0's run");
  run_accesses = march_access_count(6);
  slots.push_back(ctrl_status_slot(0));
  mem_open(slots);

  // run length and start delay
  mem_model_clear_log(6);
  call = bus_cycle;
  mem_seg_rw(ctrl_status_slot(0), 1024'(1) << CTRL_START, status);
  bira_wait_idle(0, word);
  pause_cycles(6, cycles);
  if (cycles.size() != run_accesses)
    tb_error($sformatf("%0d accesses in the first run", cycles.size()));
  first = cycles[0];
  last  = cycles[cycles.size()-1];
  $display("start call in cycle %0d, accesses from %0d to %0d", call, first, last);

  span = last - first;

  // BIST_STATUS in every cycle around the end of the run, over three runs
  for (int phase = 0; phase < 3; phase++) begin
    longint base;
    logic   slverr;
    mem_model_clear_log(6);
    base = bus_cycle;
    mem_seg_rw(ctrl_status_slot(0), 1024'(1) << CTRL_START, status);
    for (int d = phase - 6; d <= 40; d += 3) begin
      apb_transfer(1'b0, reg_addr("BIST_STATUS", 0), '0, base + last - call + d, word, slverr);
      if (reg_get(word, "BIST_STATUS.busy") == 1) busy_samples++;
      else if (reg_get(word, "BIST_STATUS.analysis_busy") == 0) idle_samples++;
      else begin
        window++;
        $display("cycle %0d after the last access: busy 0, analysis_busy 1", d);
      end
    end
    bira_wait_idle(0, word);
  end
  $display("%0d cycles with busy 0 and analysis_busy 1, %0d busy, %0d idle", window, busy_samples,
           idle_samples);
  if (busy_samples == 0 || idle_samples == 0) tb_error("the samples miss the end of the run");
  for (longint offset = span - 8; offset <= span + 40; offset++) begin
    mem_model_clear_log(6);
    call = bus_cycle;
    mem_seg_rw(ctrl_status_slot(0), 1024'(1) << CTRL_START, status);
    wait_until_cycle(call + offset);
    mem_seg_rw(ctrl_status_slot(0), 1024'(1) << CTRL_START, status);
    bira_wait_idle(0, word);
    pause_cycles(6, cycles);
    if (reg_get(word, "BIST_STATUS.refused") == 1) outcome = START_REFUSED;
    else if (cycles.size() > run_accesses) outcome = START_TAKEN;
    else outcome = START_IGNORED;
    if (outcome == START_REFUSED && cycles.size() != run_accesses) begin
      tb_error($sformatf("offset %0d: refused start with %0d accesses", offset, cycles.size()));
    end
    if (outcome < previous) begin
      tb_error($sformatf("offset %0d: start outcome %0d after %0d", offset, outcome, previous));
    end
    if (outcome != previous) $display("offset %0d: outcome %0d", offset, outcome);
    counts[outcome]++;
    previous = outcome;
  end
  slots.delete();
  mem_open(slots);
  $display("second starts: %0d ignored, %0d refused, %0d taken", counts[START_IGNORED],
           counts[START_REFUSED], counts[START_TAKEN]);
  if (window > 0 && counts[START_REFUSED] == 0) begin
    tb_error("analysis_busy outlasts busy, yet no start was refused");
  end
  if (window == 0) $display("busy covers analysis_busy, so no start can be refused for it");
  if (counts[START_IGNORED] == 0 || counts[START_TAKEN] == 0)
    tb_error("the offsets miss the end of the run");
endtask

// LOCK TIMELINE
// BIST_STATUS[c] over APB in the cycles after the call that starts a run.
// Runs of the same setup repeat it cycle for cycle, so runs sampled every
// third cycle at three phases give every cycle. Each entry is
// {analysis_busy, busy}, and an entry other than 0 locks the chain SIB and
// refuses Program.
localparam int LOCK_PHASES = 3;
localparam int LOCK_TAIL = 30;  // offsets sampled after the end
localparam int LOCK_LIMIT = 200_000;

logic [1:0] lock_timeline[int];
int lock_rise;  // first offset with busy 1
int lock_end;  // first offset after it with busy and analysis_busy 0
int lock_window;  // offsets with busy 0 and analysis_busy 1

// Starts controller c's run through its status segment, which must be open
// with the fault FIFO status and nothing else.
task automatic lock_start(input int c); /*verilator no_inline_task*/
  logic [1023:0] status;
  mem_seg_rw(ctrl_status_slot(c), 1024'(1) << CTRL_START, status);
endtask

task automatic lock_wait_idle(input int c); /*verilator no_inline_task*/
  logic [31:0] word;
  int polls = 0;
  do begin
    reg_read("BIST_STATUS", word, c);
    polls++;
  end while ((reg_get(
      word, "BIST_STATUS.busy"
  ) != 0 || reg_get(
      word, "BIST_STATUS.analysis_busy"
  ) != 0) && polls < 20000);
  if (polls >= 20000) tb_error($sformatf("controller %0d stays busy", c));
endtask

// One run sampled at one phase until LOCK_TAIL offsets after its end
task automatic lock_map_run(input int c, input int phase); /*verilator no_inline_task*/
  longint call;
  logic [31:0] word;
  logic slverr;
  int ended = -1;
  bit risen = 1'b0;
  @(negedge clk);
  call = bus_cycle;
  fork
    lock_start(c);
    for (int d = 3 + phase; d < LOCK_LIMIT; d += LOCK_PHASES) begin
      logic [1:0] entry;
      apb_transfer(1'b0, reg_addr("BIST_STATUS", c), '0, call + d, word, slverr);
      entry = {1'(reg_get(word, "BIST_STATUS.analysis_busy")), 1'(reg_get(word, "BIST_STATUS.busy"))};
      lock_timeline[d] = entry;
      if (entry[0]) risen = 1'b1;
      if (risen && entry == 2'b00 && ended < 0) ended = d;
      if (ended >= 0 && d > ended + LOCK_TAIL) break;
    end
  join
  if (ended < 0) tb_error($sformatf("phase %0d: run did not end", phase));
  lock_wait_idle(c);
endtask

// Maps a run over every cycle, then finds its rise, its end and the cycles
// with busy 0 and analysis_busy 1
task automatic lock_map(input int c); /*verilator no_inline_task*/
  lock_timeline.delete();
  for (int phase = 0; phase < LOCK_PHASES; phase++) lock_map_run(c, phase);
  lock_rise = -1;
  lock_end = -1;
  lock_window = 0;
  for (int d = 3; d < LOCK_LIMIT && lock_end < 0; d++) begin
    if (!lock_timeline.exists(d)) break;
    if (lock_rise < 0 && lock_timeline[d][0]) lock_rise = d;
    else if (lock_rise >= 0 && lock_timeline[d] == 2'b00) lock_end = d;
    else if (lock_rise >= 0 && lock_timeline[d] == 2'b10) lock_window++;
  end
  if (lock_rise < 0 || lock_end < 0) begin
    tb_error("the sampled runs have no rise and end of busy");
    return;
  end
  // the lock holds without a break to the end, and the runs agree after it
  for (int d = lock_end; d <= lock_end + LOCK_TAIL; d++) begin
    if (!lock_timeline.exists(d) || lock_timeline[d] != 2'b00) begin
      tb_error($sformatf("offset %0d after the end: {analysis_busy, busy} %b", d,
                         lock_timeline.exists(d) ? lock_timeline[d] : 2'bxx));
    end
  end
  $display("controller %0d: busy from offset %0d, lock ends at %0d, %0d cycles with busy 0 and %s",
           c, lock_rise, lock_end, lock_window, "analysis_busy 1");
endtask

// Expected lock for a request that the block evaluates within margin cycles
// of the sampled offset: 1 locked, 0 free, -1 either.
function automatic int lock_expect(int offset, int margin); /*verilator no_inline_task*/
  int locked = 0;
  int free = 0;
  for (int d = offset - margin; d <= offset + margin; d++) begin
    if (!lock_timeline.exists(d)) return -1;
    if (lock_timeline[d] != 2'b00) locked++;
    else free++;
  end
  if (free == 0) return 1;
  if (locked == 0 && offset - margin >= lock_end) return 0;
  return -1;
endfunction

// Whether every cycle within margin of the offset has busy 0 and analysis_busy 1
function automatic bit lock_analysis_only(int offset, int margin); /*verilator no_inline_task*/
  for (int d = offset - margin; d <= offset + margin; d++) begin
    if (!lock_timeline.exists(d) || lock_timeline[d] != 2'b10) return 1'b0;
  end
  return 1'b1;
endfunction

// CHAIN LOCK DURING ANALYSIS
// A shadow value with random enables and lines within the memory's widths
function automatic logic [37:0] bira_random_shadow(int m); /*verilator no_inline_task*/
  int rows = 1 << spec_row_bits(m);
  int ios = mem_width(m);
  return repair_value_of($urandom_range(3), $urandom_range(rows - 1), $urandom_range(rows - 1),
                         $urandom_range(3), $urandom_range(ios - 1), $urandom_range(ios - 1));
endfunction

// Accesses that controller c's memories still have to make in the running
// March. With every memory in a group of its own, each takes a cycle at least.
task automatic bira_accesses_left(input int c, output int left); /*verilator no_inline_task*/
  left = 0;
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
    int size;
    mem_model_log_size(SLOTS_PER_CONTROLLER * c + j, size);
    left += march_access_count(SLOTS_PER_CONTROLLER * c + j) - size;
  end
endtask

localparam int LOCK_ATTEMPT_ACCESSES = 1200;  // accesses left when an attempt starts
localparam int LOCK_TAP_MARGIN = 2;  // cycles around the estimated Update-DR

task automatic test_bira_chain_lock(); /*verilator no_inline_task*/
  slot_flags_t attempt_open;
  slot_flags_t status_open;
  seg_array_t rvalues;
  logic [1023:0] fifo;
  logic [1023:0] control;
  int attempts = 0;
  int largest = 0;
  int left;
  int decided[2] = '{0, 0};
  int either = 0;
  int analysis_only = 0;
  int none[$];

  bira_init();
  for (int m = 0; m < MEMORIES; m++) repair_value[m] = bira_random_shadow(m);
  bira_write_chain();
  repair_check_chain();
  // a group per memory, so that the run outlasts several attempts
  for (int m = 0; m < 8; m++) begin
    plan_enable[m] = 1'b1;
    plan_group[m]  = m;
    bira_every_read_fails(m);
  end
  repair_configure(0);
  for (int s = 0; s < SLOTS_PER_CONTROLLER; s++) begin
    bira_tested[0][s] = 1'b1;
    bira_shadow[0][s] = repair_value[s];
  end

  // attempts while the records stream into the FIFO
  foreach (attempt_open[s]) attempt_open[s] = 1'b0;
  attempt_open[ctrl_status_slot(0)] = 1'b1;
  attempt_open[fifo_status_slot(0)] = 1'b1;
  status_open = attempt_open;
  attempt_open[CHAIN_SLOT] = 1'b1;
  repair_start(0);
  forever begin
    bira_accesses_left(0, left);
    if (left < LOCK_ATTEMPT_ACCESSES) break;
    net_scan(net_shift_back_values(), attempt_open, rvalues);
    if (o_mem_ready[MEMORIES-1:SLOTS_PER_CONTROLLER] !== '1) begin
      tb_error($sformatf("o_mem_ready %b after an attempt to open the chain SIB", o_mem_ready));
    end
    // the SIB and the path length are checked by this scan
    net_scan(net_shift_back_values(), status_open, rvalues);
    fifo = rvalues[fifo_status_slot(0)];
    control = rvalues[ctrl_status_slot(0)];
    attempts++;
    if (fifo_count(fifo) > largest) largest = fifo_count(fifo);
    if (fifo[FIFO_ANALYSIS_BUSY] !== 1'b1) begin
      tb_error("analysis_busy 0 after an attempt that was to come while it is 1");
    end
    $display("attempt %0d: busy %b analysis_busy %b, %0d records in the FIFO, %0d accesses left",
             attempts, control[CTRL_BUSY], fifo[FIFO_ANALYSIS_BUSY], fifo_count(fifo), left);
  end
  if (attempts < 2) tb_error($sformatf("only %0d attempts during the run", attempts));
  $display("largest FIFO count seen %0d of %0d", largest, FIFO_DEPTH);
  repair_finish(0);
  repair_check_chain();
  bira_check(0);

  // The same run again, with attempts whose Update-DR lands around the end
  // of the lock, one cycle apart. The attempt scan has the same path as the
  // start scan, so its Update-DR comes exactly the offset after the start's.
  mem_open('{ctrl_status_slot(0), fifo_status_slot(0)});
  lock_map(0);
  for (int offset = lock_end - lock_rise - 12; offset <= lock_end - lock_rise + 10; offset++) begin
    longint call;
    int sampled = lock_rise + offset - 1;
    int expected = lock_expect(sampled, LOCK_TAP_MARGIN);
    bit opened;
    @(negedge clk);
    call = bus_cycle;
    net_chain_locked = 1'b1;
    lock_start(0);
    wait_until_cycle(call + offset);
    net_scan(net_shift_back_values(), attempt_open, rvalues);
    lock_wait_idle(0);
    wait_cycles(2);
    // With the memories idle, o_mem_ready is low only while the SIB is open.
    opened = o_mem_ready === '0;
    if (!opened && o_mem_ready !== '1) begin
      tb_error($sformatf("offset %0d: o_mem_ready %b after the run", offset, o_mem_ready));
    end
    if (expected >= 0 && opened != (expected == 0)) begin
      tb_error($sformatf(
               "offset %0d: chain SIB %s, expected %s ({analysis_busy, busy} %b at sample %0d)",
               offset,
               opened ? "open" : "closed",
               expected == 0 ? "open" : "closed",
               lock_timeline[sampled],
               sampled
               ));
    end
    if (expected < 0) either++;
    else decided[expected]++;
    if (expected == 1 && lock_analysis_only(sampled, LOCK_TAP_MARGIN)) analysis_only++;
    // the closing scan checks the SIB and, when open, every shadow value
    net_chain_locked = 1'b0;
    net_sib_open[CHAIN_SLOT] = opened;
    mem_open('{ctrl_status_slot(0), fifo_status_slot(0)});
  end
  $display("attempts at the end: %0d locked, %0d open, %0d either, %0d locked by analysis alone",
           decided[1], decided[0], either, analysis_only);
  if (decided[0] == 0 || decided[1] == 0) tb_error("the attempts miss the end of the lock");
  if (lock_window == 0) $display("busy covers analysis_busy, so no attempt is locked by it alone");
  else if (analysis_only == 0) $display("no attempt fell wholly in the analysis window");
  mem_open(none);
  repair_check_chain();
  bira_check(0);
endtask

// Analysis with latency-2 collars on both controllers that have them, beside
// latency-1 collars with random maps. The shadow value of memory 12 replaces
// row 5, and one of its faults lies in that spare row.
task automatic test_bira_lat2(); /*verilator no_inline_task*/
  int none[$];
  bira_init();
  for (int m = 0; m < 16; m++) begin
    plan_enable[m]   = 1'b1;
    plan_latency2[m] = m inside {[4 : 7], [12 : 15]};
  end
  for (int m = 0; m < 4; m++) bira_random_map(m);
  for (int m = 8; m < 12; m++) bira_random_map(m);

  // three I/Os in one word force row 3, then one I/O in two more rows
  bira_cell(4, 3, 1, 2);
  bira_cell(4, 3, 6, 2);
  bira_cell(4, 3, 11, 2);
  bira_cell(4, 5, 4, 1);
  bira_cell(4, 6, 4, 3);
  // one I/O in three rows
  bira_cell(5, 1, 5, 1);
  bira_cell(5, 4, 5, 2);
  bira_cell(5, 7, 5, 3, 0);
  // two I/Os failing in every row
  mem_fault(6, FAULT_IO, 0, 2, 1);
  mem_fault(6, FAULT_IO, 0, 6, 0);
  // a cell, then three I/Os of one row in three words
  bira_cell(7, 2, 4, 3);
  bira_cell(7, 6, 2, 0);
  bira_cell(7, 6, 5, 1);
  bira_cell(7, 6, 7, 3);

  // a cell of spare row 0, which serves row 5, and a cell elsewhere
  repair_value[12] = repair_value_of(1, 5, 0, 0, 0, 0);
  bira_cell(12, 16, 3, 1);
  bira_cell(12, 10, 2, 0);
  // two rows with more
  bira_cell(13, 1, 0, 0);
  bira_cell(13, 1, 1, 0);
  bira_cell(13, 1, 2, 0);
  bira_cell(13, 9, 3, 1);
  bira_cell(13, 9, 5, 1);
  bira_cell(13, 9, 7, 1);
  // a stuck I/O and a row with more
  mem_fault(14, FAULT_IO, 0, 3, 0);
  bira_cell(14, 4, 0, 1);
  bira_cell(14, 4, 5, 1);
  bira_cell(14, 4, 6, 1);
  // three rows with more
  for (int r = 2; r < 11; r += 4) begin
    bira_cell(15, r, 1, r % 2);
    bira_cell(15, r, 4, r % 2);
    bira_cell(15, r, 6, r % 2);
  end

  bira_write_chain();
  repair_configure(0);
  repair_configure(1);
  bira_run(0);
  bira_run(1);
  bira_expect_lines(0, 4, '{3}, '{4});
  bira_expect_lines(0, 5, none, '{5});
  bira_expect_lines(0, 6, none, '{2, 6});
  bira_expect_lines(0, 7, '{2, 6}, none);
  bira_expect_lines(1, 4, '{5, 10}, '{3});
  bira_expect_lines(1, 5, '{1, 9}, none);
  bira_expect_lines(1, 6, '{4}, '{3});
  bira_expect_status(1, 7, STATUS_UNREPAIRABLE);
  bira_apply_chain();
  bira_verify(0);
  bira_verify(1);
endtask

// DISPATCH
task automatic run_bira_test(input string name, output bit found); /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "bira_repair_flow": test_bira_repair_flow();
    "bira_orders": test_bira_orders();
    "bira_must_repair": test_bira_must_repair();
    "bira_unrepairable": test_bira_unrepairable();
    "bira_replaced": test_bira_replaced();
    "bira_reset_mid": test_bira_reset_mid();
    "bira_build_off": test_bira_build_off();
    "bira_fifo_fill": test_bira_fifo_fill();
    "bira_start_refused": test_bira_start_refused();
    "bira_chain_lock": test_bira_chain_lock();
    "bira_lat2": test_bira_lat2();
    default: found = 1'b0;
  endcase
endtask
