// Tests of the analysis-engine testbench, dispatched by name from the top.

localparam logic [MEMS_PER_CTRL-1:0] ALL_SLOTS = '1;
localparam logic [MEMS_PER_CTRL-1:0][REPAIR_W-1:0] NO_SHADOW = '0;

// Statuses of the model after each check, so that a test can tell it reached its cases
int model_statuses[4];

// ROUNDS
// The faults are in the simulator already. Slots outside the start keep
// their results and get no records.
task automatic run_round(input string where, input logic [MEMS_PER_CTRL-1:0] slots,
                         input logic [MEMS_PER_CTRL-1:0][REPAIR_W-1:0] shadows, input int order,
                         input int gap_percent); /*verilator no_inline_task*/
  for (int s = 0; s < MEMS_PER_CTRL; s++) map_repair(s, shadows[s]);
  start_test(slots, shadows);
  map_run();
  for (int s = 0; s < MEMS_PER_CTRL; s++) if (!slots[s]) stream[s].delete();
  feed(order, gap_percent);
  check_results(where);
  for (int s = 0; s < MEMS_PER_CTRL; s++) model_statuses[bira_model_status(MODEL, s)]++;
endtask

function automatic int random_order(); /*verilator no_inline_task*/
  return $urandom_range(1) ? FEED_MIXED : FEED_BY_SLOT;
endfunction

task automatic expect_statuses(input string where, input int clean, input int repaired,
                               input int unrepairable); /*verilator no_inline_task*/
  if (model_statuses[0] < clean || model_statuses[1] < repaired || model_statuses[2] < unrepairable)
    tb_error($sformatf(
             "%s: the maps gave statuses %0d/%0d/%0d (clean/repaired/unrepairable)",
             where,
             model_statuses[0],
             model_statuses[1],
             model_statuses[2]
             ));
endtask

// Random shadow value within a memory's rows and I/Os, disabled fields 0
function automatic logic [REPAIR_W-1:0] random_shadow(input int rows, input int width); /*verilator no_inline_task*/
  bit [1:0] row_en;
  bit [1:0] io_en;
  row_en = 2'($urandom);
  io_en  = 2'($urandom);
  return repair_value(
      row_en,
      row_en[0] ? $urandom_range(
          rows - 1
      ) : 0,
      row_en[1] ? $urandom_range(
          rows - 1
      ) : 0,
      io_en,
      io_en[0] ? $urandom_range(
          width - 1
      ) : 0,
      io_en[1] ? $urandom_range(
          width - 1) : 0
  );
endfunction

// Cells of the spare rows and spare I/Os of a slot, some of them where they meet
task automatic spare_faults(input int slot, input int count); /*verilator no_inline_task*/
  for (int i = 0; i < count && map_room(slot, 1); i++) begin
    int rows;
    int width;
    rows  = map_rows(slot);
    width = map_width[slot];
    case ($urandom_range(
        2
    ))
      0:
      fault_cell(slot, rows + $urandom_range(1), $urandom_range(width - 1), $urandom_range(
                 map_mux() - 1), $urandom_range(1));
      1:
      fault_cell(slot, $urandom_range(rows - 1), width + $urandom_range(1), $urandom_range(
                 map_mux() - 1), $urandom_range(1));
      default:
      fault_cell(slot, rows + $urandom_range(1), width + $urandom_range(1), $urandom_range(
                 map_mux() - 1), $urandom_range(1));
    endcase
  end
endtask

