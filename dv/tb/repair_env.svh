// Fuse and repair helpers shared by the analysis and fuse-manager tests.

// ANALYSIS MODEL
import "DPI-C" function void bira_model_reset(input int ctrl);
import "DPI-C" function void bira_model_start(input int ctrl, input int slot,
                                              input longint shadow);
import "DPI-C" function void bira_model_record(input int ctrl, input int record);
import "DPI-C" function int bira_model_status(input int ctrl, input int slot);
import "DPI-C" function int bira_model_changed(input int ctrl, input int slot);
import "DPI-C" function longint bira_model_solution(input int ctrl, input int slot);
import "DPI-C" function void bira_model_clear_changed(input int ctrl, input int slot);

// FUSE MODEL
import "DPI-C" function void fuse_model_table(input int default_table);
import "DPI-C" function int fuse_crc8(input longint bits, input int count);
import "DPI-C" function int fuse_record_length(input int mem, input longint value);
import "DPI-C" function longint fuse_value_recorded(input int mem, input longint value);
import "DPI-C" function void fuse_image_clear();
import "DPI-C" function void fuse_image_set_word(input int word, input int value);
import "DPI-C" function int fuse_image_word(input int word);
import "DPI-C" function int fuse_image_bit(input int k);
import "DPI-C" function void fuse_image_set_bit(input int k, input int value);
import "DPI-C" function int fuse_image_cursor();
import "DPI-C" function void fuse_image_seek(input int position);
import "DPI-C" function int fuse_image_append_raw(input longint bits, input int count);
import "DPI-C" function int fuse_image_append(input int mem, input longint value);
import "DPI-C" function int fuse_image_append_skip();
import "DPI-C" function int fuse_parse();
import "DPI-C" function int fuse_parse_error();
import "DPI-C" function int fuse_load_error();
import "DPI-C" function int fuse_used();
import "DPI-C" function int fuse_record_count();
import "DPI-C" function int fuse_record_start(input int i);
import "DPI-C" function int fuse_record_skip(input int i);
import "DPI-C" function int fuse_record_mem(input int i);
import "DPI-C" function longint fuse_loaded_value(input int mem);
import "DPI-C" function int fuse_chain_word(input int word);
import "DPI-C" function void fuse_program_clear();
import "DPI-C" function void fuse_program_set(input int mem, input longint value);
import "DPI-C" function int fuse_program(input int list_end);
import "DPI-C" function int fuse_program_word(input int word);
import "DPI-C" function int fuse_program_skips();
import "DPI-C" function int fuse_program_end();
import "DPI-C" function int fuse_program_records();
import "DPI-C" function int fuse_program_record_start(input int i);
import "DPI-C" function int fuse_program_record_length(input int i);
import "DPI-C" function int fuse_program_record_skip(input int i);
import "DPI-C" function int fuse_program_record_mem(input int i);
import "DPI-C" function int fuse_program_stuck(input int stuck);
import "DPI-C" function int fuse_program_must_word(input int word);
import "DPI-C" function int fuse_program_may_word(input int word);
import "DPI-C" function int fuse_program_compare();
import "DPI-C" function int fuse_program_mismatch_compare(input int stuck);
import "DPI-C" function void fuse_otp_log_clear();
import "DPI-C" function void fuse_otp_log(input int write, input int word, input int data);
import "DPI-C" function int fuse_program_check_order(input int code, input int stuck);
import "DPI-C" function int fuse_partial_compare(input int list_end);
import "DPI-C" function int fuse_program_bound(input int latency, input int ready_low);
import "DPI-C" function int fuse_program_time(input int latency, input int ready_low);
import "DPI-C" function int fuse_program_empty_words();
import "DPI-C" function string fuse_message();

// LOADER STATUS FIELDS
localparam int LOADER_APPLY = 0;
localparam int LOADER_PROGRAM = 1;
localparam int LOADER_LOAD_BUSY = 2;
localparam int LOADER_LOAD_DONE = 3;
localparam int LOADER_LOAD_ERROR = 4;
localparam int LOADER_APPLY_BUSY = 5;
localparam int LOADER_PROGRAM_BUSY = 6;
localparam int LOADER_PROGRAM_DONE = 7;

localparam int PROGRAM_OK = 0;
localparam int PROGRAM_LOAD_ERROR = 1;
localparam int PROGRAM_FULL = 2;
localparam int PROGRAM_MISMATCH = 3;
localparam int PROGRAM_DISABLED = 4;
localparam int PROGRAM_BUSY = 5;

localparam int LOAD_LIMIT = 2000;  // the specification's load time for a full fuse
localparam int LOADER_POLLS = 200;

function automatic int loader_program_error(logic [1023:0] status); /*verilator no_inline_task*/
  return int'(status[10:8]);
endfunction

function automatic int loader_fuse_used(logic [1023:0] status); /*verilator no_inline_task*/
  return int'(status[21:11]);
endfunction

function automatic logic [MEMORIES-1:0] loader_unfused(logic [1023:0] status); /*verilator no_inline_task*/
  return status[45:22];
endfunction

// ANALYSIS FIELDS OF THE FAULT FIFO STATUS
localparam int FIFO_ANALYSIS_BUSY = 57;

function automatic logic [2:0] fifo_result(logic [1023:0] status, int slot); /*verilator no_inline_task*/
  return status[33+3*slot+:3];
endfunction

// REPAIR STATE
// What the design should hold: each memory's shadow value in repair value
// format, the unfused bits and the end of the fuse list.
logic [37:0] repair_value[MEMORIES];
logic [MEMORIES-1:0] repair_unfused;
int repair_fuse_used;
bit repair_load_error;
int repair_load_cycles;  // cycles of the last load, counted as the specification does

