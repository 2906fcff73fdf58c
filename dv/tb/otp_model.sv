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

  typedef struct {
    longint cycle;
    int addr;
    logic [WIDTH-1:0] wdata;
  } program_t;

  typedef struct {
    bit write;
    int addr;
    logic [WIDTH-1:0] data;  // written, or returned by a read
  } access_t;

  // The content outlives a reset of the block, so repairs add up within one test.
  logic [WIDTH-1:0] words[WORDS];

  // SETTINGS
  int fixed_latency = 0;  // 0 draws each read's latency from 1 to MAX_LATENCY
  int ready_low_percent = 25;  // cycles with ready low outside a program
  int program_busy_max = 4;  // ready stays low 1 to this many cycles after a program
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

  initial begin
    trace = $test$plusargs("OTP_TRACE");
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

  function automatic void clear_log();
    programs.delete();
    accesses.delete();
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

  function automatic void fail(string text);
    error_count++;
    $error("[%0t] OTP: %s", $time, text);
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
    end else begin
      if ($isunknown(req)) fail("o_otp_req is unknown");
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
        if ($isunknown(we) || $isunknown(addr) || (we && $isunknown(wdata))) begin
          fail($sformatf("request taken with we %b addr %h wdata %h", we, addr, wdata));
        end else if (we) begin
          mask = '1;
          if (stuck_bit >= 0 && stuck_bit / WIDTH == int'(addr)) mask[stuck_bit%WIDTH] = 1'b0;
          words[addr] = words[addr] | (wdata & mask);
          programs.push_back('{cycle: cycle, addr: int'(addr), wdata: wdata});
          accesses.push_back('{write: 1'b1, addr: int'(addr), data: wdata});
          program_count++;
          busy = $urandom_range(program_busy_max, 1);
        end else begin
          pending_data = words[addr];
          accesses.push_back('{write: 1'b0, addr: int'(addr), data: pending_data});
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
    if (busy > 0) begin
      ready <= 1'b0;
      busy--;
    end else begin
      ready <= !hold_ready_low && ($urandom_range(99) >= ready_low_percent);
    end
    reset_before = !rst_n;
  end

endmodule
