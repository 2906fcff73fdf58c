// Memory models on the macro ports, the system-port driver and the March simulator imports.

// MARCH SIMULATOR
import "DPI-C" function void march_reset();
import "DPI-C" function int march_set_memory(input int mem, input int row_bits, input int col_bits,
                                             input int width);
import "DPI-C" function void march_set_collar(input int mem, input int enable, input int group);
import "DPI-C" function void march_set_element(input int controller, input int element,
                                               input int value);
import "DPI-C" function void march_set_control(input int controller, input int last,
                                               input int background, input int fast_row,
                                               input int xor_mask);
import "DPI-C" function void march_set_repair(input int mem, input int row_en, input int row0,
                                              input int row1, input int io_en, input int io0,
                                              input int io1);
import "DPI-C" function int march_add_fault(input int mem, input int kind, input int row,
                                            input int column, input int value,
                                            input int aggressor_row, input int aggressor_column);
import "DPI-C" function void march_clear_faults(input int mem);
import "DPI-C" function void march_write(input int mem, input int addr, input longint data);
import "DPI-C" function longint march_read(input int mem, input int addr);
import "DPI-C" function int march_run(input int controller);
import "DPI-C" function int march_depth(input int controller, input int group);
import "DPI-C" function int march_record_count(input int mem);
import "DPI-C" function int march_record(input int mem, input int index);
import "DPI-C" function int march_access_count(input int mem);
import "DPI-C" function int march_access_addr(input int mem, input int index);
import "DPI-C" function int march_access_write(input int mem, input int index);
import "DPI-C" function longint march_access_wdata(input int mem, input int index);
import "DPI-C" function int march_access_step(input int mem, input int index);
import "DPI-C" function longint march_pause_duration(input int code);
import "DPI-C" function int march_refused(input int controller);
import "DPI-C" function longint march_access_time(input int mem, input int index);
import "DPI-C" function int march_access_element(input int mem, input int index);
import "DPI-C" function int march_access_operation(input int mem, input int index);
import "DPI-C" function longint march_access_fail(input int mem, input int index);
import "DPI-C" function longint march_group_first(input int controller, input int group);
import "DPI-C" function longint march_group_last(input int controller, input int group);
import "DPI-C" function longint march_group_end(input int controller, input int group);
import "DPI-C" function longint march_group_grant(input int controller, input int group);
import "DPI-C" function longint march_group_pause(input int controller, input int group);
import "DPI-C" function int march_add_retention(input int mem, input int row, input int column,
                                                input int value, input longint cycles);
import "DPI-C" function longint march_longest_gap(input int mem, input int addr);
import "DPI-C" function int march_retention_found(input int mem);
import "DPI-C" function void march_set_latency2(input int mem, input int on);
import "DPI-C" function void march_record_rule(input int on);
import "DPI-C" function int march_access_delayed(input int mem, input int index);

// FAULT KINDS
localparam int FAULT_STUCK = 0;
localparam int FAULT_NO_RISE = 1;
localparam int FAULT_NO_FALL = 2;
localparam int FAULT_COUPLE_RISE = 3;
localparam int FAULT_COUPLE_FALL = 4;
localparam int FAULT_IO = 5;
localparam int FAULT_RETENTION = 6;

localparam int MEMORIES = 24;
localparam int CONTROLLERS = 3;
localparam int SLOTS_PER_CONTROLLER = 8;

// MEMORY GEOMETRY
// Row and I/O bits come from the setup library's copy of the specification's
// tables, not from the package.
`ifdef DEFAULT_TABLE
function automatic int mem_col_bits(input int m);
  return m < 8 ? 3 : 2;
endfunction

function automatic int mem_width(input int m);
  return m < 16 ? 64 : 32;
endfunction
`else
function automatic int mem_col_bits(input int m);
  return (m >= 8 && m < 16) ? 1 : 2;
endfunction

function automatic int mem_width(input int m);
  if (m < 6) return 16;
  if (m < 16) return 8;
  return 32;