function automatic logic [37:0] repair_value_of(int row_en, int row0, int row1, int io_en,
                                                int io0, int io1); /*verilator no_inline_task*/
  logic [37:0] value = '0;
  value[1:0]   = 2'(row_en);
  value[3:2]   = 2'(io_en);
  value[14:4]  = 11'(row0);
  value[25:15] = 11'(row1);
  value[31:26] = 6'(io0);
  value[37:32] = 6'(io1);
  return value;
endfunction

function automatic string repair_text(logic [37:0] value); /*verilator no_inline_task*/
  return $sformatf(
      "{rows %b %0d %0d, I/Os %b %0d %0d}",
      value[1:0],
      value[14:4],
      value[25:15],
      value[3:2],
      value[31:26],
      value[37:32]
  );
endfunction

function automatic logic [1023:0] repair_chain(); /*verilator no_inline_task*/
  logic [1023:0] chain = '0;
  for (int m = 0; m < MEMORIES; m++) begin
    logic [37:0] v = repair_value[m];
    chain = chain_with_repair(
        chain, m, int'(v[1:0]), int'(v[14:4]), int'(v[25:15]), int'(v[3:2]), int'(v[31:26]),
        int'(v[37:32])
    );
  end
  return chain;
endfunction

// Gives the setup model and the March simulator the repairs the design should hold
function automatic void repair_sync(); /*verilator no_inline_task*/
  logic [1023:0] chain = repair_chain();
  net_model_set(CHAIN_SLOT, chain);
  shk_tb.plan_chain = chain & seg_mask(CHAIN_SLOT);
  for (int m = 0; m < MEMORIES; m++) begin
    logic [37:0] v = repair_value[m];
    march_set_repair(m, int'(v[1:0]), int'(v[14:4]), int'(v[25:15]), int'(v[3:2]),
                     int'(v[31:26]), int'(v[37:32]));
  end
endfunction

function automatic void repair_check_ports(string step); /*verilator no_inline_task*/
  int errors_before = tb_error_count;
  chain_check_ports(repair_chain());
  if (tb_error_count != errors_before) tb_error($sformatf("%s: repair ports differ", step));
endfunction

