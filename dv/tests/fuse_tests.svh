// Fuse-manager tests: power-on load, Apply and Program against the C fuse model.

// OTP MODEL FINDINGS
// The model only keeps its findings, and this block reports them in every
// test. The second simulator cannot build a call from the model into tb_error.
int otp_errors_reported = 0;

always @(negedge clk) begin
  while (otp_errors_reported < u_otp.errors.size()) begin
    tb_error(u_otp.errors[otp_errors_reported]);
    otp_errors_reported++;
  end
end

// REQUEST LOG
// Requests the OTP model took, with their cycles counted from a base cycle
typedef struct {
  bit write;
  int addr;
  longint raised;
  longint taken;
  longint returned;
} fuse_request_t;

function automatic void fuse_requests(input longint base, input longint from,
                                      output fuse_request_t list[$]); /*verilator no_inline_task*/
  list.delete();
  for (int i = 0; i < u_otp.access_count(); i++) begin
    fuse_request_t request;
    if (u_otp.access_raised(i) < from) continue;
    request.write = u_otp.access_write(i);
    request.addr = u_otp.access_addr(i);
    request.raised = u_otp.access_raised(i) - base;
    request.taken = u_otp.access_taken(i) - base;
    request.returned = request.write ? -1 : u_otp.access_returned(i) - base;
    list.push_back(request);
  end
endfunction

function automatic string fuse_request_text(fuse_request_t request); /*verilator no_inline_task*/
  return $sformatf("%s of word %0d raised in %0d, taken in %0d, returned in %0d",
                   request.write ? "program" : "read", request.addr, request.raised,
                   request.taken, request.returned);
endfunction

function automatic void fuse_compare_requests(fuse_request_t seen[$], fuse_request_t expected[$],
                                              string step); /*verilator no_inline_task*/
  for (int i = 0; i < seen.size() && i < expected.size(); i++) begin
    if (seen[i].write != expected[i].write || seen[i].addr != expected[i].addr ||
        seen[i].raised != expected[i].raised || seen[i].taken != expected[i].taken ||
        seen[i].returned != expected[i].returned) begin
      tb_error($sformatf("%s: request %0d is a %s, expected a %s", step, i,
                         fuse_request_text(seen[i]), fuse_request_text(expected[i])));
      return;
    end
  end
  if (seen.size() != expected.size()) begin
    tb_error($sformatf("%s: %0d requests, expected %0d", step, seen.size(), expected.size()));
  end
endfunction

// FUSE IMAGES
// A random value in repair value format with the given enables, fields within
// the memory's widths
function automatic logic [37:0] fuse_random_value(int m, int enables); /*verilator no_inline_task*/
  int rows = 1 << spec_row_bits(m);
  int ios = 1 << spec_io_bits(m);
  return repair_value_of(enables & 3, $urandom_range(rows - 1), $urandom_range(rows - 1),
                         enables >> 2, $urandom_range(ios - 1), $urandom_range(ios - 1));
endfunction

// Fills the rest of the image: a record of exactly the space left where one
// exists, else skip records
function automatic void fuse_fill_tail(); /*verilator no_inline_task*/
  int left;
  for (int m = 0; m < MEMORIES; m++) begin
    for (int enables = 15; enables >= 0; enables--) begin
      left = OTP_WORDS * OTP_DATA_W - fuse_image_cursor();
      if (fuse_record_length(m, longint'(fuse_random_value(m, enables))) == left) begin
        void'(fuse_image_append(m, longint'(fuse_random_value(m, enables))));
        return;
      end
    end
  end
  while (fuse_image_append_skip() == 0);
endfunction

localparam int MIX_SKIP = 0;
localparam int MIX_SHORT = 1;
localparam int MIX_LONG = 2;
localparam int MIX_RANDOM = 3;
localparam int MIX_ALTERNATE = 4;
localparam int MIX_ONE_MEMORY = 5;
localparam int MIXES = 6;

function automatic string fuse_mix_name(int mix); /*verilator no_inline_task*/
  case (mix)
    MIX_SKIP: return "skip records only";
    MIX_SHORT: return "shortest records";
    MIX_LONG: return "longest records";
    MIX_RANDOM: return "random records and skips";
    MIX_ALTERNATE: return "skip and longest records in turn";
    default: return "overrides of one memory";
  endcase
endfunction