endfunction
`endif

function automatic int mem_depth(input int m); /*verilator no_inline_task*/
  return 1 << (spec_row_bits(m) + mem_col_bits(m));
endfunction

// MEMORY MODELS
for (genvar m = 0; m < MEMORIES; m++) begin : g_mem
  shk_mem_model #(
    .ROW_BITS(spec_row_bits(m)),
    .COL_BITS(mem_col_bits(m)),
    .WIDTH(mem_width(m))
  ) u_model (
    .clk(clk),
    .ce(o_mem_ce[m]),
    .we(o_mem_we[m]),
    .addr(o_mem_addr[m]),
    .wdata(o_mem_wdata[m]),
    .rdata(i_mem_rdata[m]),
    .row_en(o_mem_row_en[m]),
    .row(o_mem_row[m]),
    .io_en(o_mem_io_en[m]),
    .io(o_mem_io[m])
  );
end

// The generate index must be a constant, so every call goes through this case.
`define SHK_MEM_DISPATCH(CALL) \
  case (m) \
    0: g_mem[0].u_model.CALL; \
    1: g_mem[1].u_model.CALL; \
    2: g_mem[2].u_model.CALL; \
    3: g_mem[3].u_model.CALL; \
    4: g_mem[4].u_model.CALL; \
    5: g_mem[5].u_model.CALL; \
    6: g_mem[6].u_model.CALL; \
    7: g_mem[7].u_model.CALL; \
    8: g_mem[8].u_model.CALL; \
    9: g_mem[9].u_model.CALL; \
    10: g_mem[10].u_model.CALL; \
    11: g_mem[11].u_model.CALL; \
    12: g_mem[12].u_model.CALL; \
    13: g_mem[13].u_model.CALL; \
    14: g_mem[14].u_model.CALL; \
    15: g_mem[15].u_model.CALL; \
    16: g_mem[16].u_model.CALL; \
    17: g_mem[17].u_model.CALL; \
    18: g_mem[18].u_model.CALL; \
    19: g_mem[19].u_model.CALL; \
    20: g_mem[20].u_model.CALL; \
    21: g_mem[21].u_model.CALL; \
    22: g_mem[22].u_model.CALL; \
    23: g_mem[23].u_model.CALL; \
    default: tb_error($sformatf("no memory %0d", m)); \
  endcase

// The same dispatch for a function whose value goes to TARGET
`define SHK_MEM_VALUE(TARGET, CALL) \
  case (m) \
    0: TARGET = g_mem[0].u_model.CALL; \
    1: TARGET = g_mem[1].u_model.CALL; \
    2: TARGET = g_mem[2].u_model.CALL; \
    3: TARGET = g_mem[3].u_model.CALL; \
    4: TARGET = g_mem[4].u_model.CALL; \
    5: TARGET = g_mem[5].u_model.CALL; \
    6: TARGET = g_mem[6].u_model.CALL; \
    7: TARGET = g_mem[7].u_model.CALL; \
    8: TARGET = g_mem[8].u_model.CALL; \
    9: TARGET = g_mem[9].u_model.CALL; \
    10: TARGET = g_mem[10].u_model.CALL; \
    11: TARGET = g_mem[11].u_model.CALL; \
    12: TARGET = g_mem[12].u_model.CALL; \
    13: TARGET = g_mem[13].u_model.CALL; \
    14: TARGET = g_mem[14].u_model.CALL; \
    15: TARGET = g_mem[15].u_model.CALL; \
    16: TARGET = g_mem[16].u_model.CALL; \
    17: TARGET = g_mem[17].u_model.CALL; \
    18: TARGET = g_mem[18].u_model.CALL; \
    19: TARGET = g_mem[19].u_model.CALL; \
    20: TARGET = g_mem[20].u_model.CALL; \
    21: TARGET = g_mem[21].u_model.CALL; \
    22: TARGET = g_mem[22].u_model.CALL; \
    23: TARGET = g_mem[23].u_model.CALL; \
    default: tb_error($sformatf("no memory %0d", m)); \
  endcase

// MODEL ACCESS
task automatic mem_model_clear(input int m); /*verilator no_inline_task*/
  `SHK_MEM_DISPATCH(clear())