// OTP CONTENT
function automatic void otp_to_model(); /*verilator no_inline_task*/
  for (int w = 0; w < OTP_WORDS; w++) fuse_image_set_word(w, int'(u_otp.get_word(w)));
endfunction

function automatic void model_to_otp(); /*verilator no_inline_task*/
  for (int w = 0; w < OTP_WORDS; w++) u_otp.set_word(w, OTP_DATA_W'(fuse_image_word(w)));
endfunction

// Decodes the OTP as a load would, and takes the result as the expected state
function automatic void repair_expect_load(); /*verilator no_inline_task*/
  logic [1023:0] from_words = '0;
  otp_to_model();
  void'(fuse_parse());
  for (int m = 0; m < MEMORIES; m++) repair_value[m] = 38'(fuse_loaded_value(m));
  repair_unfused = '0;
  repair_fuse_used = fuse_used();
  repair_load_error = fuse_load_error() != 0;
  // the decoder's own chain must agree with the fields placed by the testbench
  for (int w = 0; w < 32; w++) from_words[32*w+:32] = 32'(fuse_chain_word(w));
  if ((from_words & seg_mask(CHAIN_SLOT)) !== (repair_chain() & seg_mask(CHAIN_SLOT))) begin
    tb_error("fuse decoder chain and testbench chain differ");
  end
endfunction

function automatic void repair_model_reset(); /*verilator no_inline_task*/
  for (int c = 0; c < CONTROLLERS; c++) bira_model_reset(c);
endfunction

// ANALYSIS AND LOADER MONITORS
// Only Program writes the OTP, and the loader owns the chain all through it,
// so no memory may be ready while a program request is up.
bit repair_sys_watch = 1'b0;  // no March runs, so a macro enable needs o_mem_ready

always @(posedge clk) begin
  if (i_rst_n === 1'b1 && o_otp_req === 1'b1 && o_otp_we === 1'b1 && o_mem_ready !== '0) begin
    tb_error($sformatf("o_mem_ready %b while an OTP program request is up", o_mem_ready));
  end
  if (repair_sys_watch) begin
    for (int m = 0; m < MEMORIES; m++) begin
      if (o_mem_ready[m] !== 1'b1 && o_mem_ce[m] !== 1'b0) begin
        tb_error($sformatf("memory %0d enabled while not ready and no March runs", m));
      end
    end
  end
end

// Read requests on every memory while repair_sys_watch is set, so that the
// monitor above sees them dropped
initial begin : repair_sys_driver
  forever begin
    @(negedge clk);
    if (repair_sys_watch) begin
      for (int m = 0; m < MEMORIES; m++) begin
        i_sys_ce[m] = 1'b1;
        i_sys_we[m] = 1'b0;
        i_sys_addr[m] = 14'($urandom_range(mem_depth(m) - 1));
      end
    end
  end
end

// Ends the requests before the next rising edge, so that no memory that has
// become ready takes one
task automatic repair_sys_stop(); /*verilator no_inline_task*/
  repair_sys_watch = 1'b0;
  @(negedge clk);
  i_sys_ce = '0;
  i_sys_addr = '0;
endtask

// Counts cycles with every memory held while watched
bit repair_hold_watch = 1'b0;
int repair_hold_cycles = 0;

always @(posedge clk) begin
  if (repair_hold_watch && o_mem_ready === '0) repair_hold_cycles++;
end

// LOAD
// Cycle count from the first cycle with the reset released (cycle 0), and the
// first cycle in which every memory is ready
int repair_cycle = -1;
int repair_ready_cycle = -1;

always @(negedge clk) begin
  if (i_rst_n !== 1'b1) begin
    repair_cycle = -1;
    repair_ready_cycle = -1;
  end else begin
    repair_cycle++;
    if (repair_ready_cycle < 0 && o_mem_ready === '1) repair_ready_cycle = repair_cycle;
  end
end

task automatic repair_wait_load(output int cycles, input int limit = 20000); /*verilator no_inline_task*/
  @(negedge clk);
  while (repair_ready_cycle < 0 && repair_cycle < limit) @(negedge clk);
  cycles = repair_ready_cycle;
  if (cycles < 0) tb_error($sformatf("memories not ready %0d cycles after reset", limit));
endtask

// LOADER ACCESS
task automatic loader_open(); /*verilator no_inline_task*/
  int slots[$];
  slots.push_back(LOADER_CONFIG_SLOT);
  slots.push_back(LOADER_STATUS_SLOT);
  if (!net_sib_open[LOADER_CONFIG_SLOT] || !net_sib_open[LOADER_STATUS_SLOT]) mem_open(slots);
endtask

task automatic loader_read(output logic [1023:0] status); /*verilator no_inline_task*/
  loader_open();
  mem_seg_read(LOADER_STATUS_SLOT, status);
endtask

task automatic loader_enable(input bit enable); /*verilator no_inline_task*/
  loader_open();
  if (net_config[LOADER_CONFIG_SLOT][0] !== enable) mem_seg_write(LOADER_CONFIG_SLOT, 1024'(enable));
endtask

// Checks everything the loader status shows against the expected state
function automatic void loader_check(logic [1023:0] status, string step); /*verilator no_inline_task*/
  if (status[LOADER_LOAD_BUSY] !== 1'b0 || status[LOADER_LOAD_DONE] !== 1'b1 ||
      status[LOADER_LOAD_ERROR] !== repair_load_error || status[LOADER_APPLY_BUSY] !== 1'b0 ||
      status[LOADER_PROGRAM_BUSY] !== 1'b0 || status[1:0] !== 2'b00) begin
    tb_error($sformatf(
             "%s: loader status bits 7:0 %b, expected load_done 1 and load_error %b",
             step,
             status[7:0],
             repair_load_error
             ));
  end
  if (loader_fuse_used(status) != repair_fuse_used) begin
    tb_error($sformatf(
             "%s: fuse_used %0d, expected %0d", step, loader_fuse_used(status), repair_fuse_used));
  end
  if (loader_unfused(status) !== repair_unfused) begin
    tb_error($sformatf(
             "%s: unfused %h, expected %h", step, loader_unfused(status), repair_unfused));
  end
endfunction

// Reads the chain through its SIB, which the setup model checks against the
// expected repairs, and the repair ports
task automatic repair_read_chain(input string step); /*verilator no_inline_task*/
  int slots[$];
  int errors_before = tb_error_count;
  logic [1023:0] value;
  repair_sync();
  slots.push_back(CHAIN_SLOT);
  mem_open(slots);
  if (!net_sib_open[CHAIN_SLOT]) tb_error($sformatf("%s: the chain SIB did not open", step));
  mem_seg_read(CHAIN_SLOT, value);
  slots.delete();
  mem_open(slots);
  chain_check_ports(repair_chain());
  if (tb_error_count != errors_before) tb_error($sformatf("%s: repair chain differs", step));
endtask

// RESTARTED LOAD
// A change of master that closes the open chain SIB restarts the fuse load.
// The load reads the whole OTP again and holds every memory until it ends, and
// the chain then holds the fuse content, whatever the interrupted scan shifted.
task automatic repair_expect_reload(input int reads_before, input string step,
                                    input int limit = 4 * LOAD_LIMIT); /*verilator no_inline_task*/
  int waited = 0;
  int reads;
  while (o_mem_ready !== '1 && waited < limit) begin
    @(negedge clk);
    waited++;
    if (o_mem_ready !== '0 && o_mem_ready !== '1) begin
      tb_error($sformatf("%s: o_mem_ready %b during the restarted load", step, o_mem_ready));
      break;
    end
  end
  reads = u_otp.read_count - reads_before;
  if (o_mem_ready !== '1) tb_error($sformatf("%s: memories not ready %0d cycles later", step, limit));
  if (reads < OTP_WORDS) begin
    tb_error($sformatf("%s: %0d OTP reads, the restarted load reads all %0d words", step, reads,
                       OTP_WORDS));
  end
  $display("%s: memories ready after %0d cycles and %0d OTP reads", step, waited, reads);
  repair_expect_load();
  repair_sync();
  repair_check_ports(step);
endtask

// After a reset: the load, its time, then the status and chain against the decoder
task automatic do_repair_load(input bit read_chain); /*verilator no_inline_task*/
  logic [1023:0] status;
  repair_model_reset();
  repair_expect_load();
  repair_wait_load(repair_load_cycles);
  $display("load of %0d fuse bits ended in cycle %0d", repair_fuse_used, repair_load_cycles);
  repair_check_ports("after the load");
  loader_read(status);
  loader_check(status, "after the load");
  if (read_chain) repair_read_chain("after the load");
  repair_sync();
endtask

// Requests Apply and waits for it. Taken or not, what changed comes from the
// analysis model and the expected state.
task automatic do_repair_apply(input bit refused, input bit check_hold); /*verilator no_inline_task*/
  logic [1023:0] status;
  int polls = 0;
  if (!refused) begin
    for (int c = 0; c < CONTROLLERS; c++) begin
      for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
        int m = SLOTS_PER_CONTROLLER * c + j;
        if (bira_model_changed(c, j) != 0) begin
          repair_value[m] = 38'(bira_model_solution(c, j));
          repair_unfused[m] = 1'b1;
          bira_model_clear_changed(c, j);
          $display("Apply: memory %0d takes %s", m, repair_text(repair_value[m]));
        end
      end
    end
  end
  loader_open();
  repair_hold_cycles = 0;
  repair_hold_watch = check_hold;
  repair_sys_watch = check_hold;
  mem_seg_rw(LOADER_STATUS_SLOT, 1024'(1) << LOADER_APPLY, status);
  do begin
    mem_seg_read(LOADER_STATUS_SLOT, status);
    polls++;
  end while (status[LOADER_APPLY_BUSY] === 1'b1 && polls < LOADER_POLLS);
  repair_hold_watch = 1'b0;
  if (check_hold) repair_sys_stop();
  if (check_hold && repair_hold_cycles < seg_width(CHAIN_SLOT)) begin
    tb_error($sformatf(
             "memories held %0d cycles during Apply, the chain has %0d bits",
             repair_hold_cycles,
             seg_width(CHAIN_SLOT)
             ));
  end
  if (status[LOADER_APPLY_BUSY] !== 1'b0) tb_error("Apply did not end");
  if (loader_unfused(status) !== repair_unfused) begin
    tb_error($sformatf(
             "after Apply: unfused %h, expected %h", loader_unfused(status), repair_unfused));
  end
  repair_sync();
  repair_check_ports(refused ? "after a refused Apply" : "after Apply");
endtask

// PROGRAM OVER APB
// With repair_program_apb set, Program is requested through FUSE_CMD, so that
// its command cycle is the access phase of the write at the ports. Its end is
// taken as the first cycle after the command with o_irq high, while fuse_done
// is the only enabled interrupt.
bit repair_program_apb = 1'b0;
longint repair_program_command = -1;
longint repair_program_end = -1;
bit repair_end_watch = 1'b0;
localparam int PROGRAM_END_LIMIT = 200000;  // cycles to wait for o_irq after the command

always @(posedge clk) begin
  if (repair_end_watch && repair_program_end < 0 && o_irq === 1'b1) repair_program_end = bus_cycle;
end

task automatic repair_program_request_apb(); /*verilator no_inline_task*/
  logic [31:0] rdata;
  logic slverr;
  reg_write("IRQ_ENABLE", reg_put("IRQ_ENABLE.fuse_done", 1));
  reg_write("IRQ_STATUS", reg_put("IRQ_STATUS.fuse_done", 1));
  if (o_irq !== 1'b0) tb_error($sformatf("o_irq %b before the Program request", o_irq));
  repair_program_end = -1;
  repair_end_watch = 1'b1;
  apb_transfer(1'b1, reg_addr("FUSE_CMD"),
               reg_put("FUSE_CMD.program", 1) | reg_put("FUSE_CMD.key", regs_key()), -1, rdata,
               slverr);
  repair_program_command = apb_done_cycle;
  if (slverr !== 1'b0) tb_error($sformatf("write of FUSE_CMD: pslverr %b", slverr));
  while (repair_program_end < 0 && bus_cycle - repair_program_command < PROGRAM_END_LIMIT) begin
    @(negedge clk);
  end
  repair_end_watch = 1'b0;
  if (repair_program_end < 0) tb_error("no o_irq after the Program request");
  reg_write("IRQ_STATUS", reg_put("IRQ_STATUS.fuse_done", 1));
  reg_write("IRQ_ENABLE", 0);
endtask

// Requests Program, waits for its end and checks the code, the OTP and the
// status. A negative expected code means what the fuse model predicts.
task automatic do_repair_program(input int expected_code, input bit check_hold); /*verilator no_inline_task*/
  logic [1023:0] status;
  int code;
  int polls = 0;
  int stuck;
  int writes;

  otp_to_model();
  fuse_program_clear();
  for (int m = 0; m < MEMORIES; m++) begin
    if (repair_unfused[m]) fuse_program_set(m, longint'(repair_value[m]));
  end
  void'(fuse_program(repair_fuse_used));
  stuck = u_otp.stuck_bit;
  code = fuse_program_stuck(stuck);
  if (expected_code < 0) expected_code = code;
  $display("Program from bit %0d: %0d skip records, end %0d, expected code %0d",
           repair_fuse_used, fuse_program_skips(), fuse_program_end(), expected_code);

  u_otp.clear_log();
  loader_enable(expected_code != PROGRAM_DISABLED);
  repair_hold_cycles = 0;
  repair_hold_watch = check_hold;
  repair_sys_watch = check_hold;
  if (repair_program_apb) repair_program_request_apb();
  else mem_seg_rw(LOADER_STATUS_SLOT, 1024'(1) << LOADER_PROGRAM, status);
  do begin
    mem_seg_read(LOADER_STATUS_SLOT, status);
    polls++;
  end while ((status[LOADER_PROGRAM_BUSY] === 1'b1 || status[LOADER_PROGRAM_DONE] !== 1'b1) &&
             polls < LOADER_POLLS);
  repair_hold_watch = 1'b0;
  if (check_hold) repair_sys_stop();
  writes = u_otp.log_size();
  $display("Program ended with code %0d after %0d OTP reads and %0d writes, memories held %0d cycles",
           loader_program_error(status), u_otp.read_count, writes, repair_hold_cycles);
  if (status[LOADER_PROGRAM_BUSY] !== 1'b0 || status[LOADER_PROGRAM_DONE] !== 1'b1) begin
    tb_error("Program did not end");
  end
  if (loader_program_error(status) != expected_code) begin
    tb_error($sformatf(
             "Program ended with error %0d, expected %0d", loader_program_error(status),
             expected_code));
  end

  // the request order, then the image
  fuse_otp_log_clear();
  for (int i = 0; i < u_otp.access_count(); i++) begin
    fuse_otp_log(int'(u_otp.access_write(i)), u_otp.access_addr(i), int'(u_otp.access_data(i)));
  end
  if (fuse_program_check_order(loader_program_error(status), stuck) != 0) begin
    tb_error($sformatf("OTP requests of Program: %s", fuse_message()));
    for (int i = 0; i < u_otp.access_count(); i++) begin
      $display("OTP request %0d: %s word %0d, data %h", i,
               u_otp.access_write(i) ? "program" : "read", u_otp.access_addr(i),
               u_otp.access_data(i));
    end
  end
  otp_to_model();
  case (expected_code)
    PROGRAM_OK: begin
      if (fuse_program_compare() != 0) tb_error($sformatf("OTP after Program: %s", fuse_message()));
      if (repair_unfused != '0) begin
        repair_fuse_used = fuse_program_end();
        repair_unfused   = '0;
      end
    end
    PROGRAM_MISMATCH: begin
      if (fuse_program_mismatch_compare(stuck) != 0) begin
        tb_error($sformatf("OTP after a mismatch on bit %0d: %s", stuck, fuse_message()));
        for (int w = 0; w < OTP_WORDS; w++) begin
          $display("OTP word %0d: %h, must set %h, may set %h", w, fuse_image_word(w),
                   fuse_program_must_word(w), fuse_program_may_word(w));
        end
      end
    end
    default: begin
      if (writes != 0) tb_error($sformatf("a refused Program wrote %0d OTP words", writes));
    end
  endcase
  if (u_otp.error_count != 0) tb_error($sformatf("the OTP model saw %0d errors", u_otp.error_count));
  loader_check(status, "after Program");
endtask

// ANALYSIS RUNS
// Configures a controller as the March tests do, then turns analysis on
task automatic do_repair_configure(input int c, input bit log_only); /*verilator no_inline_task*/
  int slots[$];
  mem_configure(c);
  if (log_only) return;
  slots.push_back(fifo_config_slot(c));
  mem_open(slots);
  mem_seg_write(fifo_config_slot(c), '0);
  slots.delete();
  mem_open(slots);
endtask

// Starts a March with analysis and feeds the model the run's records
task automatic do_repair_start(input int c); /*verilator no_inline_task*/
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
    int m = SLOTS_PER_CONTROLLER * c + j;
    if (shk_tb.plan_enable[m]) bira_model_start(c, j, longint'(repair_value[m]));
  end
  repair_sync();
  do_start(c);
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
    int m = SLOTS_PER_CONTROLLER * c + j;
    for (int i = 0; i < march_record_count(m); i++) bira_model_record(c, march_record(m, i));
  end
endtask

// Polls until the run and its analysis are over, then checks the accesses and
// each slot's result against the model
task automatic do_repair_finish(input int c); /*verilator no_inline_task*/
  seg_array_t wvalues;
  seg_array_t rvalues;
  logic [1023:0] control;
  logic [1023:0] fifo;
  int polls = 0;
  int slots[$];
  slots.push_back(ctrl_status_slot(c));
  slots.push_back(fifo_status_slot(c));
  mem_open(slots);
  forever begin
    wvalues = net_shift_back_values();
    mem_rw_all(wvalues, rvalues);
    control = rvalues[ctrl_status_slot(c)];
    fifo = rvalues[fifo_status_slot(c)];
    polls++;
    if ((control[shk_tb.CTRL_BUSY] === 1'b0 && fifo[FIFO_ANALYSIS_BUSY] === 1'b0) || polls > 500) break;
  end
  net_chain_locked = 1'b0;
  slots.delete();
  mem_open(slots);
  if (polls > 500) tb_error($sformatf("controller %0d run or analysis did not end", c));
  shk_tb.run_status[c] = control;
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) check_accesses(SLOTS_PER_CONTROLLER * c + j);
  check_status(c);
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
    logic [2:0] expected = {
      1'(bira_model_changed(c, j)), 2'(bira_model_status(c, j))
    };
    if (fifo_result(fifo, j) !== expected) begin
      tb_error($sformatf(
               "controller %0d slot %0d result {changed, status} %b, expected %b",
               c,
               j,
               fifo_result(
                   fifo, j
               ),
               expected
               ));
    end
  end
endtask

// A clean log-only March, whose records must match the simulator with the repairs in place
task automatic do_repair_verify(input int c); /*verilator no_inline_task*/
  repair_sync();
  do_configure(c);
  do_start(c);
  do_drain(c, 1'b0);
  do_check(c, 1'b0);
endtask

// REPAIR SERVER
// The helpers run in this one process, for the same reason as the March helpers.
localparam int REPAIR_CALL_LOAD = 0;
localparam int REPAIR_CALL_APPLY = 1;
localparam int REPAIR_CALL_PROGRAM = 2;
localparam int REPAIR_CALL_CONFIGURE = 3;
localparam int REPAIR_CALL_START = 4;
localparam int REPAIR_CALL_FINISH = 5;
localparam int REPAIR_CALL_VERIFY = 6;
localparam int REPAIR_CALL_CHAIN = 7;

bit repair_call_pending = 1'b0;
int repair_call_op;
int repair_call_arg;
bit repair_call_flag;
bit repair_call_flag2;

initial begin : repair_server
  forever begin
    wait (repair_call_pending);
    case (repair_call_op)
      REPAIR_CALL_LOAD: do_repair_load(repair_call_flag);
      REPAIR_CALL_APPLY: do_repair_apply(repair_call_flag, repair_call_flag2);
      REPAIR_CALL_PROGRAM: do_repair_program(repair_call_arg, repair_call_flag2);
      REPAIR_CALL_CONFIGURE: do_repair_configure(repair_call_arg, repair_call_flag);
      REPAIR_CALL_START: do_repair_start(repair_call_arg);
      REPAIR_CALL_FINISH: do_repair_finish(repair_call_arg);
      REPAIR_CALL_VERIFY: do_repair_verify(repair_call_arg);
      default: repair_read_chain("chain read");
    endcase
    repair_call_pending = 1'b0;
  end
end

task automatic repair_call(input int op, input int arg = 0, input bit flag = 1'b0,
                           input bit flag2 = 1'b0); /*verilator no_inline_task*/
  repair_call_op = op;
  repair_call_arg = arg;
  repair_call_flag = flag;
  repair_call_flag2 = flag2;
  repair_call_pending = 1'b1;
  wait (!repair_call_pending);
endtask

// Resets the block and checks the load it starts
task automatic repair_reset(input bit read_chain = 1'b0); /*verilator no_inline_task*/
  sys_reset(5);
  repair_call(REPAIR_CALL_LOAD, 0, read_chain);
endtask

// Waits for the load that a reset has started and checks it
task automatic repair_load(input bit read_chain = 1'b0); /*verilator no_inline_task*/
  repair_call(REPAIR_CALL_LOAD, 0, read_chain);
endtask

task automatic repair_apply(input bit refused = 1'b0, input bit check_hold = 1'b0); /*verilator no_inline_task*/
  repair_call(REPAIR_CALL_APPLY, 0, refused, check_hold);
endtask

task automatic repair_program(input int expected_code = -1, input bit check_hold = 1'b0); /*verilator no_inline_task*/
  repair_call(REPAIR_CALL_PROGRAM, expected_code, 1'b0, check_hold);
endtask

task automatic repair_configure(input int c, input bit log_only = 1'b0); /*verilator no_inline_task*/
  repair_call(REPAIR_CALL_CONFIGURE, c, log_only);
endtask

task automatic repair_start(input int c); /*verilator no_inline_task*/
  repair_call(REPAIR_CALL_START, c);
endtask

task automatic repair_finish(input int c); /*verilator no_inline_task*/
  repair_call(REPAIR_CALL_FINISH, c);
endtask

// A March with analysis on a configured controller
task automatic repair_run(input int c); /*verilator no_inline_task*/
  repair_start(c);
  repair_finish(c);
endtask

task automatic repair_verify(input int c); /*verilator no_inline_task*/
  repair_call(REPAIR_CALL_VERIFY, c);
endtask

task automatic repair_check_chain(); /*verilator no_inline_task*/
  repair_call(REPAIR_CALL_CHAIN);
endtask

`ifdef DEFAULT_TABLE
localparam bit REPAIR_DEFAULT_TABLE = 1'b1;
`else
localparam bit REPAIR_DEFAULT_TABLE = 1'b0;
`endif

// Empties the memories and the models, for the fuse that the last reset loaded
task automatic repair_init(); /*verilator no_inline_task*/
  mem_init();
  fuse_model_table(int'(REPAIR_DEFAULT_TABLE));
  repair_model_reset();
  repair_expect_load();
  repair_sync();
endtask

// ANALYSIS CHECKS
import "DPI-C" function int bira_model_winner(
  input int ctrl,
  input int slot
);
import "DPI-C" function int bira_model_candidate_spares(
  input int ctrl,
  input int slot,
  input int candidate
);
import "DPI-C" function void alloc_reset();
import "DPI-C" function int alloc_add_cell(
  input int row,
  input int io
);
import "DPI-C" function int alloc_add_whole_row(input int row);
import "DPI-C" function int alloc_solve();
import "DPI-C" function longint alloc_solution();
import "DPI-C" function int alloc_uncovered(input longint repair);

localparam int STATUS_CLEAN = 0;
localparam int STATUS_REPAIRED = 1;
localparam int STATUS_UNREPAIRABLE = 2;

// What the last bira_read captured, and what each slot started its last test with
logic [37:0] bira_solution[CONTROLLERS][SLOTS_PER_CONTROLLER];
logic [2:0] bira_result[CONTROLLERS][SLOTS_PER_CONTROLLER];
bit bira_tested[CONTROLLERS][SLOTS_PER_CONTROLLER];
logic [37:0] bira_shadow[CONTROLLERS][SLOTS_PER_CONTROLLER];

function automatic logic [37:0] fifo_solution(logic [1023:0] status); /*verilator no_inline_task*/
  return status[95:58];
endfunction

function automatic string order_name(int order); /*verilator no_inline_task*/
  case (order)
    0: return "RRCC";
    1: return "RCRC";
    2: return "RCCR";
    3: return "CRRC";
    4: return "CRCR";
    default: return "CCRR";
  endcase
endfunction

function automatic bit repair_has_row(logic [37:0] value, int row); /*verilator no_inline_task*/
  return (value[0] && int'(value[14:4]) == row) || (value[1] && int'(value[25:15]) == row);
endfunction

function automatic bit repair_has_io(logic [37:0] value, int io); /*verilator no_inline_task*/
  return (value[2] && int'(value[31:26]) == io) || (value[3] && int'(value[37:32]) == io);
endfunction

function automatic int repair_spares(logic [37:0] value); /*verilator no_inline_task*/
  return int'(value[0]) + int'(value[1]) + int'(value[2]) + int'(value[3]);
endfunction

// Stuck cell of I/O io in the word at row and column
task automatic bira_cell(input int m, input int row, input int io, input int column = 0,
                         input int value = 1); /*verilator no_inline_task*/
  mem_fault(m, FAULT_STUCK, row, io * (1 << mem_col_bits(m)) + column, value);
endtask

// Writes the expected repairs into the chain before a run
task automatic bira_write_chain(); /*verilator no_inline_task*/
  mem_set_chain(repair_chain());
endtask

// Reads every slot's result and solution. Each scan sets select for the next
// one, whose Capture-DR shows that slot.
task automatic bira_read(input int c); /*verilator no_inline_task*/
  int slots[$];
  seg_array_t wvalues;
  seg_array_t rvalues;
  logic [1023:0] fifo;
  slots.push_back(fifo_config_slot(c));
  slots.push_back(fifo_status_slot(c));
  mem_open(slots);
  for (int s = 0; s <= SLOTS_PER_CONTROLLER; s++) begin
    wvalues = net_shift_back_values();
    wvalues[fifo_config_slot(c)][3:1] = 3'(s % SLOTS_PER_CONTROLLER);
    mem_rw_all(wvalues, rvalues);
    if (s == 0) continue;
    fifo = rvalues[fifo_status_slot(c)];
    bira_solution[c][s-1] = fifo_solution(fifo);
    bira_result[c][s-1] = fifo_result(fifo, s - 1);
    if (fifo[FIFO_ANALYSIS_BUSY] !== 1'b0) begin
      tb_error($sformatf(
               "controller %0d analysis_busy %b after the analysis", c, fifo[FIFO_ANALYSIS_BUSY]));
    end
  end
  slots.delete();
  mem_open(slots);
endtask

// The exhaustive allocator on a slot's records, for slots that started from
// shadow 0. A reported repair must cover every fault.
function automatic void bira_check_allocator(int c, int s); /*verilator no_inline_task*/
  int m = SLOTS_PER_CONTROLLER * c + s;
  int best;
  logic [37:0] solution = bira_solution[c][s];
  alloc_reset();
  for (int i = 0; i < march_record_count(m); i++) begin
    logic [26:0] record = 27'(march_record(m, i));
    if (record[0]) begin
      void'(alloc_add_whole_row(int'(record[23:13])));
    end else begin
      void'(alloc_add_cell(int'(record[23:13]), int'(record[12:7])));
      if (record[12:7] != record[6:1])
        void'(alloc_add_cell(int'(record[23:13]), int'(record[6:1])));
    end
  end
  best = alloc_solve();
  if (bira_result[c][s][1:0] == 2'(STATUS_REPAIRED)) begin
    if (alloc_uncovered(longint'(solution)) != 0) begin
      tb_error($sformatf(
               "memory %0d: solution %s leaves %0d faults uncovered",
               m,
               repair_text(
                   solution
               ),
               alloc_uncovered(
                   longint'(solution)
               )
               ));
    end
    if (best < 0 || repair_spares(solution) < best) begin
      tb_error($sformatf(
               "memory %0d: solution with %0d spares, the allocator's best is %0d",
               m,
               repair_spares(
                   solution
               ),
               best
               ));
    end
  end else if (bira_result[c][s][1:0] == 2'(STATUS_UNREPAIRABLE) && best >= 0) begin
    $display("memory %0d: unrepairable, although %0d spares would cover it", m, best);
  end
endfunction

// Results and solutions of every slot against the model
task automatic bira_check(input int c); /*verilator no_inline_task*/
  bira_read(c);
  for (int s = 0; s < SLOTS_PER_CONTROLLER; s++) begin
    int m = SLOTS_PER_CONTROLLER * c + s;
    logic [2:0] result = {1'(bira_model_changed(c, s)), 2'(bira_model_status(c, s))};
    logic [37:0] solution = 38'(bira_model_solution(c, s));
    if (bira_result[c][s] !== result || bira_solution[c][s] !== solution) begin
      tb_error($sformatf(
               "memory %0d: result %b solution %s, expected %b %s",
               m,
               bira_result[c][s],
               repair_text(
                   bira_solution[c][s]
               ),
               result,
               repair_text(
                   solution
               )
               ));
    end else if (shk_tb.plan_enable[m]) begin
      $display("memory %0d: status %0d changed %0d, %0d records, solution %s", m, result[1:0],
               result[2], march_record_count(m), repair_text(solution));
    end
    if (bira_tested[c][s] && bira_shadow[c][s] == '0) bira_check_allocator(c, s);
  end
endtask

// A March with analysis on a configured controller, then its results
task automatic bira_run(input int c); /*verilator no_inline_task*/
  for (int s = 0; s < SLOTS_PER_CONTROLLER; s++) begin
    int m = SLOTS_PER_CONTROLLER * c + s;
    if (!shk_tb.plan_enable[m]) continue;
    bira_tested[c][s] = 1'b1;
    bira_shadow[c][s] = repair_value[m];
  end
  repair_run(c);
  bira_check(c);
endtask

// The order must be the model's only fewest-spares survivor
function automatic void bira_expect_winner(int c, int s, int order); /*verilator no_inline_task*/
  int spares = bira_model_candidate_spares(c, s, order);
  if (bira_model_winner(c, s) != order) begin
    tb_error($sformatf(
             "memory %0d: %s does not win, candidate %0d does",
             SLOTS_PER_CONTROLLER * c + s,
             order_name(
                 order
             ),
             bira_model_winner(
                 c, s
             )
             ));
  end
  for (int k = 0; k < 6; k++) begin
    int other = bira_model_candidate_spares(c, s, k);
    if (k != order && other >= 0 && other <= spares) begin
      tb_error($sformatf(
               "memory %0d: %s ties or beats %s",
               SLOTS_PER_CONTROLLER * c + s,
               order_name(
                   k
               ),
               order_name(
                   order
               )
               ));
    end
  end
endfunction

// Puts every repaired slot's solution into the chain, as the shadow values
task automatic bira_apply_chain(); /*verilator no_inline_task*/
  for (int c = 0; c < CONTROLLERS; c++) begin
    for (int s = 0; s < SLOTS_PER_CONTROLLER; s++) begin
      int m = SLOTS_PER_CONTROLLER * c + s;
      if (bira_model_status(c, s) == STATUS_REPAIRED)
        repair_value[m] = 38'(bira_model_solution(c, s));
    end
  end
  bira_write_chain();
endtask

// A log-only March with the repairs in place. Memories that the analysis
// found clean or repaired must read without a fault.
task automatic bira_verify(input int c); /*verilator no_inline_task*/
  repair_verify(c);
  for (int s = 0; s < SLOTS_PER_CONTROLLER; s++) begin
    int m = SLOTS_PER_CONTROLLER * c + s;
    if (!shk_tb.plan_enable[m]) continue;
    if (bira_model_status(
            c, s
        ) <= STATUS_REPAIRED && (march_record_count(
            m
        ) != 0 || shk_tb.got_records[m].size() != 0 || shk_tb.run_status[c][3+s] !== 1'b0)) begin
      tb_error($sformatf(
               "memory %0d still fails after its repair: %0d records, fail %b",
               m,
               shk_tb.got_records[m].size(),
               shk_tb.run_status[c][3+s]
               ));
    end
  end
endtask

// Empties the memories and the models after a reset, and forgets every test
task automatic bira_init(); /*verilator no_inline_task*/
  repair_init();
  foreach (bira_tested[c, s]) begin
    bira_tested[c][s] = 1'b0;
    bira_shadow[c][s] = '0;
  end
endtask

// PAUSES
// Gaps between consecutive accesses of one memory, at its ports, in a run
// without faults. A later run of the same March with faults shows its pauses
// as longer gaps.
longint pause_quiet_gap[$];

// Cycle of every access in memory m's log
task automatic pause_cycles(input int m, output longint cycles[$]); /*verilator no_inline_task*/
  int size;
  longint cycle;
  bit write;
  logic [13:0] addr;
  logic [63:0] wdata;
  mem_model_log_size(m, size);
  cycles.delete();
  for (int i = 0; i < size; i++) begin
    mem_model_access(m, i, cycle, write, addr, wdata);
    cycles.push_back(cycle);
  end
endtask

task automatic pause_take_quiet(input int m); /*verilator no_inline_task*/
  longint cycles[$];
  pause_cycles(m, cycles);
  pause_quiet_gap.delete();
  for (int i = 0; i + 1 < cycles.size(); i++) pause_quiet_gap.push_back(cycles[i+1] - cycles[i]);
endtask

function automatic int pause_element(int c, int step, int depth); /*verilator no_inline_task*/
  for (int e = 0; e <= shk_tb.plan_last[c]; e++) begin
    int steps = ((shk_tb.plan_element[c][e] >> 1) & 7) * depth;
    if (step < steps) return e;
    step -= steps;
  end
  return -1;
endfunction

// Pauses of at least min_cycles in memory m's accesses. A pause spans a
// direction change when the access before it is the last of an element and
// the access after it the first of the next, which runs the other way.
task automatic pause_count(input int c, input int m, input int min_cycles, output int pauses,
                           output int spanning); /*verilator no_inline_task*/
  longint cycles[$];
  int size;
  int depth = march_depth(c, shk_tb.plan_group[m]);
  pause_cycles(m, cycles);
  size = cycles.size();
  pauses = 0;
  spanning = 0;
  if (size - 1 != pause_quiet_gap.size()) begin
    tb_error($sformatf(
             "memory %0d: %0d accesses, %0d in the quiet run", m, size, pause_quiet_gap.size() + 1
             ));
    return;
  end
  for (int i = 0; i + 1 < size; i++) begin
    longint extra = cycles[i+1] - cycles[i] - pause_quiet_gap[i];
    int element;
    int next_element;
    bit down_before;
    bit down_after;
    if (extra < min_cycles) continue;
    pauses++;
    element = pause_element(c, march_access_step(m, i), depth);
    next_element = pause_element(c, march_access_step(m, i + 1), depth);
    if (element == next_element || element < 0 || next_element < 0) continue;
    down_before = shk_tb.plan_element[c][element][0];
    down_after  = shk_tb.plan_element[c][next_element][0];
    $display("memory %0d: pause of %0d cycles between element %0d (%s) and element %0d (%s)", m,
             extra, element, down_before ? "down" : "up", next_element, down_after ? "down" : "up");
    if (down_before != down_after) spanning++;
  end
  $display("memory %0d: %0d pauses of %0d cycles or more, %0d across a direction change", m,
           pauses, min_cycles, spanning);
endtask