// RESET VALUES
task automatic test_reset_values(); /*verilator no_inline_task*/
  logic [MEMS_PER_CTRL-1:0][REPAIR_W-1:0] shadows;
  check_results("after reset");
  for (int s = 0; s < MEMS_PER_CTRL; s++) shadows[s] = random_shadow(2048, 64);
  map_begin(4, 1, 8);
  start_test(8'b1010_0101, shadows);
  check_results("start without records");
  engine_reset();
  check_results("second reset");
  start_test(ALL_SLOTS, shadows);
  check_results("start of every slot");
endtask

// FAULT KINDS
task automatic test_single_cell(); /*verilator no_inline_task*/
  for (int round = 0; round < 25; round++) begin
    map_begin(5, 1, 16);
    for (int s = 0; s < MEMS_PER_CTRL; s++)
    for (int n = $urandom_range(4); n > 0; n--)
    fault_cell(s, $urandom_range(31), $urandom_range(15), $urandom_range(1), $urandom_range(1));
    run_round($sformatf("single cells %0d", round), ALL_SLOTS, NO_SHADOW, random_order(), 25);
  end
  expect_statuses("single cells", 1, 20, 0);
endtask

task automatic test_row_faults(); /*verilator no_inline_task*/
  for (int round = 0; round < 20; round++) begin
    map_begin(5, 1, 8);
    for (int s = 0; s < MEMS_PER_CTRL; s++) begin
      for (int n = $urandom_range(3, 1); n > 0; n--) begin
        int first;
        first = $urandom_range(1);
        fault_row(s, $urandom_range(31), first, $urandom_range(1) ? 1 : first, $urandom_range(1));
      end
      for (int n = $urandom_range(2); n > 0; n--)
      fault_cell(s, $urandom_range(31), $urandom_range(7), $urandom_range(1), $urandom_range(1));
    end
    run_round($sformatf("row faults %0d", round), ALL_SLOTS, NO_SHADOW, random_order(), 25);
  end
  expect_statuses("row faults", 0, 20, 10);
endtask

task automatic test_io_faults(); /*verilator no_inline_task*/
  for (int round = 0; round < 12; round++) begin
    map_begin(5, 1, 16);
    for (int s = 0; s < MEMS_PER_CTRL; s++) begin
      for (int n = $urandom_range(3, 1); n > 0; n--)
      fault_io(s, $urandom_range(15), $urandom_range(1));
      for (int n = $urandom_range(2); n > 0; n--)
      fault_cell(s, $urandom_range(31), $urandom_range(15), $urandom_range(1), $urandom_range(1));
    end
    run_round($sformatf("I/O faults %0d", round), ALL_SLOTS, NO_SHADOW, random_order(), 10);
  end
  expect_statuses("I/O faults", 0, 20, 10);
endtask

task automatic test_clusters(); /*verilator no_inline_task*/
  for (int round = 0; round < 20; round++) begin
    map_begin(5, 2, 16);
    for (int s = 0; s < MEMS_PER_CTRL; s++)
    for (int n = $urandom_range(3, 1); n > 0; n--)
    fault_cluster(s, $urandom_range(31), $urandom_range(63), $urandom_range(3, 1), $urandom_range(
                  3, 1), $urandom_range(1));
    run_round($sformatf("clusters %0d", round), ALL_SLOTS, NO_SHADOW, random_order(), 25);
  end
  expect_statuses("clusters", 0, 20, 3);
endtask

task automatic test_beyond_spares(); /*verilator no_inline_task*/
  // Three rows with more than two failing I/Os in a word, then three failing I/Os
  map_begin(5, 1, 8);
  for (int r = 0; r < 3; r++) fault_row(0, 4 + 9 * r, 0, 0, 1);
  for (int b = 0; b < 3; b++) fault_io(1, 2 * b + 1, 0);
  // Two I/Os and three rows, each row failing in two other I/Os
  fault_io(2, 0, 1);
  fault_io(2, 7, 1);
  for (int r = 0; r < 3; r++) begin
    fault_cell(2, 3 + 10 * r, 2, 0, 1);
    fault_cell(2, 3 + 10 * r, 5, 1, 1);
  end
  for (int s = 3; s < MEMS_PER_CTRL; s++) map_random(s, $urandom_range(12, 6));
  run_round("directed maps beyond the spares", ALL_SLOTS, NO_SHADOW, FEED_BY_SLOT, 0);
  for (int s = 0; s < 3; s++)
    if (bira_model_status(MODEL, s) != 2)
      tb_error($sformatf("slot %0d: the model finds a map beyond the spares repairable", s));

  for (int round = 0; round < 15; round++) begin
    map_begin(5, 1, 8);
    for (int s = 0; s < MEMS_PER_CTRL; s++) map_random(s, $urandom_range(12, 5));
    run_round($sformatf("random maps beyond the spares %0d", round), ALL_SLOTS, NO_SHADOW,
              random_order(), 20);
  end
  expect_statuses("maps beyond the spares", 0, 0, 60);
endtask

// REPLACED LINES
// Directed cases with results worked out from the rules, then random shadows
// with faults in the spare cells.
task automatic test_replaced_lines(); /*verilator no_inline_task*/
  logic [MEMS_PER_CTRL-1:0][REPAIR_W-1:0] shadows;
  logic [MEMS_PER_CTRL-1:0][REPAIR_W-1:0] expected;
  int expected_status[MEMS_PER_CTRL];

  map_begin(5, 1, 16);
  // Stuck I/O, also seen in the replaced row 7
  shadows[0] = repair_value(2'b01, 7, 0, 2'b00, 0, 0);
  fault_io(0, 3, 1);
  expected[0] = repair_value(2'b01, 7, 0, 2'b01, 3, 0);
  expected_status[0] = 1;
  // Spare row 0 meets spare I/O 0
  shadows[1] = repair_value(2'b11, 4, 9, 2'b01, 2, 0);
  fault_cell(1, 32, 16, 0, 1);
  expected[1] = '0;
  expected_status[1] = 2;
  // More than two I/Os fail in spare row 1
  shadows[2] = repair_value(2'b10, 0, 12, 2'b00, 0, 0);
  fault_row(2, 33, 0, 0, 1);
  expected[2] = '0;
  expected_status[2] = 2;
  // A cell of spare I/O 1 in row 20 forces the row
  shadows[3] = repair_value(2'b00, 0, 0, 2'b10, 0, 5);
  fault_cell(3, 20, 17, 1, 0);
  expected[3] = repair_value(2'b01, 20, 0, 2'b10, 0, 5);
  expected_status[3] = 1;
  // A cell of spare row 1 takes the last spare I/O
  shadows[4] = repair_value(2'b11, 3, 8, 2'b01, 1, 0);
  fault_cell(4, 33, 6, 0, 1);
  expected[4] = repair_value(2'b11, 3, 8, 2'b11, 1, 6);
  expected_status[4] = 1;
  // A replaced row hides its own cell, and rows win the tie for the next one
  shadows[5] = repair_value(2'b01, 10, 0, 2'b00, 0, 0);
  fault_cell(5, 10, 4, 0, 1);
  fault_cell(5, 11, 4, 1, 1);
  expected[5] = repair_value(2'b11, 10, 11, 2'b00, 0, 0);
  expected_status[5] = 1;
  // A replaced I/O hides its own sense amplifier
  shadows[6] = repair_value(2'b00, 0, 0, 2'b01, 0, 0);
  fault_io(6, 0, 1);
  expected[6] = shadows[6];
  expected_status[6] = 0;
  // Both spare I/Os replaced, and a row with two failing I/Os
  shadows[7] = repair_value(2'b00, 0, 0, 2'b11, 14, 15);
  fault_cell(7, 25, 3, 0, 1);
  fault_cell(7, 25, 9, 0, 1);
  expected[7] = repair_value(2'b01, 25, 0, 2'b11, 14, 15);
  expected_status[7] = 1;
  run_round("directed replaced lines", ALL_SLOTS, shadows, FEED_MIXED, 0);
  for (int s = 0; s < MEMS_PER_CTRL; s++) begin
    checks++;
    if (bira_model_status(
            MODEL, s
        ) != expected_status[s] || REPAIR_W'(bira_model_solution(
            MODEL, s
        )) !== expected[s])
      tb_error($sformatf(
               "slot %0d: the model gives status %0d and %h, the rules %0d and %h",
               s,
               bira_model_status(
                   MODEL, s
               ),
               bira_model_solution(
                   MODEL, s
               ),
               expected_status[s],
               expected[s]
               ));
  end

  for (int round = 0; round < 25; round++) begin
    map_begin(5, 1, 16);
    for (int s = 0; s < MEMS_PER_CTRL; s++) begin
      shadows[s] = random_shadow(32, 16);
      spare_faults(s, $urandom_range(3));
      map_random(s, $urandom_range(3));
    end
    run_round($sformatf("replaced lines %0d", round), ALL_SLOTS, shadows, random_order(), 20);
  end
  expect_statuses("replaced lines", 1, 20, 10);
