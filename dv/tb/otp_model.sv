// Set-only OTP array with drawn read latency, backpressure and a check of the request rules.
module shk_otp_model #(
    parameter int WORDS = 32,
    parameter int WIDTH = 32
) (
    input logic clk,
    input logic rst_n,
    input logic req,
    input logic we,
    input logic [$clog2(WORDS)-1:0] addr,
    input logic [WIDTH-1:0] wdata,
    output logic ready,
    output logic rvalid,
    output logic [WIDTH-1:0] rdata
);

  localparam int MAX_LATENCY = 8;
  localparam int FIRST_READ_CYCLE = 26;  // word 0 of a load after i_rst_n
  localparam int REQUEST_GAP = 2;  // cycles from rvalid, or from the ready after a program
  localparam int READBACK_GAP = 3;  // from the ready that ends a program to its read-back
  localparam longint NEVER = -1000;

  typedef struct {
    longint cycle;
    int addr;
    logic [WIDTH-1:0] wdata;
  } program_t;

  typedef struct {
    bit write;
    int addr;
    logic [WIDTH-1:0] data;  // written, or returned by a read
    longint raised;  // cycle in which o_otp_req rose for it
    longint taken;
    longint returned;  // rvalid cycle of a read
  } access_t;

  // The content outlives a reset of the block, so repairs add up within one test.
  logic [WIDTH-1:0] words[WORDS];

  // SETTINGS
  int fixed_latency = 0;  // 0 draws each read's latency from 1 to MAX_LATENCY
  int ready_low_percent = 25;  // cycles with ready low outside a program
  int program_busy_max = 4;  // ready stays low 1 to this many cycles after a program
  int program_busy = 0;  // 0 draws each program's low cycles up to program_busy_max
  bit program_ready_high = 1'b0;  // ready stays high after a program (+OTP_READY_HIGH)
  int stuck_bit = -1;  // fuse bit that never programs
  bit hold_ready_low = 1'b0;  // ready low until cleared
  bit trace = 1'b0;  // print every request taken (+OTP_TRACE)

  // STATE AND LOGS
  longint cycle = 0;
  bit read_pending = 1'b0;
  int countdown = 0;
  logic [WIDTH-1:0] pending_data;
  int busy = 0;
  bit reset_before = 1'b0;
  int read_count = 0;
  int program_count = 0;
  int error_count = 0;
  program_t programs[$];
  access_t accesses[$];  // every request taken, in order
  string errors[$];  // the testbench reports them

  // REQUEST TIMING STATE
  // Cycles are those of the testbench's bus_cycle, and a load's cycle 0 is
  // the first cycle with i_rst_n high.
  longint load_start = NEVER;
  longint load_cycle = -1;
  bit early_first_read = 1'b0;
  bit first_read_due = 1'b0;  // the next read is word 0 of a load
  bit word0_outstanding = 1'b0;
  longint word0_return = NEVER;  // word 1 is due two cycles later
  bit request_up = 1'b0;
  longint request_raised = NEVER;
  int last_read = -1;
  longint last_return = NEVER;
  bit program_open = 1'b0;  // a program was taken and ready has not risen since
  longint program_ready = NEVER;
  bit readback_due = 1'b0;  // the next request raised is the read-back of a program
  bit ready_after_program = 1'b0;  // the next cycle follows a program taken with ready kept high

  initial begin
    trace = $test$plusargs("OTP_TRACE");
    program_ready_high = $test$plusargs("OTP_READY_HIGH");
    foreach (words[i]) words[i] = '0;
    ready  = 1'b1;
    rvalid = 1'b0;
    rdata  = '0;
  end

  // CONTROL
  function automatic void clear();
    foreach (words[i]) words[i] = '0;
    programs.delete();
    accesses.delete();
    last_read = -1;
  endfunction

  function automatic void set_word(int index, logic [WIDTH-1:0] value);
    words[index] = value;
  endfunction

  function automatic logic [WIDTH-1:0] get_word(int index);
    return words[index];
  endfunction

  function automatic void set_latency(int latency);
    fixed_latency = latency;
  endfunction

  function automatic void set_backpressure(int percent);
    ready_low_percent = percent;
  endfunction

  function automatic void set_stuck(int fuse_bit);
    stuck_bit = fuse_bit;
  endfunction

  function automatic void set_hold(bit hold);
    hold_ready_low = hold;
  endfunction

  function automatic void set_program_busy(int cycles);
    program_busy = cycles;
  endfunction

  function automatic void set_program_ready_high(bit high);
    program_ready_high = high;
  endfunction

  function automatic void clear_log();
    programs.delete();
    accesses.delete();
    last_read = -1;
    read_count = 0;
    program_count = 0;
  endfunction

  function automatic int log_size();
    return programs.size();
  endfunction

  function automatic int log_addr(int index);
    return programs[index].addr;
  endfunction

  function automatic logic [WIDTH-1:0] log_wdata(int index);
    return programs[index].wdata;
  endfunction

  function automatic longint log_cycle(int index);
    return programs[index].cycle;
  endfunction

  function automatic int access_count();
    return accesses.size();
  endfunction

  function automatic bit access_write(int index);
    return accesses[index].write;
  endfunction

  function automatic int access_addr(int index);
    return accesses[index].addr;
  endfunction

  function automatic logic [WIDTH-1:0] access_data(int index);
    return accesses[index].data;
  endfunction

  function automatic longint access_raised(int index);
    return accesses[index].raised;
  endfunction

  function automatic longint access_taken(int index);
    return accesses[index].taken;
  endfunction

  function automatic longint access_returned(int index);
    return accesses[index].returned;
  endfunction

  // The next read must be word 0 of a load that a change of master restarted,
  // so that word 1 is checked as after i_rst_n.
  function automatic void expect_restart();
    first_read_due = 1'b1;
  endfunction

  function automatic void fail(string text);
    error_count++;
    errors.push_back($sformatf("OTP: %s", text));
  endfunction

  // REQUEST TIMING
  // Called at the edge that ends cycle now, with the model's rvalid and ready
  // still showing their values in that cycle. The fuse manager registers each
  // request decision, so a request follows what it waits for by two cycles.
  function automatic void request_timing(longint now);
    bit raised;

    if (rvalid) begin
      last_return = now;
      if (last_read >= 0) accesses[last_read].returned = now;
      if (word0_outstanding) word0_return = now;
      word0_outstanding = 1'b0;
    end
    if (program_open && ready) begin
      program_ready = now;
      program_open  = 1'b0;
      readback_due  = 1'b1;
    end
    raised = req === 1'b1 && !request_up;
    request_up = req === 1'b1;
    if (raised) request_raised = now;

    // word 0 after i_rst_n
    load_cycle = reset_before ? 0 : load_cycle + 1;
    if (reset_before) load_start = now;
    if (load_cycle < FIRST_READ_CYCLE && raised) begin
      fail($sformatf("request raised in cycle %0d of the load, word 0 is due in cycle %0d",
                     load_cycle, FIRST_READ_CYCLE));
      early_first_read = 1'b1;
    end
    if (load_cycle == FIRST_READ_CYCLE && !early_first_read &&
        !(raised && we === 1'b0 && addr == 0)) begin
      fail($sformatf("no read of word 0 raised in cycle %0d of the load (req %b, we %b, addr %0d)",
                     FIRST_READ_CYCLE, req, we, addr));
    end

    // word 1 of a load, and reads after a read
    if (raised && we === 1'b0) begin
      if (word0_return != NEVER) begin
        if (addr != 1 || now != word0_return + REQUEST_GAP) begin
          fail($sformatf("read of word %0d raised in cycle t+%0d after word 0 returned in t, %s",
                         addr, now - word0_return, "expected word 1 in t+2"));
        end
        word0_return = NEVER;
      end else if (now - last_return < REQUEST_GAP) begin
        fail($sformatf("read of word %0d raised in cycle t+%0d after i_otp_rvalid in t, %s", addr,
                       now - last_return, "expected t+2 at the earliest"));
      end
    end else if (word0_return != NEVER && now >= word0_return + REQUEST_GAP) begin
      fail("no read of word 1 raised in cycle t+2 after word 0 returned in t");
      word0_return = NEVER;
    end

    // read-back of a program
    if (raised && readback_due) begin
      if (we !== 1'b0 || now != program_ready + READBACK_GAP) begin
        fail($sformatf("%s of word %0d raised in cycle r+%0d after the i_otp_ready in cycle r %s%0d",
                       we ? "program" : "read", addr, now - program_ready,
                       "that ended a program, expected its read-back in r+", READBACK_GAP));
      end
      readback_due = 1'b0;
    end

    // programs after a program
    if (raised && we === 1'b1) begin
      if (program_open) begin
        fail("program request raised before i_otp_ready rose after the previous program");
      end else if (now - program_ready < REQUEST_GAP) begin
        fail($sformatf("program request raised in cycle r+%0d after the i_otp_ready in cycle r %s",
                       now - program_ready, "that ended the previous program, expected r+2"));
      end
    end
  endfunction

  // ACCESS
  always @(posedge clk) begin
    logic [WIDTH-1:0] mask;
    cycle++;
    rvalid <= 1'b0;
    rdata  <= WIDTH'({$urandom, $urandom});

    if (!rst_n) begin
      if (trace && !reset_before) begin
        foreach (words[i]) $display("[%0t] OTP word %0d holds %h", $time, i, words[i]);
      end
      if (reset_before && req !== 1'b0) fail("o_otp_req is not low during reset");
      read_pending = 1'b0;
      countdown = 0;
      busy = 0;
      load_cycle = -1;
      early_first_read = 1'b0;
      first_read_due = 1'b1;
      word0_outstanding = 1'b0;
      word0_return = NEVER;
      request_up = 1'b0;
      last_read = -1;
      last_return = NEVER;
      program_open = 1'b0;
      program_ready = NEVER;
      readback_due = 1'b0;
      ready_after_program = 1'b0;
    end else begin
      if ($isunknown(req)) fail("o_otp_req is unknown");
      request_timing(cycle - 1);
      if (trace && req === 1'b1 && !(ready && !read_pending)) begin
        $display("[%0t] OTP waits: word %0d, ready %b, read outstanding %b", $time, addr, ready,
                 read_pending);
      end
      if (req === 1'b1 && read_pending) fail("request while a read is outstanding");

      // a read answered in this edge's cycle frees the port from the next one
      if (read_pending) begin
        countdown--;
        if (countdown <= 0) begin
          rvalid <= 1'b1;
          rdata <= pending_data;
          read_pending = 1'b0;
          if (trace) $display("[%0t] OTP answers", $time);
        end
      end

      if (req === 1'b1 && ready && !read_pending) begin
        if (trace) $display("[%0t] OTP %s word %0d data %h", $time, we ? "program" : "read", addr, wdata);
        request_up = 1'b0;
        if ($isunknown(we) || $isunknown(addr) || (we && $isunknown(wdata))) begin
          fail($sformatf("request taken with we %b addr %h wdata %h", we, addr, wdata));
        end else if (we) begin
          mask = '1;
          if (stuck_bit >= 0 && stuck_bit / WIDTH == int'(addr)) mask[stuck_bit%WIDTH] = 1'b0;
          words[addr] = words[addr] | (wdata & mask);
          programs.push_back('{cycle: cycle, addr: int'(addr), wdata: wdata});
          accesses.push_back('{write: 1'b1, addr: int'(addr), data: wdata, raised: request_raised,
                               taken: cycle - 1, returned: NEVER});
          program_count++;
          program_open = 1'b1;
          if (program_ready_high) ready_after_program = 1'b1;
          else busy = program_busy > 0 ? program_busy : $urandom_range(program_busy_max, 1);
        end else begin
          pending_data = words[addr];
          accesses.push_back('{write: 1'b0, addr: int'(addr), data: pending_data,
                               raised: request_raised, taken: cycle - 1, returned: NEVER});
          last_read = accesses.size() - 1;
          if (first_read_due) begin
            if (addr != 0) fail($sformatf("the first read of a load is word %0d", addr));
            word0_outstanding = 1'b1;
            first_read_due = 1'b0;
          end
          countdown = fixed_latency > 0 ? fixed_latency : $urandom_range(MAX_LATENCY, 1);
          read_count++;
          if (countdown == 1) begin
            rvalid <= 1'b1;
            rdata  <= pending_data;
          end else begin
            read_pending = 1'b1;
            countdown--;
          end
        end
      end
    end

    // ready for the next cycle
    if (ready_after_program) begin
      ready <= 1'b1;
      ready_after_program = 1'b0;
    end else if (busy > 0) begin
      ready <= 1'b0;
      busy--;
    end else begin
      ready <= !hold_ready_low && ($urandom_range(99) >= ready_low_percent);
    end
    reset_before = !rst_n;
  end

endmodule