// A full fuse of one record mix
function automatic void fuse_build_full(int mix); /*verilator no_inline_task*/
  int count = 0;
  fuse_image_clear();
  forever begin
    int m = $urandom_range(MEMORIES - 1);
    int status;
    case (mix)
      MIX_SKIP: status = fuse_image_append_skip();
      MIX_SHORT: status = fuse_image_append(m, 0);
      MIX_LONG: status = fuse_image_append(m, longint'(fuse_random_value(m, 15)));
      MIX_RANDOM:
      status = $urandom_range(3) == 0 ? fuse_image_append_skip() :
          fuse_image_append(m, longint'(fuse_random_value(m, $urandom_range(15))));
      MIX_ALTERNATE:
      status = count % 2 == 0 ? fuse_image_append_skip() :
          fuse_image_append(m, longint'(fuse_random_value(m, 15)));
      default: status = fuse_image_append(7, longint'(fuse_random_value(7, $urandom_range(15))));
    endcase
    if (status != 0) break;
    count++;
  end
  fuse_fill_tail();
endfunction

// A short list of random records and skips
function automatic void fuse_build_random(int records); /*verilator no_inline_task*/
  fuse_image_clear();
  for (int i = 0; i < records; i++) begin
    int m = $urandom_range(MEMORIES - 1);
    if ($urandom_range(4) == 0) void'(fuse_image_append_skip());
    else void'(fuse_image_append(m, longint'(fuse_random_value(m, $urandom_range(15)))));
  end
endfunction

// Puts the model image into the OTP and resets, so that the block loads it
task automatic fuse_load_image(input bit read_chain = 1'b1); /*verilator no_inline_task*/
  model_to_otp();
  repair_reset(read_chain);
endtask

// FAULT MAPS
// One stuck cell in the main array
task automatic fuse_cell_fault(input int m, input int row, input int io, input int value = 1); /*verilator no_inline_task*/
  mem_fault(m, FAULT_STUCK, row, io * (1 << mem_col_bits(m)) + (row % (1 << mem_col_bits(m))),
            value);
endtask

// Two stuck I/Os and two rows that fail on other I/Os, which take every spare
task automatic fuse_every_spare_faults(input int m); /*verilator no_inline_task*/
  int rows = 1 << spec_row_bits(m);
  mem_fault(m, FAULT_IO, 0, 1, 1);
  mem_fault(m, FAULT_IO, 0, mem_width(m) - 2, 1);
  fuse_cell_fault(m, 2, 3);
  fuse_cell_fault(m, rows - 3, 5);
endtask

// Up to three stuck cells on distinct rows and I/Os, and sometimes a stuck I/O
task automatic fuse_random_faults(input int m); /*verilator no_inline_task*/
  int rows = 1 << spec_row_bits(m);
  int cells = $urandom_range(3, 1);
  int row_base = $urandom_range(rows - 1);
  int io_base = $urandom_range(mem_width(m) - 1);
  for (int i = 0; i < cells; i++) begin
    fuse_cell_fault(m, (row_base + i * (rows / 4 + 1)) % rows, (io_base + 2 * i) % mem_width(m),
                    $urandom_range(1));
  end
  if ($urandom_range(2) == 0) mem_fault(m, FAULT_IO, 0, (io_base + 1) % mem_width(m), 1);
endtask

// Test, analysis and Apply on a controller's enabled memories
task automatic fuse_test_and_apply(input int c); /*verilator no_inline_task*/
  repair_configure(c);
  repair_run(c);
  repair_apply();
endtask

// LOAD
localparam int FIRST_READ_CYCLE = 26;  // as in the OTP model
localparam int WORD1_GAP = 2;  // from the rvalid of word 0 to the read of word 1
localparam int LOAD_WORST_DEFAULT = 1599;  // longest full-fuse load, latency 8 and ready high
localparam int LOAD_WORST_SMALL = 1257;
localparam int LOAD_IMAGE_SEED = 1;

// Word 0 in cycle 2 of the load, and word 1 two cycles after word 0 returned
function automatic void fuse_check_first_reads(string step); /*verilator no_inline_task*/
  fuse_request_t list[$];
  fuse_requests(u_otp.load_start, u_otp.load_start, list);
  if (list.size() < 2 || list[0].write || list[0].addr != 0 || list[1].write ||
      list[1].addr != 1) begin
    tb_error($sformatf("%s: the load does not begin with reads of words 0 and 1", step));
    return;
  end
  $display("%s: word 0 raised in cycle %0d, word 1 %0d cycles after word 0 returned", step,
           list[0].raised, list[1].raised - list[0].returned);
  if (list[0].raised != FIRST_READ_CYCLE) begin
    tb_error($sformatf("%s: word 0 raised in cycle %0d of the load, expected cycle %0d", step,
                       list[0].raised, FIRST_READ_CYCLE));
  end
  if (list[1].raised - list[0].returned != WORD1_GAP) begin
    tb_error($sformatf("%s: word 1 raised %0d cycles after word 0 returned, expected %0d", step,
                       list[1].raised - list[0].returned, WORD1_GAP));
  end
endfunction

task automatic test_fuse_load_timing(); /*verilator no_inline_task*/
  int worst = 0;
  int worst_mix = 0;
  repair_init();

  // The images come from a seed of their own, so that other processes of the testbench do not
  // change them.
  process::self().srandom(LOAD_IMAGE_SEED);
  u_otp.set_latency(8);
  u_otp.set_backpressure(0);
  for (int mix = 0; mix < MIXES; mix++) begin
    fuse_build_full(mix);
    u_otp.clear_log();
    fuse_load_image();
    $display("%s: %0d bits used, load ended in cycle %0d", fuse_mix_name(mix), repair_fuse_used,
             repair_load_cycles);
    fuse_check_first_reads(fuse_mix_name(mix));
    if (repair_load_error) tb_error("the fuse model finds an error in its own image");
    if (u_otp.read_count < OTP_WORDS) begin
      tb_error($sformatf("the load read %0d OTP words", u_otp.read_count));
    end
    if (repair_load_cycles > LOAD_LIMIT) begin
      tb_error($sformatf(
               "%s: load ended in cycle %0d, limit %0d",
               fuse_mix_name(mix),
               repair_load_cycles,
               LOAD_LIMIT
               ));
    end
    if (repair_load_cycles > worst) begin
      worst = repair_load_cycles;
      worst_mix = mix;
    end
  end
  $display("full fuse on the %s table, OTP latency 8 and ready high: the load ends in cycle %0d %s",
           REPAIR_DEFAULT_TABLE ? "default" : "small", worst,
           $sformatf("at the longest (%s), limit %0d", fuse_mix_name(worst_mix), LOAD_LIMIT));

  // the longest of these images loads by the cycle that the specification gives
  if (worst > (REPAIR_DEFAULT_TABLE ? LOAD_WORST_DEFAULT : LOAD_WORST_SMALL)) begin
    tb_error($sformatf("the longest load ends in cycle %0d, specified by cycle %0d", worst,
                       REPAIR_DEFAULT_TABLE ? LOAD_WORST_DEFAULT : LOAD_WORST_SMALL));
  end
endtask

// Good records, then a bad one, then more good ones that must not load
task automatic fuse_error_image(input int kind); /*verilator no_inline_task*/
  int bad;
  fuse_image_clear();
  void'(fuse_image_append(1, longint'(fuse_random_value(1, 5))));
  void'(fuse_image_append(9, longint'(fuse_random_value(9, 15))));
  void'(fuse_image_append(17, longint'(fuse_random_value(17, 2))));
  bad = fuse_image_cursor();
  case (kind)
    1: begin
      void'(fuse_image_append(2, longint'(fuse_random_value(2, 3))));
      fuse_image_set_bit(fuse_image_cursor() - 3, 1 - fuse_image_bit(fuse_image_cursor() - 3));
      void'(fuse_image_append(3, longint'(fuse_random_value(3, 1))));
    end
    2: begin
      // start bit, index 26, no enables, and the CRC such a record would have
      longint bits = 1 | (26 << 1);
      void'(fuse_image_append_raw(bits, 10));
      void'(fuse_image_append_raw(longint'(fuse_crc8(bits, 10)), 8));
      void'(fuse_image_append(3, longint'(fuse_random_value(3, 1))));
    end
    default: begin
      while (fuse_image_cursor() < 1000) void'(fuse_image_append_skip());
      bad = fuse_image_cursor();
      // a longest record that cannot end before bit 1,024
      void'(fuse_image_append_raw(1 | (9 << 1) | (15 << 6), 10));
      while (fuse_image_append_raw(longint'($urandom), 14) == 0);
      for (int k = fuse_image_cursor(); k < 1024; k++) fuse_image_set_bit(k, 1);
    end
  endcase
  void'(fuse_parse());
  if (fuse_parse_error() != kind || fuse_used() != bad) begin
    tb_error($sformatf(
             "the fuse model parses error %0d at bit %0d, the image has %0d at %0d",
             fuse_parse_error(),
             fuse_used(),
             kind,
             bad
             ));
  end
endtask

task automatic test_fuse_load_error(); /*verilator no_inline_task*/
  repair_init();
  for (int kind = 1; kind <= 3; kind++) begin
    $display("load stopped by error %0d", kind);
    fuse_error_image(kind);
    fuse_load_image();
    if (!repair_load_error) tb_error("the image holds no error for the loader");
    if (kind == 3) continue;

    // a soft repair to fuse, which Program must refuse
    mem_init();
    repair_model_reset();
    plan_enable[0] = 1'b1;
    fuse_cell_fault(0, 6, 2);
    fuse_test_and_apply(0);
    if (repair_unfused == '0) tb_error("analysis left nothing to fuse");
    repair_program(PROGRAM_LOAD_ERROR);
  end
endtask

task automatic test_fuse_skip_override(); /*verilator no_inline_task*/
  logic [37:0] last;
  repair_init();
  fuse_image_clear();
  void'(fuse_image_append(2, longint'(fuse_random_value(2, 15))));
  void'(fuse_image_append_skip());
  void'(fuse_image_append_skip());
  void'(fuse_image_append(5, longint'(fuse_random_value(5, 9))));
  void'(fuse_image_append_skip());
  last = fuse_random_value(2, 6);
  void'(fuse_image_append(2, longint'(last)));
  void'(fuse_image_append(5, 0));
  void'(fuse_image_append(20, longint'(fuse_random_value(20, 15))));
  void'(fuse_image_append_skip());
  fuse_load_image();
  if (repair_value[2] !== 38'(fuse_value_recorded(2, longint'(last))) ||
      repair_value[5] !== '0 || repair_value[20][3:0] !== 4'hF) begin
    tb_error("the fuse model does not take the newest record of each memory");
  end

  // short random lists at drawn latencies with backpressure
  u_otp.set_latency(0);
  u_otp.set_backpressure(50);
  for (int i = 0; i < 4; i++) begin
    fuse_build_random($urandom_range(40, 5));
    fuse_load_image();
  end
endtask