endtask

task automatic mem_model_clear_log(input int m); /*verilator no_inline_task*/
  `SHK_MEM_DISPATCH(clear_log())
endtask

task automatic mem_model_latency(input int m, input int latency); /*verilator no_inline_task*/
  `SHK_MEM_DISPATCH(set_latency(latency))
endtask

task automatic mem_model_fill_unused(input int m, input bit value); /*verilator no_inline_task*/
  `SHK_MEM_DISPATCH(set_fill_unused(value))
endtask

task automatic mem_model_fault(input int m, input int kind, input int row, input int column,
                               input int value, input int aggressor_row,
                               input int aggressor_column); /*verilator no_inline_task*/
  `SHK_MEM_DISPATCH(add_fault(kind, row, column, value, aggressor_row, aggressor_column))
endtask

task automatic mem_model_log_size(input int m, output int size); /*verilator no_inline_task*/
  `SHK_MEM_DISPATCH(get_log_size(size))
endtask

task automatic mem_model_errors(input int m, output int errors); /*verilator no_inline_task*/
  `SHK_MEM_DISPATCH(get_errors(errors))
endtask

task automatic mem_model_access(input int m, input int index, output longint cycle,
                                output bit write, output logic [13:0] addr,
                                output logic [63:0] wdata); /*verilator no_inline_task*/
  `SHK_MEM_DISPATCH(get_access(index, cycle, write, addr, wdata))
endtask

task automatic mem_model_retention(input int m, input int row, input int column, input int value,
                                   input longint limit); /*verilator no_inline_task*/
  `SHK_MEM_DISPATCH(add_retention(row, column, value, limit))
endtask

// Injects one fault into both the memory model and the March simulator
task automatic mem_fault(input int m, input int kind, input int row, input int column,
                         input int value, input int aggressor_row = 0,
                         input int aggressor_column = 0); /*verilator no_inline_task*/
  mem_model_fault(m, kind, row, column, value, aggressor_row, aggressor_column);
  if (march_add_fault(m, kind, row, column, value, aggressor_row, aggressor_column) != 0)
    tb_error($sformatf("March simulator refused fault %0d on memory %0d", kind, m));
endtask

// Data-retention fault on a physical cell, in both models
task automatic mem_retention(input int m, input int row, input int column, input int value,
                             input longint limit); /*verilator no_inline_task*/
  mem_model_retention(m, row, column, value, limit);
  if (march_add_retention(m, row, column, value, limit) != 0)
    tb_error($sformatf("March simulator refused a retention fault on memory %0d", m));
endtask

// PAUSE MICROCODE
// Element code of a pause of (16 + mantissa) * 2^(min(exponent, 18) + 2) cycles
function automatic int pause_code(int mantissa, int exponent); /*verilator no_inline_task*/
  return ((exponent & 31) << 8) | ((mantissa & 15) << 4);
endfunction

// ACCESS TIMES AT THE MACRO PORTS
// Cycle of access index of memory m, and the size of its log
function automatic longint mem_access_cycle(int m, int index); /*verilator no_inline_task*/
  longint cycle = -1;
  `SHK_MEM_VALUE(cycle, access_cycle(index))
  return cycle;
endfunction

function automatic int mem_log_length(int m); /*verilator no_inline_task*/
  int size = 0;
  `SHK_MEM_VALUE(size, log_length())
  return size;
endfunction