endtask

// HANDSHAKE AND ORDER OF RECORDS
task automatic test_back_to_back(); /*verilator no_inline_task*/
  logic [RECORD_W-1:0] records[$];

  // One slot's records in consecutive cycles, each one changing the candidates
  for (int s = 0; s < MEMS_PER_CTRL; s++) begin
    start_test(ALL_SLOTS, NO_SHADOW);
    records.delete();
    records.push_back(make_record(s, 1, 2, 2, 0));
    records.push_back(make_record(s, 2, 5, 5, 0));
    records.push_back(make_record(s, 2, 5, 5, 0));
    records.push_back(make_record(s, 3, 9, 9, 0));
    records.push_back(make_record(s, 4, 13, 13, 0));
    records.push_back(make_record(s, 5, 2, 9, 0));
    records.push_back(make_record(s, 6, 5, 13, 0));
    records.push_back(make_record(s, 7, 0, 0, 1));
    @(negedge clk);
    feed_records(records);
    check_results($sformatf("consecutive records of slot %0d", s));
  end

  for (int round = 0; round < 10; round++) begin
    map_begin(5, 1, 16);
    for (int s = 0; s < MEMS_PER_CTRL; s++) begin
      fault_io(s, $urandom_range(15), $urandom_range(1));
      map_random(s, $urandom_range(4, 1));
    end
    run_round($sformatf("streams one slot after the other %0d", round), ALL_SLOTS, NO_SHADOW,
              FEED_BY_SLOT, 0);
  end