task automatic test_fuse_load_resets(); /*verilator no_inline_task*/
  int reference;
  logic [63:0] data;
  logic [63:0] readback;
  longint cycle;
  bit write;
  bit accepted;
  logic [13:0] addr;
  logic [63:0] wdata;
  int size;
  logic [31:0] second[OTP_WORDS];

  repair_init();
  u_otp.set_latency(8);
  u_otp.set_backpressure(0);
  fuse_build_full(MIX_RANDOM);
  fuse_load_image();
  reference = repair_load_cycles;

  // i_trst_n in mid-load changes neither the content nor the time
  sys_reset(5);
  wait_cycles(reference / 3);
  tap_trst(4);
  repair_load(1'b1);
  if (repair_load_cycles != reference) begin
    tb_error($sformatf(
             "load with i_trst_n ended in cycle %0d, without in cycle %0d",
             repair_load_cycles,
             reference
             ));
  end

  // i_rst_n in mid-load restarts it, and the content then read is loaded
  fuse_build_full(MIX_LONG);
  for (int w = 0; w < OTP_WORDS; w++) second[w] = 32'(fuse_image_word(w));
  for (int point = 1; point <= 3; point++) begin
    fuse_build_full(MIX_SHORT);
    model_to_otp();
    sys_reset(5);
    wait_cycles(point * reference / 4);
    if (o_mem_ready !== '0) tb_error("memories ready before the load ended");
    for (int w = 0; w < OTP_WORDS; w++) u_otp.set_word(w, second[w]);
    sys_reset(3);
    repair_load(1'b1);
    if (repair_load_cycles > LOAD_LIMIT) begin
      tb_error($sformatf("restarted load ended in cycle %0d", repair_load_cycles));
    end
  end

  // a system write held from the reset is taken in the first ready cycle
  data = {$urandom, $urandom} & ((64'(1) << mem_width(3)) - 1);
  mem_model_clear_log(3);
  sys_reset(5);
  do begin
    @(negedge clk);
    i_sys_ce[3] = 1'b1;
    i_sys_we[3] = 1'b1;
    i_sys_addr[3] = 14'(5);
    i_sys_wdata[3] = data;
  end while (o_mem_ready[3] !== 1'b1);
  $display("memory 3 ready in cycle %0d", repair_cycle);
  @(negedge clk);
  i_sys_ce[3] = 1'b0;
  i_sys_we[3] = 1'b0;
  mem_model_log_size(3, size);
  if (size != 1) begin
    tb_error($sformatf("memory 3 saw %0d accesses, expected the one write", size));
  end else begin
    mem_model_access(3, 0, cycle, write, addr, wdata);
    if (!write || addr != 14'(5) || wdata !== data) begin
      tb_error("the first access after the load is not the held write");
    end
  end
  march_write(3, 5, data);
  sys_read(3, 5, 1, readback, accepted);
  if (!accepted || readback !== data) begin
    tb_error($sformatf("read after the load gave %h, expected %h", readback, data));
  end
  repair_load(1'b0);
endtask

// PROGRAM
// Interrupts Program by a reset after each OTP word it writes, then checks
// that the list still loads and that a second Program completes it.
task automatic test_fuse_program_reset(); /*verilator no_inline_task*/
  int memories[3] = '{0, 3, 5};
  logic [31:0] old_image[OTP_WORDS];
  logic [37:0] solution[MEMORIES];
  int old_end;
  int words;

  repair_init();
  fuse_image_clear();
  void'(fuse_image_append(18, longint'(fuse_random_value(18, 15))));
  void'(fuse_image_append(21, longint'(fuse_random_value(21, 4))));
  fuse_load_image();
  old_end = repair_fuse_used;
  for (int w = 0; w < OTP_WORDS; w++) old_image[w] = u_otp.get_word(w);
  foreach (memories[i]) begin
    int m = memories[i];
    plan_enable[m] = 1'b1;
    fuse_cell_fault(m, 1 + i, 2 + i);
    fuse_cell_fault(m, (1 << spec_row_bits(m)) - 2 - i, 7 - i, 0);
  end

  // the whole Program once, for its word count and the repairs
  fuse_test_and_apply(0);
  repair_program();
  words = u_otp.log_size();
  for (int m = 0; m < MEMORIES; m++) solution[m] = repair_value[m];
  $display("Program writes %0d OTP words", words);
  if (words == 0) tb_error("Program wrote nothing");

  for (int k = 0; k <= words; k++) begin
    logic [1023:0] status;
    int added;
    for (int w = 0; w < OTP_WORDS; w++) u_otp.set_word(w, old_image[w]);
    repair_reset();
    fuse_test_and_apply(0);

    // k = 0 cuts it after its first read
    u_otp.clear_log();
    loader_enable(1'b1);
    mem_seg_rw(LOADER_STATUS_SLOT, 1024'(1) << LOADER_PROGRAM, status);
    if (k == 0) wait (u_otp.read_count >= 1);
    else wait (u_otp.program_count >= k);
    sys_reset(5, 1'b1);
    $display("reset after %0d OTP writes", u_otp.program_count);

    // the list loads, with only records that were due
    otp_to_model();
    fuse_program_clear();
    foreach (memories[i]) fuse_program_set(memories[i], longint'(solution[memories[i]]));
    added = fuse_partial_compare(old_end);
    if (added < 0) tb_error($sformatf("after a reset in Program: %s", fuse_message()));
    else $display("%0d of %0d records made it", added, $size(memories));
    if (added > 0 && added != $size(memories)) begin
      tb_error($sformatf("the list grew by %0d of %0d records", added, $size(memories)));
    end
    repair_load(1'b1);

    // a second Program completes the list over what the first one left
    fuse_test_and_apply(0);
    repair_program();
    repair_reset(1'b1);
    foreach (memories[i]) begin
      int m = memories[i];
      if (repair_value[m] !== 38'(fuse_value_recorded(m, longint'(solution[m])))) begin
        tb_error($sformatf(
                 "memory %0d loads %s, expected %s",
                 m,
                 repair_text(
                     repair_value[m]
                 ),
                 repair_text(
                     solution[m]
                 )
                 ));
      end
    end
  end
endtask

// The design-review case: the repair survives a verify run between Apply and
// Program.
task automatic test_fuse_verify_program(); /*verilator no_inline_task*/
  logic [37:0] applied[MEMORIES];
  repair_init();
  for (int m = 0; m < 4; m++) begin
    plan_enable[m] = 1'b1;
    fuse_cell_fault(m, 3 + m, m);
    fuse_cell_fault(m, 12 - m, 9 + m, 0);
  end
  fuse_test_and_apply(0);
  for (int m = 0; m < MEMORIES; m++) applied[m] = repair_value[m];
  repair_run(0);
  for (int m = 0; m < 4; m++) begin
    if (march_record_count(m) != 0) tb_error($sformatf("memory %0d fails after Apply", m));
  end
  repair_program();
  repair_reset(1'b1);
  for (int m = 0; m < 4; m++) begin
    if (repair_value[m] !== 38'(fuse_value_recorded(m, longint'(applied[m])))) begin
      tb_error($sformatf("memory %0d lost its repair", m));
    end
  end
  repair_verify(0);
endtask

// A Program reads from the word of the list end up, and its read-backs lie there too
function automatic void fuse_check_program_reads(input longint from, input int list_end,
                                                 input string step); /*verilator no_inline_task*/
  fuse_request_t list[$];
  fuse_requests(from, from, list);
  foreach (list[i]) begin
    if (!list[i].write && list[i].addr < list_end / OTP_DATA_W) begin
      tb_error($sformatf("%s: the Program reads word %0d, below the list end %0d", step,
                         list[i].addr, list_end));
      return;
    end
  end
endfunction

// Two rounds on two controllers, each memory taking every spare
task automatic test_fuse_two_rounds(); /*verilator no_inline_task*/
  int first_end;
  longint from;
  repair_init();
  for (int round = 0; round < 2; round++) begin
    for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
      int m = SLOTS_PER_CONTROLLER * round + j;
      plan_enable[m] = 1'b1;
      fuse_every_spare_faults(m);
    end
    fuse_test_and_apply(round);
    for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
      int m = SLOTS_PER_CONTROLLER * round + j;
      if (repair_value[m][3:0] !== 4'hF) begin
        tb_error($sformatf(
                 "memory %0d repair %s does not use every spare", m, repair_text(repair_value[m])));
      end
    end
    if (repair_unfused !== (MEMORIES'(8'hFF) << (SLOTS_PER_CONTROLLER * round))) begin
      tb_error($sformatf("unfused %h before the Program of round %0d", repair_unfused, round));
    end
    first_end = repair_fuse_used;
    from = bus_cycle;
    repair_program();
    fuse_check_program_reads(from, first_end, $sformatf("round %0d", round));
    for (int i = 0; i < u_otp.log_size(); i++) begin
      if (u_otp.log_addr(i) < first_end / 32) begin
        tb_error($sformatf("round %0d wrote OTP word %0d, below the list end %0d", round,
                           u_otp.log_addr(i), first_end));
      end
    end
  end
  repair_reset(1'b1);
  repair_verify(0);
  repair_verify(1);
endtask

task automatic test_fuse_full(); /*verilator no_inline_task*/
  longint from;
  repair_init();
  for (int variant = 0; variant < 2; variant++) begin
    fuse_image_clear();
    if (variant == 0) begin
      // a list ending 10 bits before the end
      while (fuse_image_cursor() < 1014 - 6) void'(fuse_image_append_skip());
    end else begin
      // a short list, and a leftover bit whose skip cover leaves too little room
      void'(fuse_image_append(4, longint'(fuse_random_value(4, 15))));
      fuse_image_set_bit(1000, 1);
    end
    fuse_load_image();
    mem_init();
    repair_model_reset();
    plan_enable[8] = 1'b1;
    fuse_cell_fault(8, 4, 1);
    fuse_test_and_apply(1);
    from = bus_cycle;
    repair_program(PROGRAM_FULL);
    fuse_check_program_reads(from, repair_fuse_used, $sformatf("variant %0d", variant));
  end
endtask

task automatic test_fuse_mismatch(); /*verilator no_inline_task*/
  int stuck = -1;
  repair_init();
  fuse_image_clear();
  void'(fuse_image_append(12, longint'(fuse_random_value(12, 3))));
  fuse_load_image();
  plan_enable[0] = 1'b1;
  plan_enable[1] = 1'b1;
  fuse_cell_fault(0, 2, 4);
  fuse_cell_fault(1, 7, 1);
  fuse_test_and_apply(0);

  // a bit inside the first new record, not its start bit
  otp_to_model();
  fuse_program_clear();
  for (int m = 0; m < MEMORIES; m++) begin
    if (repair_unfused[m]) fuse_program_set(m, longint'(repair_value[m]));
  end
  void'(fuse_program(repair_fuse_used));
  for (int k = repair_fuse_used + 1; k < fuse_program_end() && stuck < 0; k++) begin
    logic [31:0] word = 32'(fuse_program_word(k / 32));
    if (word[k%32] && fuse_image_bit(k) == 0) stuck = k;
  end
  $display("fuse bit %0d will not program", stuck);
  u_otp.set_stuck(stuck);
  repair_program(PROGRAM_MISMATCH);

  // the bit takes on the next attempt, and skip records cover the failed bits
  u_otp.set_stuck(-1);
  repair_program();
  if (fuse_program_skips() == 0) tb_error("the retry needed no skip records");
  repair_reset(1'b1);
  repair_verify(0);
endtask

// A failed fuse bit must never leave a record that stops later loads. Each
// round stops a Program on one bit, reloads, then completes it.
localparam int STUCK_SKIP = 0;
localparam int STUCK_BODY = 1;
localparam int STUCK_START = 2;
localparam int STUCK_OLD_END = 3;

function automatic string fuse_stuck_name(int place); /*verilator no_inline_task*/
  case (place)
    STUCK_SKIP: return "a skip record";
    STUCK_BODY: return "a new record's body";
    STUCK_START: return "a later record's start bit";
    default: return "the old-end bit";
  endcase
endfunction

// A bit of the last planned Program in the given place that the Program has to set
function automatic int fuse_pick_stuck(int place); /*verilator no_inline_task*/
  int candidates[$];
  for (int i = 0; i < fuse_program_records(); i++) begin
    int start = fuse_program_record_start(i);
    int length = fuse_program_record_length(i);
    bit skip = fuse_program_record_skip(i) != 0;
    for (int k = start; k < start + length; k++) begin
      logic [31:0] word = 32'(fuse_program_word(k / 32));
      if (!word[k%32] || fuse_image_bit(k) != 0) continue;
      case (place)
        STUCK_SKIP: if (skip && k != start) candidates.push_back(k);
        STUCK_BODY: if (!skip && k != start) candidates.push_back(k);
        STUCK_START: if (!skip && k == start && i > 0) candidates.push_back(k);
        default: if (i == 0 && k == start) candidates.push_back(k);
      endcase
    end
  end
  if (candidates.size() == 0) return -1;
  return candidates[$urandom_range(candidates.size() - 1)];
endfunction

task automatic fuse_mismatch_round(input int place, input bit leftover); /*verilator no_inline_task*/
  int memories[3] = '{16, 17, 21};
  logic [37:0] old_value[MEMORIES];
  logic [37:0] applied[MEMORIES];
  int old_end;
  int stuck;
  int set_bits = 0;

  // the list of earlier Programs, and a leftover bit of an interrupted one
  fuse_image_clear();
  void'(fuse_image_append(12, longint'(fuse_random_value(12, $urandom_range(15)))));
  void'(fuse_image_append(4, longint'(fuse_random_value(4, $urandom_range(15)))));
  old_end = fuse_image_cursor();
  if (leftover) fuse_image_set_bit(old_end + $urandom_range(20, 8), 1);
  fuse_load_image();
  for (int m = 0; m < MEMORIES; m++) old_value[m] = repair_value[m];

  // soft repairs of three memories
  mem_init();
  repair_model_reset();
  foreach (memories[i]) begin
    int m = memories[i];
    plan_enable[m] = 1'b1;
    fuse_cell_fault(m, 1 + i, 2 + i);
    fuse_cell_fault(m, (1 << spec_row_bits(m)) - 2 - i, 7 - i, 0);
  end
  fuse_test_and_apply(2);

  // the stuck bit from the model's plan of this Program
  otp_to_model();
  fuse_program_clear();
  for (int m = 0; m < MEMORIES; m++) begin
    if (repair_unfused[m]) fuse_program_set(m, longint'(repair_value[m]));
  end
  void'(fuse_program(repair_fuse_used));
  stuck = fuse_pick_stuck(place);
  $display("stuck bit in %s: bit %0d, list end %0d, %0d skip records planned",
           fuse_stuck_name(place), stuck, old_end, fuse_program_skips());
  if (stuck < 0) begin
    tb_error($sformatf("the planned Program has no bit in %s", fuse_stuck_name(place)));
    return;
  end
  u_otp.set_stuck(stuck);
  repair_program(PROGRAM_MISMATCH);

  // a reset loads the list as it was before the Program
  repair_reset(1'b1);
  if (repair_load_error || repair_fuse_used != old_end) begin
    tb_error($sformatf(
             "after the mismatch the list parses to bit %0d with load_error %b, expected %0d",
             repair_fuse_used,
             repair_load_error,
             old_end
             ));
  end
  for (int m = 0; m < MEMORIES; m++) begin
    if (repair_value[m] !== old_value[m]) begin
      tb_error($sformatf("memory %0d loads %s after the mismatch, expected %s", m,
                         repair_text(repair_value[m]), repair_text(old_value[m])));
    end
  end

  // the bit takes now, and skip records cover what the failed Program left
  u_otp.set_stuck(-1);
  for (int k = old_end; k < OTP_WORDS * OTP_DATA_W; k++) set_bits += fuse_image_bit(k);
  fuse_test_and_apply(2);
  for (int m = 0; m < MEMORIES; m++) applied[m] = repair_value[m];
  repair_program(PROGRAM_OK);
  $display("%0d bits left after the list end, covered by %0d skip records", set_bits,
           fuse_program_skips());
  if (set_bits != 0 && fuse_program_skips() == 0) begin
    tb_error("no skip records over the leftover bits");
  end
  repair_reset(1'b1);
  foreach (memories[i]) begin
    int m = memories[i];
    if (repair_value[m] !== 38'(fuse_value_recorded(m, longint'(applied[m])))) begin
      tb_error($sformatf("memory %0d loads %s, expected %s", m, repair_text(repair_value[m]),
                         repair_text(applied[m])));
    end
  end
  repair_verify(2);
endtask

// LEFTOVER BITS ENDING ON A WORD BOUNDARY
// The last set bit after the list end is bit 31 of a word: the word of the
// list end, a later word where the skip records end exactly on the next word
// boundary, and the last fuse bit, which leaves no room (fuse-full).
task automatic fuse_boundary_round(input int round); /*verilator no_inline_task*/
  int memories[2] = '{2, 5};
  logic [37:0] applied[MEMORIES];
  int old_end;
  int last;
  int word;
  int expected_code;

  // a list with an even end, so that six-bit skips can end on a word boundary
  do begin
    fuse_image_clear();
    repeat ($urandom_range(3, 1)) begin
      int m = $urandom_range(MEMORIES - 1);
      void'(fuse_image_append(m, longint'(fuse_random_value(m, $urandom_range(15)))));
    end
    old_end = fuse_image_cursor();
  end while (round == 1 && old_end % 2 != 0);

  case (round)
    0: word = (old_end % OTP_DATA_W == OTP_DATA_W - 1) ? old_end / OTP_DATA_W + 1 :
        old_end / OTP_DATA_W;
    1: begin
      word = old_end / OTP_DATA_W + 1;
      while ((OTP_DATA_W * (word + 1) - old_end) % 6 != 0) word++;
    end
    default: word = OTP_WORDS - 1;
  endcase
  last = OTP_DATA_W * word + OTP_DATA_W - 1;
  for (int k = old_end + 1; k < last; k++) begin
    if ($urandom_range(3) == 0) fuse_image_set_bit(k, 1);
  end
  fuse_image_set_bit(last, 1);
  expected_code = round < 2 ? PROGRAM_OK : PROGRAM_FULL;
  $display("list end %0d, last leftover bit %0d (bit %0d of word %0d), skips to %0d", old_end,
           last, last % OTP_DATA_W, word, old_end + 6 * ((last - old_end + 6) / 6));
  fuse_load_image();
  if (repair_load_error || repair_fuse_used != old_end) begin
    tb_error($sformatf("the list parses to bit %0d with load_error %b, expected %0d",
                       repair_fuse_used, repair_load_error, old_end));
  end

  // soft repairs of two memories, then Program over the leftover bits
  mem_init();
  repair_model_reset();
  foreach (memories[i]) begin
    int m = memories[i];
    plan_enable[m] = 1'b1;
    fuse_cell_fault(m, 1 + i, 2 + i);
    fuse_cell_fault(m, (1 << spec_row_bits(m)) - 2 - i, 7 - i, 0);
  end
  fuse_test_and_apply(0);
  for (int m = 0; m < MEMORIES; m++) applied[m] = repair_value[m];
  repair_program(expected_code);
  if (expected_code != PROGRAM_OK) return;
  if (fuse_program_skips() == 0) tb_error("no skip records over the leftover bits");

  repair_reset(1'b1);
  if (repair_load_error || repair_fuse_used != fuse_program_end()) begin
    tb_error($sformatf("after Program the list parses to bit %0d with load_error %b, expected %0d",
                       repair_fuse_used, repair_load_error, fuse_program_end()));
  end
  foreach (memories[i]) begin
    int m = memories[i];
    if (repair_value[m] !== 38'(fuse_value_recorded(m, longint'(applied[m])))) begin
      tb_error($sformatf("memory %0d loads %s, expected %s", m, repair_text(repair_value[m]),
                         repair_text(applied[m])));
    end
  end
