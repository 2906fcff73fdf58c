// Drivers, checks and fault maps of the analysis-engine testbench.

// C MODEL OF THE ENGINE
import "DPI-C" function void bira_model_reset(input int ctrl);
import "DPI-C" function void bira_model_start(
  input int ctrl,
  input int slot,
  input longint shadow
);
import "DPI-C" function void bira_model_record(
  input int ctrl,
  input int record
);
import "DPI-C" function int bira_model_status(
  input int ctrl,
  input int slot
);
import "DPI-C" function int bira_model_changed(
  input int ctrl,
  input int slot
);
import "DPI-C" function longint bira_model_solution(
  input int ctrl,
  input int slot
);
import "DPI-C" function void bira_model_clear_changed(
  input int ctrl,
  input int slot
);
import "DPI-C" function int bira_model_winner(
  input int ctrl,
  input int slot
);
import "DPI-C" function int bira_model_candidate_spares(
  input int ctrl,
  input int slot,
  input int candidate
);

// EXHAUSTIVE ALLOCATOR
import "DPI-C" function void alloc_reset();
import "DPI-C" function int alloc_add_cell(
  input int row,
  input int io
);
import "DPI-C" function int alloc_add_whole_row(input int row);
import "DPI-C" function int alloc_solve();
import "DPI-C" function longint alloc_solution();
import "DPI-C" function int alloc_uncovered(input longint repair);

// MARCH SIMULATOR
import "DPI-C" function void march_reset();
import "DPI-C" function int march_set_memory(
  input int mem,
  input int row_bits,
  input int col_bits,
  input int width
);
import "DPI-C" function void march_set_collar(
  input int mem,
  input int enable,
  input int group
);
import "DPI-C" function void march_set_control(
  input int controller,
  input int last,
  input int background,
  input int fast_row,
  input int xor_mask
);
import "DPI-C" function void march_set_repair(
  input int mem,
  input int row_en,
  input int row0,
  input int row1,
  input int io_en,
  input int io0,
  input int io1
);
import "DPI-C" function int march_add_fault(
  input int mem,
  input int kind,
  input int row,
  input int column,
  input int value,
  input int aggressor_row,
  input int aggressor_column
);
import "DPI-C" function int march_run(input int controller);
import "DPI-C" function int march_record_count(input int mem);
import "DPI-C" function int march_record(
  input int mem,
  input int index
);

localparam int FAULT_STUCK = 0;
localparam int FAULT_IO = 5;
localparam int MODEL = 0;  // engine model instance of this testbench
localparam int MAX_CELLS = 64;  // faults per memory in the March simulator

// ERRORS AND END OF TEST
int error_count = 0;
int checks = 0;
int records_taken = 0;

function automatic void tb_error(string msg); /*verilator no_inline_task*/
  error_count++;
  if (error_count <= 50) $error("[%0t] %s", $time, msg);
endfunction

task automatic tb_finish(); /*verilator no_inline_task*/
  $display("%0d records taken, %0d result checks", records_taken, checks);
  if (error_count == 0 && checks > 0) begin
    $display("TEST PASSED");
  end else begin
    if (checks == 0) $display("no result was checked");
    $display("TEST FAILED (%0d errors)", error_count);
  end
  $finish;
endtask

initial begin : watchdog
  int limit;
  limit = 2_000_000;
  void'($value$plusargs("WATCHDOG=%d", limit));
  repeat (limit) @(posedge clk);
  $display("TEST FAILED (watchdog expired after %0d cycles)", limit);
  $fatal(1, "watchdog expired after %0d cycles", limit);
end

// REPAIR VALUE FIELDS
function automatic logic [REPAIR_W-1:0] repair_value(input bit [1:0] row_en, input int row0,
                                                     input int row1, input bit [1:0] io_en,
                                                     input int io0, input int io1); /*verilator no_inline_task*/
  logic [REPAIR_W-1:0] value;
  value = '0;
  value[1:0] = row_en;
  value[3:2] = io_en;
  value[4+:ROW_W] = ROW_W'(row0);
  value[4+ROW_W+:ROW_W] = ROW_W'(row1);
  value[4+2*ROW_W+:IO_W] = IO_W'(io0);
  value[4+2*ROW_W+IO_W+:IO_W] = IO_W'(io1);
  return value;
endfunction