// Compares every access time of memory m, relative to its first access, with
// the March simulator's timing. Returns the number of differences.
function automatic int mem_check_times(int m, string label, int shown = 4); /*verilator no_inline_task*/
  int size;
  int errors = 0;
  longint base_seen;
  longint base_model;
  size = mem_log_length(m);
  if (size == 0 || size != march_access_count(m)) begin
    tb_error($sformatf("%s: memory %0d made %0d accesses, expected %0d", label, m, size,
                       march_access_count(m)));
    return 1;
  end
  base_seen = mem_access_cycle(m, 0);
  base_model = march_access_time(m, 0);
  for (int i = 1; i < size; i++) begin
    longint seen = mem_access_cycle(m, i) - base_seen;
    longint expected = march_access_time(m, i) - base_model;
    if (seen != expected) begin
      if (errors < shown) begin
        tb_error($sformatf(
                 "%s: memory %0d access %0d (element %0d operation %0d) in cycle %0d after the first, expected %0d",
                 label, m, i, march_access_element(m, i), march_access_operation(m, i), seen,
                 expected));
      end
      errors++;
    end
  end
  if (errors > shown) tb_error($sformatf("%s: memory %0d, %0d access times differ", label, m, errors));
  return errors;
endfunction

// SYSTEM PORT
initial begin
  i_sys_ce = '0;
  i_sys_we = '0;
  i_sys_addr = '0;
  i_sys_wdata = '0;
end

// Drives one request in the second half of a cycle and reports whether o_mem_ready let it in
task automatic sys_access(input int m, input bit write, input int addr, input logic [63:0] wdata,
                          output bit accepted); /*verilator no_inline_task*/
  @(negedge clk);
  i_sys_ce[m] = 1'b1;
  i_sys_we[m] = write;
  i_sys_addr[m] = 14'(addr);
  i_sys_wdata[m] = wdata;
  accepted = o_mem_ready[m];
  @(negedge clk);
  i_sys_ce[m] = 1'b0;
  i_sys_we[m] = 1'b0;
  i_sys_addr[m] = '0;
  i_sys_wdata[m] = '0;
endtask

task automatic sys_write(input int m, input int addr, input logic [63:0] wdata,
                         output bit accepted); /*verilator no_inline_task*/
  sys_access(m, 1'b1, addr, wdata, accepted);
endtask

// The data is taken at the read latency the test gave the memory model
task automatic sys_read(input int m, input int addr, input int latency, output logic [63:0] rdata,
                        output bit accepted); /*verilator no_inline_task*/
  sys_access(m, 1'b0, addr, '0, accepted);
  repeat (latency - 1) @(negedge clk);
  rdata = i_mem_rdata[m];
endtask

// PORT MONITOR
logic [MEMORIES-1:0] mem_ready_before = '0;
int mem_monitor_errors = 0;
bit mem_reset_sampled = 1'b0;
bit mem_reset_before = 1'b0;

// The reset is synchronous, so the outputs obey it from the cycle after the
// first edge that samples it low, and are unknown before the very first one.
always @(posedge clk) begin
  if (!mem_reset_sampled) begin
    mem_reset_sampled = !i_rst_n;
  end else for (int m = 0; m < MEMORIES; m++) begin
    if (!i_rst_n && mem_reset_before && (o_mem_ce[m] !== 1'b0 || o_mem_ready[m] !== 1'b0)) begin
      mem_monitor_errors++;
      tb_error($sformatf("memory %0d: enable or ready not low during reset", m));
    end else if (o_mem_ready[m] === 1'b1) begin
      if (o_mem_ce[m] !== i_sys_ce[m] ||
          (i_sys_ce[m] && (o_mem_we[m] !== i_sys_we[m] || o_mem_addr[m] !== i_sys_addr[m] ||
                           (i_sys_we[m] && o_mem_wdata[m] !== i_sys_wdata[m])))) begin
        mem_monitor_errors++;
        tb_error($sformatf("memory %0d: macro inputs do not follow the system port while ready",
                           m));
      end
    end else if (o_mem_ready[m] === 1'b0 && o_mem_ce[m] === 1'b1 && mem_ready_before[m]) begin
      mem_monitor_errors++;
      tb_error($sformatf("memory %0d: test access in the cycle after o_mem_ready fell", m));
    end
    mem_ready_before[m] = o_mem_ready[m] === 1'b1;
  end
  mem_reset_before = !i_rst_n;
end