endtask

task automatic test_interleaved(); /*verilator no_inline_task*/
  for (int round = 0; round < 20; round++) begin
    map_begin(5, 1, 16);
    for (int s = 0; s < MEMS_PER_CTRL; s++) map_random(s, $urandom_range(5, 1));
    run_round($sformatf("eight slots interleaved %0d", round), ALL_SLOTS, NO_SHADOW, FEED_MIXED,
              round < 10 ? 0 : 40);
  end
  expect_statuses("interleaved", 0, 20, 5);
endtask

// CHANGED FLAGS
task automatic test_clear_changed(); /*verilator no_inline_task*/
  logic [MEMS_PER_CTRL-1:0] mask;
  logic [RECORD_W-1:0] records[$];
  for (int round = 0; round < 10; round++) begin
    map_begin(5, 1, 16);
    for (int s = 0; s < MEMS_PER_CTRL; s++) map_random(s, $urandom_range(4));
    run_round($sformatf("changed flags %0d", round), ALL_SLOTS, NO_SHADOW, FEED_MIXED, 10);
    mask = MEMS_PER_CTRL'($urandom);
    clear_changed(mask);
    check_results($sformatf("changed flags %0d, cleared %b", round, mask));

    // Further records of some slots while the flags of the others are cleared
    mask = MEMS_PER_CTRL'($urandom);
    records.delete();
    for (int i = 0; i < 12; i++) begin
      int slot;
      int first;
      slot  = $urandom_range(3);
      first = $urandom_range(15);
      records.push_back(
          make_record(
          slot, $urandom_range(31), first, $urandom_range(15, first), $urandom_range(9) == 0));
    end
    @(negedge clk);
    fork
      feed_records(records);
      clear_changed({mask[7:4], 4'b0000});
    join
    check_results($sformatf("changed flags %0d, records and clear", round));
    clear_changed(ALL_SLOTS);
    check_results($sformatf("changed flags %0d, all cleared", round));
  end
endtask

// RESET IN MID-STREAM
task automatic test_reset_mid_stream(); /*verilator no_inline_task*/
  for (int round = 0; round < 8; round++) begin
    map_begin(5, 1, 16);
    for (int s = 0; s < MEMS_PER_CTRL; s++) begin
      fault_io(s, $urandom_range(15), $urandom_range(1));
      map_random(s, $urandom_range(3));
    end
    for (int s = 0; s < MEMS_PER_CTRL; s++) map_repair(s, '0);
    start_test(ALL_SLOTS, NO_SHADOW);
    map_run();
    feed_abort = 1'b0;
    fork
      feed(FEED_MIXED, 10);
      begin
        repeat ($urandom_range(200, 2)) @(negedge clk);
        feed_abort = 1'b1;
      end
    join
    feed_abort = 1'b0;
    engine_reset($urandom_range(3, 1));
    check_results($sformatf("reset in mid-stream %0d", round));

    map_begin(5, 1, 16);
    for (int s = 0; s < MEMS_PER_CTRL; s++) map_random(s, $urandom_range(4));
    run_round($sformatf("test after the reset %0d", round), ALL_SLOTS, NO_SHADOW, FEED_MIXED, 10);
  end
endtask

// NEW TEST OF SOME SLOTS
task automatic test_restart_some(); /*verilator no_inline_task*/
  logic [MEMS_PER_CTRL-1:0][REPAIR_W-1:0] shadows;
  logic [MEMS_PER_CTRL-1:0] slots;
  map_begin(5, 1, 16);
  for (int s = 0; s < MEMS_PER_CTRL; s++) map_random(s, $urandom_range(5, 1));
  run_round("first test of every slot", ALL_SLOTS, NO_SHADOW, FEED_MIXED, 10);
  for (int round = 0; round < 15; round++) begin
    map_begin(5, 1, 16);
    do slots = MEMS_PER_CTRL'($urandom); while (slots == '0 || slots == ALL_SLOTS);
    for (int s = 0; s < MEMS_PER_CTRL; s++) begin
      shadows[s] = $urandom_range(1) ? random_shadow(32, 16) : '0;
      map_random(s, $urandom_range(4));
    end
    if (round % 3 == 0) clear_changed(MEMS_PER_CTRL'($urandom));
    run_round($sformatf("new test of slots %b", slots), slots, shadows, random_order(), 15);
  end
endtask

// CANDIDATE ORDERS
// Single failing cells in rows 1 to 4, on four different I/Os, take the
// spares in the letters of one order. Rows 5 and 6 then fail in the two I/Os
// that this order gave spare I/Os, which drops every other order.
task automatic test_orders(); /*verilator no_inline_task*/
  string orders[6];
  int ios[4];
  logic [MEMS_PER_CTRL-1:0][REPAIR_W-1:0] expected;
  orders = '{"RRCC", "RCRC", "RCCR", "CRRC", "CRCR", "CCRR"};
  ios = '{2, 5, 9, 13};

  for (int round = 0; round < 4; round++) begin
    map_begin(5, 1, 16);
    for (int order = 0; order < 6; order++) begin
      int rows[$];
      int columns[$];
      for (int i = 0; i < 4; i++) begin
        fault_cell(order, i + 1, ios[i], 0, 1);
        if (orders[order][i] == "R") rows.push_back(i + 1);
        else columns.push_back(ios[i]);
      end
      for (int r = 5; r < 7; r++) foreach (columns[i]) fault_cell(order, r, columns[i], 0, 1);
      expected[order] = repair_value(2'b11, rows[0], rows[1], 2'b11, columns[0], columns[1]);
    end
    map_random(6, 2);
    map_random(7, 2);
    run_round($sformatf("candidate orders %0d", round), ALL_SLOTS, NO_SHADOW,
              round[0] ? FEED_MIXED : FEED_BY_SLOT, round < 2 ? 0 : 30);

    for (int order = 0; order < 6; order++) begin
      checks++;
      if (bira_model_winner(MODEL, order) != order)
        tb_error($sformatf(
                 "order %s: the model's winner is candidate %0d",
                 orders[order],
                 bira_model_winner(
                     MODEL, order
                 )
                 ));
      for (int c = 0; c < 6; c++)
      if (c != order && bira_model_candidate_spares(
              MODEL, order, c
          ) >= 0 && bira_model_candidate_spares(
              MODEL, order, c
          ) <= bira_model_candidate_spares(
              MODEL, order, order
          ))
        tb_error($sformatf("order %s: candidate %0d ties or beats it", orders[order], c));
      if (REPAIR_W'(bira_model_solution(MODEL, order)) !== expected[order])
        tb_error($sformatf(
                 "order %s: the model gives %h, the order %h",
                 orders[order],
                 bira_model_solution(
                     MODEL, order
                 ),
                 expected[order]
                 ));
      // The engine's own solution was compared with the model's in the round
      i_solution_slot = SLOT_W'(order);
      repeat (2) @(negedge clk);
      if (o_solution !== expected[order])
        tb_error(
            $sformatf(
            "order %s: the engine chose %h, expected %h", orders[order], o_solution, expected[order]
            ));
    end
  end
endtask

// FULL FIELD WIDTHS
// 2,048 rows of 64 bits, so rows and I/Os fill their record and repair fields.
task automatic test_wide_fields(); /*verilator no_inline_task*/
  logic [MEMS_PER_CTRL-1:0][REPAIR_W-1:0] shadows;
  for (int round = 0; round < 3; round++) begin
    map_begin(11, 0, 64);
    for (int s = 0; s < MEMS_PER_CTRL; s++) begin
      shadows[s] = random_shadow(2048, 64);
      fault_cell(s, 2047 - $urandom_range(3), 63 - $urandom_range(3), 0, $urandom_range(1));
      fault_cell(s, 1024 + $urandom_range(1023), 32 + $urandom_range(31), 0, $urandom_range(1));
      if (s < 2) fault_io(s, 62 + s, $urandom_range(1));
      spare_faults(s, $urandom_range(2));
      map_random(s, $urandom_range(2));
    end
    shadows[7] = repair_value(2'b11, 2047, 2046, 2'b11, 63, 62);
    run_round($sformatf("full widths %0d", round), ALL_SLOTS, shadows, FEED_MIXED, 5);
  end
endtask

// RESULTS AFTER EACH RECORD
task automatic test_each_record(); /*verilator no_inline_task*/
  logic [MEMS_PER_CTRL-1:0][REPAIR_W-1:0] shadows;
  for (int round = 0; round < 4; round++) begin
    map_begin(6, 1, 32);
    for (int s = 0; s < MEMS_PER_CTRL; s++) begin
      shadows[s] = $urandom_range(1) ? random_shadow(64, 32) : '0;
      map_repair(s, shadows[s]);
      spare_faults(s, $urandom_range(2));
      map_random(s, $urandom_range(4));
    end
    start_test(ALL_SLOTS, shadows);
    map_run();
    for (int s = 0; s < MEMS_PER_CTRL; s++)
    while (stream[s].size() > 12) void'(stream[s].pop_back());
    for (int i = 0; i < 12 * MEMS_PER_CTRL; i++) begin
      logic [RECORD_W-1:0] one[$];
      int slot;
      slot = $urandom_range(MEMS_PER_CTRL - 1);
      if (stream[slot].size() == 0) continue;
      one.push_back(stream[slot].pop_front());
      feed_records(one);
      check_results($sformatf("round %0d after record %h", round, one[0]));
    end
  end
endtask

// RANDOM MAPS
task automatic test_random(); /*verilator no_inline_task*/
  logic [MEMS_PER_CTRL-1:0][REPAIR_W-1:0] shadows;
  for (int round = 0; round < 40; round++) begin
    int row_bits;
    int col_bits;
    int width;
    row_bits = $urandom_range(7, 3);
    col_bits = $urandom_range(2);
    width = $urandom_range(1) ? 8 : 16;
    map_begin(row_bits, col_bits, width);
    for (int s = 0; s < MEMS_PER_CTRL; s++) begin
      shadows[s] = $urandom_range(2) == 0 ? random_shadow(1 << row_bits, width) : '0;
      if (shadows[s] != '0) spare_faults(s, $urandom_range(2));
      map_random(s, $urandom_range(8));
    end
    run_round($sformatf("random maps %0d", round), ALL_SLOTS, shadows, random_order(),
              $urandom_range(40));
  end
  expect_statuses("random maps", 1, 40, 20);
endtask

// REPAIR RATE
// Fresh memories of 32 rows of 8 bits, column mux 2. The engine's results
// are judged against the exhaustive allocator and the seeded faults.
task automatic test_repair_rate(); /*verilator no_inline_task*/
  int maps;
  int repairable;
  int repaired;
  int model_repaired;
  int false_repairs;
  int beyond;
  int extra_spares;
  int mismatches;
  bit rate_only;
  int percent_hundredths;
  maps = 400;
  void'($value$plusargs("MAPS=%d", maps));
  rate_only = $test$plusargs("RATE_ONLY");
  repairable = 0;
  repaired = 0;
  model_repaired = 0;
  false_repairs = 0;
  beyond = 0;
  extra_spares = 0;
  mismatches = 0;

  for (int first = 0; first < maps; first += MEMS_PER_CTRL) begin
    int errors_before;
    map_begin(5, 1, 8);
    for (int s = 0; s < MEMS_PER_CTRL; s++) begin
      int pick;
      int defects;
      pick = $urandom_range(99);
      if (pick < 5) defects = 0;
      else if (pick < 35) defects = 1;
      else if (pick < 60) defects = 2;
      else if (pick < 78) defects = 3;
      else if (pick < 88) defects = 4;
      else if (pick < 94) defects = 5;
      else defects = $urandom_range(9, 6);
      map_random(s, defects);
    end
    errors_before = error_count;
    run_round($sformatf("repair rate maps %0d", first), ALL_SLOTS, NO_SHADOW, FEED_MIXED, 5);
    if (error_count != errors_before) mismatches++;
    if (rate_only) error_count = errors_before;

    for (int s = 0; s < MEMS_PER_CTRL && first + s < maps; s++) begin
      int best;
      int status;
      int missed;
      int model_status;
      logic [REPAIR_W-1:0] solution;
      alloc_load(s);
      best = alloc_solve();
      status = observed_status[s];
      solution = observed_solution[s];
      missed = alloc_uncovered(solution);
      model_status = bira_model_status(MODEL, s);
      if (best < 0) beyond++;
      else repairable++;
      if (status <= 1 && (best < 0 || missed > 0)) begin
        false_repairs++;
        tb_error($sformatf(
                 "map %0d: engine status %0d with %h leaves %0d faults uncovered%s",
                 first + s,
                 status,
                 solution,
                 missed,
                 best < 0 ? " on a map beyond the spares" : ""
                 ));
      end else if (best >= 0 && status <= 1) begin
        repaired++;
        extra_spares += $countones(solution[3:0]) - best;
      end
      if (best >= 0 && model_status <= 1 && alloc_uncovered(bira_model_solution(MODEL, s)) == 0)
        model_repaired++;
    end
  end

  percent_hundredths = repairable ? (repaired * 10000) / repairable : 0;
  $display("maps %0d, repairable %0d, beyond the spares %0d", maps, repairable, beyond);
  $display("repair rate %0d.%02d %% (%0d of %0d repairable maps), false repairs %0d",
           percent_hundredths / 100, percent_hundredths % 100, repaired, repairable, false_repairs);
  $display("C model repairs %0d of %0d; spares beyond the minimum %0d; rounds unlike the model %0d",
           model_repaired, repairable, extra_spares, mismatches);
  checks++;
  if (repairable == 0) tb_error("no repairable map");
  else if (percent_hundredths < 9800) tb_error("repair rate below 98 %");
endtask