function automatic int value_row(input logic [REPAIR_W-1:0] value, input int spare); /*verilator no_inline_task*/
  return int'(value[4+spare*ROW_W+:ROW_W]);
endfunction

function automatic int value_io(input logic [REPAIR_W-1:0] value, input int spare); /*verilator no_inline_task*/
  return int'(value[4+2*ROW_W+spare*IO_W+:IO_W]);
endfunction

function automatic logic [RECORD_W-1:0] make_record(
    input int slot, input int row, input int first_io, input int last_io, input bit more); /*verilator no_inline_task*/
  return {SLOT_W'(slot), ROW_W'(row), IO_W'(first_io), IO_W'(last_io), more};
endfunction

// RESET
task automatic engine_reset(input int cycles = 3); /*verilator no_inline_task*/
  @(negedge clk);
  i_rst_n = 1'b0;
  i_record_valid = 1'b0;
  i_start = 1'b0;
  i_clear_changed = '0;
  repeat (cycles) @(negedge clk);
  i_rst_n = 1'b1;
  bira_model_reset(MODEL);
  @(negedge clk);
endtask

// READY AND RESET CHECKS
bit [1:0] reset_history = '0;

always @(posedge clk) begin
  if (i_rst_n && reset_history == 2'b11 && o_record_ready !== 1'b1)
    tb_error("o_record_ready low outside reset");
  if (i_start && (o_busy !== 1'b0 || i_record_valid))
    tb_error("testbench started a test with a record in the engine or offered");
  reset_history = {reset_history[0], i_rst_n};
end

// RECORD MONITOR
// The model takes each record at the edge that hands it to the engine.
always @(posedge clk) begin
  if (i_rst_n && i_record_valid && o_record_ready === 1'b1) begin
    bira_model_record(MODEL, int'(i_record));
    records_taken++;
  end
end

// START OF A TEST
task automatic wait_idle(input string where); /*verilator no_inline_task*/
  int cycles;
  cycles = 0;
  while (o_busy !== 1'b0) begin
    if (cycles == 256) begin
      tb_error($sformatf("%s: o_busy still %b after %0d cycles", where, o_busy, cycles));
      return;
    end
    @(negedge clk);
    cycles++;
  end
endtask

task automatic start_test(input logic [MEMS_PER_CTRL-1:0] slots,
                          input logic [MEMS_PER_CTRL-1:0][REPAIR_W-1:0] shadows); /*verilator no_inline_task*/
  @(negedge clk);
  i_record_valid = 1'b0;
  wait_idle("before a start");
  i_start = 1'b1;
  i_start_slots = slots;
  // The engine reads the shadow until its results are final, so a slot's value changes only
  // at its own start, as the chain lock ensures in the block.
  for (int s = 0; s < MEMS_PER_CTRL; s++) begin
    if (slots[s]) begin
      i_shadow[s] = shadows[s];
      bira_model_start(MODEL, s, shadows[s]);
    end
  end
  @(negedge clk);
  i_start = 1'b0;
  i_start_slots = '0;
endtask

task automatic clear_changed(input logic [MEMS_PER_CTRL-1:0] slots); /*verilator no_inline_task*/
  @(negedge clk);
  i_clear_changed = slots;
  for (int s = 0; s < MEMS_PER_CTRL; s++) if (slots[s]) bira_model_clear_changed(MODEL, s);
  @(negedge clk);
  i_clear_changed = '0;
endtask

// RESULT CHECK
int observed_status[MEMS_PER_CTRL];
logic [REPAIR_W-1:0] observed_solution[MEMS_PER_CTRL];


// Status and changed flags of every slot, then each solution held on
// i_solution_slot and read in the second cycle after it is set.
task automatic check_results(input string where); /*verilator no_inline_task*/
  @(negedge clk);
  i_record_valid = 1'b0;
  wait_idle(where);
  for (int s = 0; s < MEMS_PER_CTRL; s++) begin
    int status;
    int changed;
    status  = bira_model_status(MODEL, s);
    changed = bira_model_changed(MODEL, s);
    checks++;
    observed_status[s] = $isunknown(o_status[s]) ? 3 : int'(o_status[s]);
    if (o_status[s] !== 2'(status))
      tb_error($sformatf("%s: slot %0d status %b, expected %0d", where, s, o_status[s], status));
    if (o_changed[s] !== 1'(changed))
      tb_error($sformatf("%s: slot %0d changed %b, expected %0d", where, s, o_changed[s], changed));
  end
  for (int s = 0; s < MEMS_PER_CTRL; s++) begin
    logic [REPAIR_W-1:0] expected;
    expected = REPAIR_W'(bira_model_solution(MODEL, s));
    i_solution_slot = SLOT_W'(s);
    repeat (2) @(negedge clk);
    checks++;
    observed_solution[s] = o_solution;
    if (o_solution !== expected)
      tb_error($sformatf("%s: slot %0d solution %h, expected %h", where, s, o_solution, expected));
  end
endtask

// FAULT MAPS
// One memory per slot of controller 0 of the March simulator. Faults in the
// main array are also kept as logical cells for the exhaustive allocator.
int map_row_bits[MEMS_PER_CTRL];
int map_col_bits;
int map_width[MEMS_PER_CTRL];
int map_faults[MEMS_PER_CTRL];
int truth_row[MEMS_PER_CTRL][$];
int truth_io[MEMS_PER_CTRL][$];
logic [RECORD_W-1:0] stream[MEMS_PER_CTRL][$];  // records still to feed
logic [RECORD_W-1:0] map_records[MEMS_PER_CTRL][$];

task automatic map_begin(input int row_bits, input int col_bits, input int width); /*verilator no_inline_task*/
  march_reset();
  map_col_bits = col_bits;
  for (int s = 0; s < MEMS_PER_CTRL; s++) begin
    map_row_bits[s] = row_bits;
    map_width[s] = width;
    map_faults[s] = 0;
    truth_row[s].delete();
    truth_io[s].delete();
    stream[s].delete();
    map_records[s].delete();
    if (march_set_memory(s, row_bits, col_bits, width) != 0)
      tb_error($sformatf("March simulator refused memory %0dx%0d", 1 << row_bits, width));
    march_set_collar(s, 1, 0);
  end
endtask

function automatic int map_rows(input int slot); /*verilator no_inline_task*/
  return 1 << map_row_bits[slot];
endfunction

function automatic int map_mux(); /*verilator no_inline_task*/
  return 1 << map_col_bits;
endfunction

function automatic bit map_room(input int slot, input int faults); /*verilator no_inline_task*/
  return map_faults[slot] + faults <= MAX_CELLS;
endfunction

// The spare lines of the shadow value serve the simulated memory
task automatic map_repair(input int slot, input logic [REPAIR_W-1:0] shadow); /*verilator no_inline_task*/
  march_set_repair(slot, int'(shadow[1:0]), value_row(shadow, 0), value_row(shadow, 1),
                   int'(shadow[3:2]), value_io(shadow, 0), value_io(shadow, 1));
endtask

// A row of rows() and rows() + 1 is a spare row, an I/O of width and width + 1 a spare I/O
task automatic fault_cell(input int slot, input int row, input int io, input int column,
                          input int value); /*verilator no_inline_task*/
  if (march_add_fault(slot, FAULT_STUCK, row, io * map_mux() + column, value, 0, 0) != 0) begin
    tb_error($sformatf("March simulator refused a cell fault at %0d/%0d/%0d", row, io, column));
    return;
  end
  map_faults[slot]++;
  if (row < map_rows(slot) && io < map_width[slot]) begin
    truth_row[slot].push_back(row);
    truth_io[slot].push_back(io);
  end
endtask

// Sense amplifier of an I/O, seen in every row and spare row
task automatic fault_io(input int slot, input int io, input int value); /*verilator no_inline_task*/
  if (march_add_fault(slot, FAULT_IO, 0, io, value, 0, 0) != 0) begin
    tb_error($sformatf("March simulator refused an I/O fault at %0d", io));
    return;
  end
  map_faults[slot]++;
  if (io < map_width[slot])
    for (int r = 0; r < map_rows(slot); r++) begin
      truth_row[slot].push_back(r);
      truth_io[slot].push_back(io);
    end
endtask

// Every I/O of columns first to last of a row
task automatic fault_row(input int slot, input int row, input int first, input int last,
                         input int value); /*verilator no_inline_task*/
  for (int k = first; k <= last; k++)
    for (int b = 0; b < map_width[slot]; b++) fault_cell(slot, row, b, k, value);
endtask

// A block of physical cells, clipped at the array's edges
task automatic fault_cluster(input int slot, input int row, input int physical_column,
                             input int height, input int breadth, input int value); /*verilator no_inline_task*/
  for (int r = row; r < row + height && r < map_rows(slot); r++)
    for (int p = physical_column; p < physical_column + breadth; p++)
      if (p < map_width[slot] * map_mux()) fault_cell(slot, r, p / map_mux(), p % map_mux(), value);
endtask

task automatic map_run(); /*verilator no_inline_task*/
  void'(march_run(0));
  for (int s = 0; s < MEMS_PER_CTRL; s++) begin
    stream[s].delete();
    for (int i = 0; i < march_record_count(s); i++)
    stream[s].push_back(RECORD_W'(march_record(s, i)));
    map_records[s] = stream[s];
  end
endtask

// Random faults of a realistic mix: single cells, rows, I/Os and clusters
task automatic map_random(input int slot, input int defects); /*verilator no_inline_task*/
  for (int d = 0; d < defects; d++) begin
    int kind;
    int value;
    kind  = $urandom_range(99);
    value = $urandom_range(1);
    if (kind < 50) begin
      if (map_room(slot, 1))
        fault_cell(slot, $urandom_range(map_rows(slot) - 1), $urandom_range(map_width[slot] - 1),
                   $urandom_range(map_mux() - 1), value);
    end else if (kind < 65) begin
      int first;
      int last;
      first = $urandom_range(map_mux() - 1);
      last  = $urandom_range(1) ? map_mux() - 1 : first;
      if (map_room(slot, map_width[slot] * (last - first + 1)))
        fault_row(slot, $urandom_range(map_rows(slot) - 1), first, last, value);
    end else if (kind < 80) begin
      if (map_room(slot, 1)) fault_io(slot, $urandom_range(map_width[slot] - 1), value);
    end else begin
      int height;
      int breadth;
      height  = $urandom_range(3, 1);
      breadth = $urandom_range(3, 1);
      if (map_room(slot, height * breadth))
        fault_cluster(slot, $urandom_range(map_rows(slot) - 1), $urandom_range(
                      map_width[slot] * map_mux() - 1), height, breadth, value);
    end
  end
endtask

// RECORD FEEDING
// Order of the slots' streams: each slot's records in turn, or interleaved
// at random. A gap of idle cycles comes before a record with the given chance.
localparam int FEED_BY_SLOT = 0;
localparam int FEED_MIXED = 1;

bit feed_abort = 1'b0;

task automatic feed(input int order, input int gap_percent, input int longest_gap = 4); /*verilator no_inline_task*/
  int left;
  int slot;
  left = 0;
  for (int s = 0; s < MEMS_PER_CTRL; s++) left += stream[s].size();
  slot = 0;
  while (left > 0) begin
    logic [RECORD_W-1:0] record;
    if (order == FEED_MIXED) begin
      do slot = $urandom_range(MEMS_PER_CTRL - 1); while (stream[slot].size() == 0);
    end else begin
      while (stream[slot].size() == 0) slot++;
    end
    record = stream[slot].pop_front();
    left--;
    if ($urandom_range(99) < gap_percent) begin
      i_record_valid = 1'b0;
      i_record = {$urandom, $urandom};
      repeat ($urandom_range(longest_gap, 1)) @(negedge clk);
    end
    if (feed_abort) break;
    i_record_valid = 1'b1;
    i_record = record;
    @(negedge clk);
  end
  i_record_valid = 1'b0;
endtask

// Records of one slot in a given order, by hand
task automatic feed_records(input logic [RECORD_W-1:0] records[$]); /*verilator no_inline_task*/
  foreach (records[i]) begin
    i_record_valid = 1'b1;
    i_record = records[i];
    @(negedge clk);
  end
  i_record_valid = 1'b0;
endtask

// ALLOCATOR VERDICT OF ONE SLOT
// Rows whose records name more than two I/Os are whole-row marks.
task automatic alloc_load(input int slot); /*verilator no_inline_task*/
  alloc_reset();
  for (int i = 0; i < truth_row[slot].size(); i++)
    void'(alloc_add_cell(truth_row[slot][i], truth_io[slot][i]));
  for (int i = 0; i < map_records[slot].size(); i++)
    if (map_records[slot][i][0]) void'(alloc_add_whole_row(int'(map_records[slot][i][23:13])));
endtask
