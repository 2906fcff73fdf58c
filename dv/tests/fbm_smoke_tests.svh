// Fail-bitmap smoke tests: March C- over stuck cells, with the entries worked out here.

localparam logic [11:0] FBM_SYNC_WORD = 12'h5A3;

// PIN MONITOR
// Entries are framed by counting valid words in eights, and the eight words of one entry
// must come in consecutive cycles.
bit fbm_collect = 1'b0;
int fbm_word = 0;
logic [127:0] fbm_building;
logic [127:0] fbm_got[$];
longint fbm_first_cycle[$];
longint fbm_cycle = 0;

always @(posedge clk) begin
  fbm_cycle++;
  if (fbm_collect) begin
    if (o_tbus_valid === 1'b1) begin
      if (fbm_word == 0) fbm_first_cycle.push_back(fbm_cycle);
      fbm_building[16*fbm_word+:16] = o_tbus_data;
      if (fbm_word == 7) begin
        fbm_got.push_back(fbm_building);
        fbm_word = 0;
      end else begin
        fbm_word++;
      end
    end else if (o_tbus_valid === 1'b0 && fbm_word != 0) begin
      tb_error($sformatf("gap after word %0d of a fail entry", fbm_word));
      fbm_word = 0;
    end else if (o_tbus_valid !== 1'b0 && o_tbus_valid !== 1'b1) begin
      tb_error("o_tbus_valid unknown while entries are expected");
    end
  end
end

// EXPECTED ENTRIES
typedef struct {
  int row;
  int column;  // physical column
  int value;
} fbm_cell_t;

fbm_cell_t fbm_cells[MEMORIES][$];

function automatic logic [127:0] fbm_entry(int m, int element, int op, int row, int column,
                                           logic [63:0] bits); /*verilator no_inline_task*/
  logic [127:0] entry = '0;
  entry[11:0] = FBM_SYNC_WORD;
  entry[13:12] = 2'(m / SLOTS_PER_CONTROLLER);
  entry[16:14] = 3'(m % SLOTS_PER_CONTROLLER);
  entry[20:17] = 4'(element);
  entry[23:21] = 3'(op);
  entry[34:24] = 11'(row);
  entry[37:35] = 3'(column);
  entry[127:64] = bits;
  return entry;
endfunction

function automatic string fbm_text(logic [127:0] entry); /*verilator no_inline_task*/
  return $sformatf("{ctrl %0d slot %0d element %0d op %0d row %0d column %0d bits %h}",
                   entry[13:12], entry[16:14], entry[20:17], entry[23:21], entry[34:24],
                   entry[37:35], entry[127:64]);
endfunction

// March C- with a solid background and fast-column counting reads every word once in each of
// elements 1 to 5, first operation, expecting 0 in 1, 3 and 5 and 1 in 2 and 4. Elements 3 and
// 4 count down. A stuck cell fails the reads that expect the other value.
function automatic void fbm_expect_march(int m, ref logic [127:0] expected[$]); /*verilator no_inline_task*/
  int mux = 1 << mem_col_bits(m);
  int words = mem_depth(m);
  for (int element = 1; element <= 5; element++) begin
    int expect_value = (element == 2 || element == 4) ? 1 : 0;
    bit down = element == 3 || element == 4;
    for (int i = 0; i < words; i++) begin
      int addr = down ? words - 1 - i : i;
      int row = addr / mux;
      int column = addr % mux;
      logic [63:0] bits = '0;
      foreach (fbm_cells[m][f]) begin
        if (fbm_cells[m][f].row == row && fbm_cells[m][f].column % mux == column &&
            fbm_cells[m][f].value != expect_value) begin
          bits[fbm_cells[m][f].column/mux] = 1'b1;
        end
      end
      if (bits != '0) expected.push_back(fbm_entry(m, element, 0, row, column, bits));
    end
  end
endfunction

task automatic fbm_stuck(input int m, input int row, input int column, input int value); /*verilator no_inline_task*/
  mem_fault(m, FAULT_STUCK, row, column, value);
  fbm_cells[m].push_back('{row, column, value});
endtask

task automatic fbm_configure(input int diagnose, input int target, input int limit); /*verilator no_inline_task*/
  int slots[$];
  logic [1023:0] value = '0;
  value[2:0] = 3'(diagnose);
  value[3] = target[0];
  value[19:4] = 16'(limit);
  slots.push_back(FBM_CONFIG_SLOT);
  mem_open(slots);
  mem_seg_write(FBM_CONFIG_SLOT, value);
  slots.delete();
  mem_open(slots);
endtask

task automatic fbm_status(output logic [1023:0] status); /*verilator no_inline_task*/
  int slots[$];
  slots.push_back(FBM_STATUS_SLOT);
  mem_open(slots);
  mem_seg_read(FBM_STATUS_SLOT, status);
  slots.delete();
  mem_open(slots);
endtask

// Compares the entries of each memory, in order, with the expected ones
task automatic fbm_check(input int memories[$], input int limit_total); /*verilator no_inline_task*/
  int errors = 0;
  int total = 0;
  logic [127:0] expected[$];
  foreach (memories[i]) begin
    int m = memories[i];
    logic [127:0] got[$];
    expected.delete();
    fbm_expect_march(m, expected);
    foreach (fbm_got[e]) begin
      if (fbm_got[e][11:0] != FBM_SYNC_WORD) begin
        if (errors++ < 5) tb_error($sformatf("entry %0d has no sync: %s", e, fbm_text(fbm_got[e])));
      end else if (int'(fbm_got[e][13:12]) * SLOTS_PER_CONTROLLER + int'(fbm_got[e][16:14]) == m) begin
        got.push_back(fbm_got[e]);
      end
    end
    $display("memory %0d: %0d entries, %0d expected", m, got.size(), expected.size());
    total += expected.size();
    if (limit_total < 0 && got.size() != expected.size()) begin
      tb_error($sformatf("memory %0d: %0d entries, expected %0d", m, got.size(), expected.size()));
    end
    for (int e = 0; e < got.size() && e < expected.size(); e++) begin
      if (got[e] !== expected[e] && errors++ < 8) begin
        tb_error($sformatf("memory %0d entry %0d is %s, expected %s", m, e, fbm_text(got[e]),
                           fbm_text(expected[e])));
      end
    end
  end
  if (limit_total >= 0 && fbm_got.size() != limit_total) begin
    tb_error($sformatf("%0d entries on the pins, expected %0d", fbm_got.size(), limit_total));
  end else if (limit_total < 0 && fbm_got.size() != total) begin
    tb_error($sformatf("%0d entries on the pins, expected %0d", fbm_got.size(), total));
  end
endtask

// Starts the three controllers in one scan, so that they run at the same time, and leaves their
// status and FIFO status segments open for the drains
task automatic fbm_start_all(); /*verilator no_inline_task*/
  int slots[$];
  seg_array_t wvalues;
  seg_array_t rvalues;
  for (int c = 0; c < CONTROLLERS; c++) begin
    if (march_run(c) < 0) tb_error($sformatf("March simulator refused controller %0d's run", c));
    for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
      mem_model_clear_log(SLOTS_PER_CONTROLLER * c + j);
      got_records[SLOTS_PER_CONTROLLER*c+j].delete();
    end
    fifo_depth_seen[c] = 0;
    slots.push_back(ctrl_status_slot(c));
    slots.push_back(fifo_status_slot(c));
  end
  mem_open(slots);
  net_chain_locked = 1'b1;
  wvalues = net_shift_back_values();
  for (int c = 0; c < CONTROLLERS; c++) wvalues[ctrl_status_slot(c)] = 1024'(1) << CTRL_START;
  mem_rw_all(wvalues, rvalues);
endtask

// TESTS
// All three controllers diagnosed and failing at once, latency-1 and latency-2 collars, with the
// fault FIFOs in log-only operation so that they fill while entries wait.
task automatic test_fbm_pins(input int limit, input int target = 0); /*verilator no_inline_task*/
  int memories[$] = '{0, 4, 8, 12, 16};
  logic [1023:0] status;
  int expected_total = 0;
  logic [127:0] expected[$];
  mem_init();
  foreach (fbm_cells[m]) fbm_cells[m].delete();
  fbm_got.delete();
  foreach (memories[i]) plan_enable[memories[i]] = 1'b1;
  plan_latency2[4] = 1'b1;
  plan_latency2[12] = 1'b1;

  fbm_stuck(0, 3, 9, 1);
  fbm_stuck(0, 3, 13, 1);
  fbm_stuck(0, 10, 2, 0);
  fbm_stuck(4, 2, 5, 1);
  fbm_stuck(4, 2, 9, 1);
  fbm_stuck(4, 5, 0, 0);
  fbm_stuck(4, 6, 3, 1);
  fbm_stuck(4, 7, 3, 1);
  fbm_stuck(8, 0, 0, 1);
  fbm_stuck(8, 1, 1, 1);
  fbm_stuck(12, 1, 3, 1);
  fbm_stuck(12, 1, 2, 1);
  fbm_stuck(12, 2, 2, 0);
  fbm_stuck(16, 7, 31, 1);
  fbm_stuck(16, 0, 0, 1);

  for (int c = 0; c < CONTROLLERS; c++) mem_configure(c);
  bus_check = target != 0 || !FBM_EN;
  if (FBM_EN) fbm_configure(3'b111, target, limit);
  fbm_collect = 1'b1;
  fbm_start_all();
  for (int c = 0; c < CONTROLLERS; c++) mem_drain(c);
  for (int c = 0; c < CONTROLLERS; c++) mem_check_run(c, 1'b0);
  wait_cycles(20);
  fbm_collect = 1'b0;

  foreach (memories[i]) begin
    expected.delete();
    fbm_expect_march(memories[i], expected);
    expected_total += expected.size();
  end
  if (!FBM_EN || target != 0) begin
    // Nothing reaches the pins, and without the unit the slots stay closed.
    if (fbm_got.size() != 0) tb_error($sformatf("%0d entries on the pins", fbm_got.size()));
    if (!FBM_EN) return;
  end else begin
    fbm_check(memories, limit == 0 ? -1 : (limit < expected_total ? limit : expected_total));
  end
  fbm_status(status);
  $display("status: empty %0d uploaded %0d dropped %0d", status[0], status[16:1], status[32:17]);
  if (status[0] !== 1'b1) tb_error("empty is not 1 after the runs");
  if (target == 0 && int'(status[16:1]) != fbm_got.size()) begin
    tb_error("uploaded differs from the entries seen");
  end
  if (int'(status[16:1]) + int'(status[32:17]) != expected_total) begin
    tb_error($sformatf("uploaded and dropped add up to %0d, expected %0d",
                       int'(status[16:1]) + int'(status[32:17]), expected_total));
  end
endtask

// The same runs with the entries written into a buffer that crosses a 4 KB boundary, with or
// without backpressure on the write channels. The entries are read back from the AXI memory
// model and compared memory by memory.
localparam logic [11:0] FBM_CTRL_ADDR = 12'h050;
localparam logic [11:0] FBM_BASE_ADDR = 12'h054;
localparam logic [11:0] FBM_SIZE_ADDR = 12'h058;
localparam logic [11:0] FBM_WRITTEN_ADDR = 12'h05C;
localparam logic [11:0] FBM_DROPPED_ADDR = 12'h060;
localparam logic [11:0] FBM_STATUS_ADDR = 12'h064;

task automatic fbm_apb_expect(input logic [11:0] addr, input logic [31:0] expected,
                              input string name); /*verilator no_inline_task*/
  logic [31:0] data;
  logic slverr;
  apb_read(addr, data, slverr);
  if (slverr !== 1'b0 || data !== expected) begin
    tb_error($sformatf("%s reads %h (pslverr %b), expected %h", name, data, slverr, expected));
  end
endtask

task automatic test_fbm_writer(input bit backpressure); /*verilator no_inline_task*/
  localparam logic [31:0] BASE = 32'h0001_0F80;
  logic slverr;
  logic [31:0] data;
  int total;
  logic [127:0] expected[$];
  logic [127:0] entry;
  int memories[$] = '{0, 4, 8, 12, 16};

  if (backpressure) u_axi_mem.set_random(8, 40);
  apb_write(FBM_BASE_ADDR, BASE, slverr);
  apb_write(FBM_SIZE_ADDR, 32'd1000, slverr);
  apb_write(FBM_CTRL_ADDR, 32'd1, slverr);
  test_fbm_pins(0, 1);

  total = 0;
  foreach (memories[i]) begin
    expected.delete();
    fbm_expect_march(memories[i], expected);
    total += expected.size();
  end
  fbm_apb_expect(FBM_WRITTEN_ADDR, 32'(total), "FBM_WRITTEN");
  fbm_apb_expect(FBM_DROPPED_ADDR, 32'd0, "FBM_DROPPED");
  fbm_apb_expect(FBM_STATUS_ADDR, 32'b1000, "FBM_STATUS");

  // The buffer read back as if it had come from the pins.
  fbm_got.delete();
  for (int i = 0; i < total; i++) begin
    for (int k = 0; k < 4; k++) entry[32*k+:32] = u_axi_mem.read_word(BASE + 32'(16 * i + 4 * k));
    fbm_got.push_back(entry);
  end
  fbm_check(memories, -1);
endtask

task automatic run_fbm_smoke_test(input string name, output bit found); /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "fbm_smoke_pins": test_fbm_pins(0);
    "fbm_smoke_limit": test_fbm_pins(5);
    "fbm_smoke_memory": test_fbm_pins(0, 1);
    "fbm_smoke_writer": test_fbm_writer(1'b0);
    "fbm_smoke_writer_busy": test_fbm_writer(1'b1);
    default: found = 1'b0;
  endcase
endtask