endtask

task automatic test_fuse_leftover_boundary(); /*verilator no_inline_task*/
  repair_init();
  for (int round = 0; round < 3; round++) fuse_boundary_round(round);
endtask

task automatic test_fuse_mismatch_reload(); /*verilator no_inline_task*/
  repair_init();
  fuse_mismatch_round(STUCK_SKIP, 1'b1);
  fuse_mismatch_round(STUCK_BODY, 1'b0);
  fuse_mismatch_round(STUCK_START, 1'b0);
  fuse_mismatch_round(STUCK_OLD_END, 1'b0);
  fuse_mismatch_round(STUCK_OLD_END, 1'b1);
endtask

// Requests that must be refused, and the hold on the memories while the loader
// owns the chain
task automatic test_fuse_refusals(); /*verilator no_inline_task*/
  int slots[$];
  logic [1023:0] status;
  int polls;

  repair_init();
  plan_enable[8] = 1'b1;
  fuse_cell_fault(8, 5, 2);
  fuse_test_and_apply(1);
  plan_enable[16] = 1'b1;
  fuse_cell_fault(16, 3, 7);
  repair_configure(2);
  repair_run(2);
  if (repair_unfused == '0 || bira_model_changed(2, 0) == 0) begin
    tb_error("analysis gave nothing to refuse");
  end

  // during a March
  for (int m = 0; m < 8; m++) begin
    plan_enable[m] = 1'b1;
    plan_group[m]  = m;
  end
  repair_configure(0, 1'b1);
  mem_start(0);
  repair_apply(1'b1);
  repair_program(PROGRAM_BUSY);
  slots.push_back(ctrl_status_slot(0));
  slots.push_back(fifo_status_slot(0));
  mem_open(slots);
  mem_seg_read(ctrl_status_slot(0), status);
  if (status[CTRL_BUSY] !== 1'b1) tb_error("the March ended before the requests were checked");
  mem_drain(0);
  mem_check_run(0, 1'b0);

  // with the chain SIB open
  slots.delete();
  slots.push_back(LOADER_CONFIG_SLOT);
  slots.push_back(LOADER_STATUS_SLOT);
  slots.push_back(CHAIN_SLOT);
  repair_sync();
  mem_open(slots);
  if (!net_sib_open[CHAIN_SLOT]) tb_error("the chain SIB did not open");
  repair_apply(1'b1);
  repair_program(PROGRAM_BUSY);
  slots.delete();
  mem_open(slots);

  // without program_enable
  repair_program(PROGRAM_DISABLED);

  // taken, with every memory held and its requests dropped
  repair_apply(1'b0, 1'b1);
  repair_program(-1, 1'b1);
  repair_reset(1'b1);

  // during the load, which the OTP holds up
  u_otp.set_hold(1'b1);
  sys_reset(5);
  net_chain_locked = 1'b1;
  slots.push_back(CHAIN_SLOT);
  mem_open(slots);
  if (net_sib_open[CHAIN_SLOT]) tb_error("the model opened the locked chain SIB");
  loader_open();
  mem_seg_rw(LOADER_STATUS_SLOT, 1024'(1) << LOADER_APPLY, status);
  if (status[LOADER_LOAD_BUSY] !== 1'b1 || status[LOADER_LOAD_DONE] !== 1'b0) begin
    tb_error($sformatf("load_busy %b load_done %b while the OTP holds the load",
                       status[LOADER_LOAD_BUSY], status[LOADER_LOAD_DONE]));
  end
  loader_enable(1'b1);
  mem_seg_rw(LOADER_STATUS_SLOT, 1024'(1) << LOADER_PROGRAM, status);
  polls = 0;
  do begin
    mem_seg_read(LOADER_STATUS_SLOT, status);
    polls++;
  end while (status[LOADER_PROGRAM_DONE] !== 1'b1 && polls < 10);
  if (status[LOADER_PROGRAM_DONE] !== 1'b1 || loader_program_error(status) != PROGRAM_BUSY ||
      status[LOADER_APPLY_BUSY] !== 1'b0 || loader_unfused(status) !== '0 ||
      status[LOADER_LOAD_BUSY] !== 1'b1) begin
    tb_error($sformatf("during the load: status bits 10:0 %b, expected Program refused with 5",
                       status[10:0]));
  end
  if (o_mem_ready !== '0) tb_error("memories ready during the load");
  u_otp.set_hold(1'b0);
  net_chain_locked = 1'b0;
  repair_load(1'b1);
endtask

// PROGRAM WHILE ANALYSIS RUNS
// BIST_STATUS[0] must show analysis_busy before and after a request, so that
// the request came while it was 1.
task automatic fuse_expect_analysis(input string step); /*verilator no_inline_task*/
  logic [31:0] word;
  reg_read("BIST_STATUS", word, 0);
  if (reg_get(word, "BIST_STATUS.analysis_busy") != 1) begin
    tb_error($sformatf("%s: BIST_STATUS[0] %h, analysis_busy is not 1", step, word));
  end
endtask

// A refused Program ends at once with error 5, touches no OTP word and
// changes neither the list end nor the unfused bits.
task automatic fuse_expect_refused(input string step); /*verilator no_inline_task*/
  logic [31:0] word;
  logic [31:0] irq;
  reg_read("FUSE_STATUS", word);
  if (reg_get(word, "FUSE_STATUS.program_busy") != 0 || reg_get(
          word, "FUSE_STATUS.program_done") != 1 || reg_get(
          word, "FUSE_STATUS.program_error") != PROGRAM_BUSY) begin
    tb_error($sformatf("%s: FUSE_STATUS %h, expected Program done with error %0d", step, word,
                       PROGRAM_BUSY));
  end
  if (reg_get(word, "FUSE_STATUS.fuse_used") != repair_fuse_used) begin
    tb_error($sformatf("%s: fuse_used %0d, expected %0d", step,
                       reg_get(word, "FUSE_STATUS.fuse_used"), repair_fuse_used));
  end
  reg_read("UNFUSED", word);
  if (word[MEMORIES-1:0] !== repair_unfused) begin
    tb_error($sformatf("%s: UNFUSED %h, expected %h", step, word, repair_unfused));
  end
  reg_read("IRQ_STATUS", irq);
  if (reg_get(irq, "IRQ_STATUS.fuse_done") != 1) tb_error($sformatf("%s: fuse_done not set", step));
  reg_write("IRQ_STATUS", reg_put("IRQ_STATUS.fuse_done", 1));
  if (u_otp.access_count() != 0) begin
    tb_error($sformatf("%s: the refused Program made %0d OTP requests, %0d of them writes", step,
                       u_otp.access_count(), u_otp.log_size()));
  end
endtask

localparam int FUSE_APB_MARGIN = 2;  // cycles around the write's access cycle

task automatic test_fuse_analysis_busy(); /*verilator no_inline_task*/
  logic [31:0] command;
  logic [31:0] word;
  logic [1023:0] status;
  int polls;
  int decided[2] = '{0, 0};
  int either = 0;
  int analysis_only = 0;
  int none[$];

  // something to program: a repair applied on controller 1
  repair_init();
  plan_enable[8] = 1'b1;
  fuse_cell_fault(8, 5, 2);
  fuse_test_and_apply(1);
  if (repair_unfused == '0) tb_error("analysis gave nothing to program");
  reg_write("IRQ_STATUS", reg_put("IRQ_STATUS.fuse_done", 1));

  // a long analysis on controller 0
  for (int m = 0; m < 8; m++) begin
    plan_enable[m] = 1'b1;
    plan_group[m]  = m;
    bira_every_read_fails(m);
  end
  repair_configure(0);
  command = reg_put("FUSE_CMD.program", 1) | reg_put("FUSE_CMD.key", regs_key());

  // over APB with the key
  u_otp.clear_log();
  repair_start(0);
  fuse_expect_analysis("before the APB request");
  reg_write("FUSE_CMD", command);
  fuse_expect_analysis("after the APB request");
  fuse_expect_refused("Program over APB during analysis");
  repair_finish(0);

  // from the loader status segment, with program_enable
  loader_enable(1'b1);
  u_otp.clear_log();
  repair_start(0);
  loader_open();
  fuse_expect_analysis("before the setup-network request");
  mem_seg_rw(LOADER_STATUS_SLOT, 1024'(1) << LOADER_PROGRAM, status);
  fuse_expect_analysis("after the setup-network request");
  polls = 0;
  do begin
    mem_seg_read(LOADER_STATUS_SLOT, status);
    polls++;
  end while (status[LOADER_PROGRAM_DONE] !== 1'b1 && polls < 10);
  if (loader_program_error(status) != PROGRAM_BUSY || loader_unfused(status) !== repair_unfused) begin
    tb_error($sformatf("setup-network request during analysis: loader status bits 10:0 %b, %s",
                       status[10:0], "expected Program done with error 5"));
  end
  fuse_expect_refused("Program from the setup network during analysis");
  repair_finish(0);

  // once the analysis is over, Program writes exactly the one planned record
  repair_program(-1);
  if (repair_unfused != '0) tb_error("the unfused bits survive Program");

  // Requests over APB one cycle apart around the end of the lock. Nothing is
  // unfused now, so a Program that is not refused ends without error.
  mem_open('{ctrl_status_slot(0), fifo_status_slot(0)});
  lock_map(0);
  u_otp.clear_log();
  for (int offset = lock_end - 12; offset <= lock_end + 8; offset++) begin
    longint call;
    logic slverr;
    int expected = lock_expect(offset + 1, FUSE_APB_MARGIN);
    int code;
    @(negedge clk);
    call = bus_cycle;
    fork
      lock_start(0);
      apb_transfer(1'b1, reg_addr("FUSE_CMD"), command, call + offset, word, slverr);
    join
    lock_wait_idle(0);
    reg_read("FUSE_STATUS", word);
    code = int'(reg_get(word, "FUSE_STATUS.program_error"));
    if (reg_get(word, "FUSE_STATUS.program_done") != 1 || !(code inside {PROGRAM_OK, PROGRAM_BUSY}))
    begin
      tb_error($sformatf("offset %0d: FUSE_STATUS %h", offset, word));
    end
    if (expected >= 0 && code != (expected ? PROGRAM_BUSY : PROGRAM_OK)) begin
      tb_error($sformatf("offset %0d: Program error %0d, expected %0d ({analysis_busy, busy} %b)",
                         offset, code, expected ? PROGRAM_BUSY : PROGRAM_OK,
                         lock_timeline[offset+1]));
    end
    if (expected < 0) either++;
    else decided[expected]++;
    if (expected == 1 && lock_analysis_only(offset + 1, FUSE_APB_MARGIN)) analysis_only++;
  end
  $display("requests at the end: %0d refused, %0d taken, %0d either, %0d refused by analysis alone",
           decided[1], decided[0], either, analysis_only);
  if (decided[0] == 0 || decided[1] == 0) tb_error("the requests miss the end of the lock");
  if (lock_window == 0) $display("busy covers analysis_busy, so no request is refused by it alone");
  if (u_otp.log_size() != 0) tb_error($sformatf("%0d OTP writes around the end", u_otp.log_size()));
  mem_open(none);
endtask

// REQUESTS AROUND A PENDING DECISION
// A request is decided one cycle before o_otp_req rises. Each run puts one
// disturbance into that cycle, which is cycle 1 of a load or the cycle after
// word 0 returned, and compares the requests with an undisturbed load.
localparam int PENDING_RESET = 0;
localparam int PENDING_TRST = 1;

fuse_request_t fuse_reference[$];  // power-on load, from its cycle 0
fuse_request_t fuse_restart_reference[$];  // restarted load, from the cycle before i_trst_n falls
int fuse_restart_end;  // END command of the sequence

// Cycles counted from the first request
function automatic void fuse_requests_from_first(input fuse_request_t list[$],
                                                 output fuse_request_t shifted[$]); /*verilator no_inline_task*/
  longint first;
  shifted = list;
  if (list.size() == 0) return;
  first = list[0].raised;
  foreach (shifted[i]) begin
    shifted[i].raised -= first;
    shifted[i].taken -= first;
    if (!shifted[i].write) shifted[i].returned -= first;
  end
endfunction

// i_rst_n or i_trst_n low in the given cycle of a power-on load
task automatic fuse_pulse_in_load(input int kind, input int pending); /*verilator no_inline_task*/
  fuse_request_t seen[$];
  fuse_request_t earlier[$];
  fuse_request_t expected[$];
  longint first_start;
  string step;

  step = $sformatf("%s in cycle %0d of the load", kind == PENDING_RESET ? "i_rst_n" : "i_trst_n",
                   pending);
  u_otp.clear_log();
  sys_reset(5);
  @(negedge clk);
  first_start = bus_cycle;
  repeat (pending) @(posedge clk);
  if (kind == PENDING_RESET) sys_reset(1, 1'b1);
  else tap_trst(1);
  repair_load(1'b1);
  $display("%s: load ended in cycle %0d after %0d OTP reads", step, repair_load_cycles,
           u_otp.read_count);
  if (repair_load_cycles > LOAD_LIMIT) begin
    tb_error($sformatf("%s: load ended in cycle %0d, limit %0d", step, repair_load_cycles,
                       LOAD_LIMIT));
  end

  // i_trst_n leaves every request as it was
  fuse_requests(first_start, first_start, seen);
  if (kind == PENDING_TRST) begin
    fuse_compare_requests(seen, fuse_reference, step);
    return;
  end

  // the reset lets nothing decided before it out, and the new load starts over
  if (u_otp.load_start != first_start + pending + 1) begin
    tb_error($sformatf("%s: the new load starts %0d cycles after the first, expected %0d", step,
                       u_otp.load_start - first_start, pending + 1));
  end
  foreach (fuse_reference[i]) begin
    if (fuse_reference[i].raised < pending) expected.push_back(fuse_reference[i]);
  end
  foreach (seen[i]) begin
    if (seen[i].raised < u_otp.load_start - first_start) earlier.push_back(seen[i]);
  end
  fuse_compare_requests(earlier, expected, {step, ", before the reset"});
  fuse_requests(u_otp.load_start, u_otp.load_start, seen);
  fuse_compare_requests(seen, fuse_reference, {step, ", after the reset"});
endtask

// The TAP opens the chain SIB and shifts the chain, and an i_trst_n pulse
// closes it, which restarts the load. With access >= 0 a sequence starts with
// its IST_CTRL access phase in that cycle after the base, a change of master
// while the load runs.
task automatic fuse_restart_run(input longint access, input string step,
                                output fuse_request_t seen[$]); /*verilator no_inline_task*/
  longint base;
  int slots[$];
  logic [31:0] rdata;
  logic slverr;
  bit done;

  slots.push_back(CHAIN_SLOT);
  mem_open(slots);
  mem_seg_write(CHAIN_SLOT, setup_random_value(CHAIN_SLOT));
  u_otp.clear_log();
  u_otp.expect_restart();
  @(negedge clk);
  base = bus_cycle;
  fork
    tap_trst(2);
    if (access >= 0) begin
      apb_transfer(1'b1, reg_addr("IST_CTRL"), reg_put("IST_CTRL.start", 1), base + access, rdata,
                   slverr);
    end
  join
  repair_expect_reload(0, step);

  // cycle 0 of the restarted load comes after the base, so this bound is the tighter one
  if (bus_cycle - base > LOAD_LIMIT) begin
    tb_error($sformatf("%s: memories ready %0d cycles after the base, limit %0d", step,
                       bus_cycle - base, LOAD_LIMIT));
  end
  if (access >= 0) begin
    ist_wait(IST_WAIT_LIMIT, done);
    if (done) ist_check_end(0, fuse_restart_end, 0);
  end
  repair_read_chain(step);
  fuse_requests(base, base, seen);
endtask

task automatic test_fuse_request_boundary(); /*verilator no_inline_task*/
  fuse_request_t seen[$];
  fuse_request_t from_first[$];
  fuse_request_t expected[$];
  int pending[2];
  longint restart_first;
  longint restart_pending[2];

  repair_init();
  u_otp.set_latency(8);
  u_otp.set_backpressure(0);
  fuse_build_full(MIX_RANDOM);
  model_to_otp();

  // undisturbed power-on load
  u_otp.clear_log();
  sys_reset(5);
  repair_load(1'b1);
  fuse_requests(u_otp.load_start, u_otp.load_start, fuse_reference);
  fuse_check_first_reads("undisturbed load");
  if (fuse_reference.size() < 2) begin
    tb_error("the power-on load made fewer than two requests");
    return;
  end
  pending[0] = int'(fuse_reference[0].raised) - 1;
  pending[1] = int'(fuse_reference[0].returned) + 1;

  // i_rst_n and i_trst_n in the cycles before word 0 and word 1 are raised,
  // which are the cycle before word 0 and the cycle after word 0 returned
  foreach (pending[p]) fuse_pulse_in_load(PENDING_RESET, pending[p]);
  foreach (pending[p]) fuse_pulse_in_load(PENDING_TRST, pending[p]);

  // the restarted load behaves as the power-on load
  ist_prepare();
  void'(ist_put_wait(100));
  fuse_restart_end = ist_put_end();
  ist_load(32'h0001_0000, 32'h0002_0000);
  reg_write("IST_PROG_ADDR", ist_prog_addr);
  reg_write("IST_RESULT_ADDR", ist_result_addr);
  fuse_restart_run(-1, "load restarted by i_trst_n", fuse_restart_reference);
  if (fuse_restart_reference.size() < 2) begin
    tb_error("the restarted load made fewer than two requests");
    return;
  end
  fuse_requests_from_first(fuse_restart_reference, from_first);
  fuse_requests_from_first(fuse_reference, expected);
  fuse_compare_requests(from_first, expected, "restarted load against the power-on load");
  restart_first = fuse_restart_reference[0].raised;
  restart_pending[0] = restart_first - 1;
  restart_pending[1] = fuse_restart_reference[0].returned + 1;
  $display("restarted load: word 0 raised %0d cycles after the base, word 0 returned %0d later",
           restart_first, fuse_restart_reference[0].returned - restart_first);

  // A sequence takes the network in its pending cycles. The specification
  // does not give the cycle in which a run starts after its IST_CTRL write,
  // so the access phase moves over the two cycles before as well.
  foreach (restart_pending[p]) begin
    for (int offset = -2; offset <= 0; offset++) begin
      string step;
      step = $sformatf("sequence started with its access phase %0d cycles from pending cycle %0d",
                       offset, restart_pending[p]);
      fuse_restart_run(restart_pending[p] + offset, step, seen);
      fuse_compare_requests(seen, fuse_restart_reference, step);
    end
  end
  ist_finish_checks();
endtask

// The whole flow on every controller
task automatic test_fuse_repair_flow(); /*verilator no_inline_task*/
  repair_init();
  for (int m = 0; m < MEMORIES; m++) begin
    plan_enable[m] = 1'b1;
    if ($urandom_range(3) != 0) fuse_random_faults(m);
  end
  for (int c = 0; c < CONTROLLERS; c++) begin
    repair_configure(c);
    repair_run(c);
  end
  repair_apply(1'b0, 1'b1);
  for (int c = 0; c < CONTROLLERS; c++) begin
    repair_run(c);
    for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
      int m = SLOTS_PER_CONTROLLER * c + j;
      if (march_record_count(m) != 0) tb_error($sformatf("memory %0d fails after Apply", m));
    end
  end
  repair_program(-1, 1'b1);
  repair_reset(1'b1);
  for (int c = 0; c < CONTROLLERS; c++) repair_verify(c);
endtask

// PROGRAM TIME
// A Program requested over APB acts in the cycle after the write's access
// phase (u), ends in cycle u + T, and IRQ_STATUS.fuse_done and with it o_irq
// are 1 from u + T + 1. The OTP answers every read in exactly the given
// latency and holds i_otp_ready low for exactly ready_low cycles after each
// program, or keeps it high with ready_low 0, so T must also equal the close
// value that the specification gives.
task automatic fuse_timed_program(input int latency, input int ready_low, input string step); /*verilator no_inline_task*/
  longint cycles;
  int bound;
  int close;
  u_otp.set_latency(latency);
  u_otp.set_backpressure(0);
  u_otp.set_program_busy(ready_low);
  u_otp.set_program_ready_high(ready_low == 0);
  repair_program_apb = 1'b1;
  repair_program(PROGRAM_OK);
  repair_program_apb = 1'b0;
  u_otp.set_program_ready_high(1'b0);
  u_otp.set_program_busy(0);
  if (repair_program_end < 0) return;

  cycles = repair_program_end - repair_program_command - 2;
  bound = fuse_program_bound(latency, ready_low);
  close = fuse_program_time(latency, ready_low);
  $display("%s: list end %0d, %0d skip and %0d new records, %0d OTP writes, %0d empty words",
           step, fuse_program_record_start(0), fuse_program_skips(),
           fuse_program_records() - fuse_program_skips(), u_otp.log_size(),
           fuse_program_empty_words());
  $display("%s: latency %0d, ready low %0d, Program time %0d cycles, bound %0d, close value %0d",
           step, latency, ready_low, cycles, bound, close);
  if (u_otp.log_size() == 0) tb_error($sformatf("%s: the Program wrote nothing", step));
  if (cycles > bound) begin
    tb_error($sformatf("%s: Program took %0d cycles, the bound is %0d", step, cycles, bound));
  end
  if (cycles != close) begin
    tb_error($sformatf("%s: Program took %0d cycles, the specification gives %0d for this OTP",
                       step, cycles, close));
  end
endtask

// The list and the loaded repairs after a reset against those applied
task automatic fuse_check_loaded(input logic [37:0] applied[MEMORIES],
                                 input logic [MEMORIES-1:0] memories, input string step); /*verilator no_inline_task*/
  int programmed_end = fuse_program_end();
  repair_reset(1'b1);
  if (repair_load_error || repair_fuse_used != programmed_end) begin
    tb_error($sformatf("%s: the list parses to bit %0d with load_error %b, expected %0d", step,
                       repair_fuse_used, repair_load_error, programmed_end));
  end
  for (int m = 0; m < MEMORIES; m++) begin
    if (!memories[m]) continue;
    if (repair_value[m] !== 38'(fuse_value_recorded(m, longint'(applied[m])))) begin
      tb_error($sformatf("%s: memory %0d loads %s, expected %s", step, m,
                         repair_text(repair_value[m]), repair_text(applied[m])));
    end
  end
endtask

// Soft repairs of the given memories by analysis and Apply
task automatic fuse_apply_memories(input int memories[$], input string step,
                                   output logic [MEMORIES-1:0] applied); /*verilator no_inline_task*/
  bit used[CONTROLLERS] = '{default: 1'b0};
  applied = '0;
  mem_init();
  repair_model_reset();
  foreach (memories[i]) begin
    int m = memories[i];
    plan_enable[m] = 1'b1;
    fuse_cell_fault(m, 1 + i % 4, 2 + i % 4);
    if (i % 2 == 1) fuse_cell_fault(m, (1 << spec_row_bits(m)) - 2 - i % 4, 7 - i % 4, 0);
    used[m/SLOTS_PER_CONTROLLER] = 1'b1;
    applied[m] = 1'b1;
  end
  for (int c = 0; c < CONTROLLERS; c++) begin
    if (!used[c]) continue;
    repair_configure(c);
    repair_run(c);
  end
  repair_apply();
  if (repair_unfused !== applied) begin
    tb_error($sformatf("%s: unfused %h after Apply, expected %h", step, repair_unfused, applied));
  end
endtask

// The specification's worst case: an empty list with a bit left at or above
// bit 582 and below 588, so that 98 skip records fill words 0 to 18, then a
// record without spares for every memory, whose repairs are taken out through
// the chain after Apply. The OTP answers at latency 8 and holds ready low for
// 4 cycles after a program, or keeps it high with +OTP_READY_HIGH.
localparam int WORST_BOUND_DEFAULT = 5641;  // the specification's figures, latency 8 and ready low 4
localparam int WORST_BOUND_READY_HIGH = 5321;  // and with ready kept high

task automatic test_fuse_program_time_worst(); /*verilator no_inline_task*/
  int every[$];
  logic [MEMORIES-1:0] applied;
  logic [37:0] values[MEMORIES];
  int ready_low = u_otp.program_ready_high ? 0 : 4;
  int stated = ready_low == 0 ? WORST_BOUND_READY_HIGH : WORST_BOUND_DEFAULT;
  repair_init();
  fuse_image_clear();
  fuse_image_set_bit($urandom_range(587, 582), 1);
  fuse_load_image();
  if (repair_load_error || repair_fuse_used != 0) begin
    tb_error($sformatf("the list parses to bit %0d with load_error %b, expected 0",
                       repair_fuse_used, repair_load_error));
  end
  for (int m = 0; m < MEMORIES; m++) every.push_back(m);
  fuse_apply_memories(every, "worst case", applied);

  for (int m = 0; m < MEMORIES; m++) repair_value[m] = '0;
  bira_write_chain();
  repair_sync();
  repair_check_ports("after the chain write");
  for (int m = 0; m < MEMORIES; m++) values[m] = repair_value[m];

  fuse_timed_program(8, ready_low, "worst case");
  if (fuse_program_skips() != 98 || fuse_program_end() != 1020) begin
    tb_error($sformatf("the worst case has %0d skip records and ends at bit %0d, expected 98 and %s",
                       fuse_program_skips(), fuse_program_end(), "1,020"));
  end
  if (REPAIR_DEFAULT_TABLE && fuse_program_bound(8, ready_low) != stated) begin
    tb_error($sformatf("the fuse model bounds the worst case by %0d cycles, the specification by %0d",
                       fuse_program_bound(8, ready_low), stated));
  end
  fuse_check_loaded(values, applied, "worst case");
endtask

// Records of the given memories on a fuse that already holds a list, with
// a leftover bit after it where asked
task automatic fuse_program_some(input int memories[$], input bit leftover, input int latency,
                                 input int ready_low, input string step); /*verilator no_inline_task*/
  logic [37:0] values[MEMORIES];
  logic [MEMORIES-1:0] applied;
  int old_end;

  repair_init();
  fuse_image_clear();
  void'(fuse_image_append(12, longint'(fuse_random_value(12, 15))));
  void'(fuse_image_append(20, longint'(fuse_random_value(20, $urandom_range(15)))));
  old_end = fuse_image_cursor();
  if (leftover) fuse_image_set_bit(old_end + $urandom_range(40, 8), 1);
  fuse_load_image();
  fuse_apply_memories(memories, step, applied);
  for (int m = 0; m < MEMORIES; m++) values[m] = repair_value[m];
  fuse_timed_program(latency, ready_low, step);
  if (leftover && fuse_program_skips() == 0) tb_error($sformatf("%s: no skip records", step));
  fuse_check_loaded(values, applied, step);
endtask

// One record, at both ends of the read latency and with a long ready-low time
task automatic test_fuse_program_time_small(); /*verilator no_inline_task*/
  fuse_program_some('{3}, 1'b0, 1, 12, "one record, latency 1");
  fuse_program_some('{17}, 1'b0, 8, 1, "one record, latency 8");
endtask

// An OTP that keeps i_otp_ready high after each program: records of three
// controllers over skip records, then a single record
task automatic test_fuse_program_time_ready_high(); /*verilator no_inline_task*/
  fuse_program_some('{2, 9, 17, 22}, 1'b1, $urandom_range(8, 1), 0, "ready kept high");
  fuse_program_some('{0}, 1'b0, 8, 0, "ready kept high, one record");
endtask

// DISPATCH
task automatic run_fuse_test(input string name, output bit found); /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "fuse_load_timing": test_fuse_load_timing();
    "fuse_load_error": test_fuse_load_error();
    "fuse_skip_override": test_fuse_skip_override();
    "fuse_load_resets": test_fuse_load_resets();
    "fuse_program_reset": test_fuse_program_reset();
    "fuse_verify_program": test_fuse_verify_program();
    "fuse_two_rounds": test_fuse_two_rounds();
    "fuse_full": test_fuse_full();
    "fuse_mismatch": test_fuse_mismatch();
    "fuse_mismatch_reload": test_fuse_mismatch_reload();
    "fuse_leftover_boundary": test_fuse_leftover_boundary();
    "fuse_refusals": test_fuse_refusals();
    "fuse_analysis_busy": test_fuse_analysis_busy();
    "fuse_repair_flow": test_fuse_repair_flow();
    "fuse_request_boundary": test_fuse_request_boundary();
    "fuse_program_time_worst": test_fuse_program_time_worst();
    "fuse_program_time_small": test_fuse_program_time_small();
    "fuse_program_time_ready_high": test_fuse_program_time_ready_high();
    default: found = 1'b0;
  endcase
  if (found && u_otp.error_count != 0) begin
    tb_error($sformatf("the OTP model saw %0d errors", u_otp.error_count));
  end
endtask
