// AXI4 subordinate over a sparse byte memory, with random timing, injected errors and protocol checks.
module shk_axi_mem_model (
    input logic clk,
    input logic rst_n,

    // read address and data
    input  logic        arvalid,
    output logic        arready,
    input  logic [ 3:0] arid,
    input  logic [31:0] araddr,
    input  logic [ 7:0] arlen,
    input  logic [ 2:0] arsize,
    input  logic [ 1:0] arburst,
    input  logic [ 3:0] arcache,
    input  logic [ 2:0] arprot,
    output logic        rvalid,
    input  logic        rready,
    output logic [ 3:0] rid,
    output logic [31:0] rdata,
    output logic [ 1:0] rresp,
    output logic        rlast,

    // write address, data and response
    input  logic        awvalid,
    output logic        awready,
    input  logic [ 3:0] awid,
    input  logic [31:0] awaddr,
    input  logic [ 7:0] awlen,
    input  logic [ 2:0] awsize,
    input  logic [ 1:0] awburst,
    input  logic [ 3:0] awcache,
    input  logic [ 2:0] awprot,
    input  logic        wvalid,
    output logic        wready,
    input  logic [31:0] wdata,
    input  logic [ 3:0] wstrb,
    input  logic        wlast,
    output logic        bvalid,
    input  logic        bready,
    output logic [ 3:0] bid,
    output logic [ 1:0] bresp
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_EXPECTED = 4'b0010;
  localparam int MAX_BEATS = 16;
  localparam int MAX_READ_BEATS = 8;
  localparam int READ_BOUNDARY = 32;  // bytes that no read burst crosses
  localparam int MAX_READS = 4;
  localparam int ERROR_PRINTS = 20;

  typedef struct {
    longint cycle;  // cycle of the address handshake
    longint due;  // earliest cycle of the first read beat or of the response
    logic [31:0] addr;
    int len;  // beats - 1
    int beat;  // beats returned so far
    logic [1:0] resp;
  } burst_t;

  typedef struct {
    logic [31:0] data;
    logic [3:0] strb;
    logic last;
  } wbeat_t;

  // MEMORY
  logic [7:0] bytes[bit [31:0]];
  logic [1:0] read_error[bit [31:0]];  // response per word address
  logic [1:0] write_error[bit [31:0]];

  // TIMING
  int read_latency_min = 1;  // cycles from the address handshake to the first beat
  int read_latency_max = 16;
  int write_latency_max = 4;  // cycles from the last data beat to the response
  int ar_ready_percent = 100;
  int r_valid_percent = 100;
  int aw_ready_percent = 100;
  int w_ready_percent = 100;
  int b_valid_percent = 100;
  bit ready_in_reset = 1'b0;  // offer the address ready signals during reset
  bit checking = 1'b0;  // protocol checks, on in the tests that use the sequencer
  longint b_hold_until = -1;  // no write response before this cycle

  // ADDRESS WINDOWS (checked only while the limit is above the base)
  logic [31:0] read_base = '0;
  logic [31:0] read_limit = '0;
  logic [31:0] write_base = '0;
  logic [31:0] write_limit = '0;
  logic [31:0] buffer_base = '0;  // a second write window, for the fail-entry buffer
  logic [31:0] buffer_limit = '0;

  // STATE AND LOGS
  longint cycle = 0;
  burst_t reads[$];
  burst_t writes[$];  // address taken, data not complete
  burst_t responses[$];  // data complete, response not yet taken
  wbeat_t wbeats[$];  // data beats not yet matched with an address
  burst_t read_log[$];
  burst_t write_log[$];
  int read_beats = 0;
  int write_beats = 0;
  int read_errors_sent = 0;
  int write_errors_sent = 0;
  int protocol_errors = 0;
  int most_reads_open = 0;  // read bursts outstanding at once, the new one included
  int buffer_bursts = 0;
  longint last_read_cycle = -1;
  longint last_write_cycle = -1;

  logic ar_wait = 1'b0;  // arvalid was high without arready at the last edge
  logic aw_wait = 1'b0;
  logic w_wait = 1'b0;
  logic [31:0] ar_held_addr;
  logic [7:0] ar_held_len;
  logic [31:0] aw_held_addr;
  logic [7:0] aw_held_len;
  logic [31:0] w_held_data;
  logic w_held_last;
  logic reset_before = 1'b1;

  initial begin
    arready = 1'b0;
    rvalid = 1'b0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 1'b0;
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bid = '0;
    bresp = '0;
  end

  // MEMORY ACCESS
  // Words never written read as an opcode that no command has, so that a
  // word fetched ahead and then used shows up as an unknown command.
  function automatic logic [31:0] read_word(logic [31:0] addr);
    logic [31:0] word;
    addr[1:0] = 2'b00;
    for (int b = 0; b < 4; b++) begin
      if (bytes.exists(addr + 32'(b))) word[8*b+:8] = bytes[addr+32'(b)];
      else word[8*b+:8] = b == 3 ? 8'hB0 : addr[8*b+:8];
    end
    return word;
  endfunction

  function automatic bit word_written(logic [31:0] addr);
    return bytes.exists({addr[31:2], 2'b00});
  endfunction

  function automatic void write_word(logic [31:0] addr, logic [31:0] data);
    addr[1:0] = 2'b00;
    for (int b = 0; b < 4; b++) bytes[addr+32'(b)] = data[8*b+:8];
  endfunction

  function automatic void forget_words(logic [31:0] addr, int words);
    addr[1:0] = 2'b00;
    for (int b = 0; b < 4 * words; b++)
    if (bytes.exists(addr + 32'(b))) bytes.delete(addr + 32'(b));
  endfunction

  function automatic void clear();
    bytes.delete();
    read_error.delete();
    write_error.delete();
    read_log.delete();
    write_log.delete();
    read_beats = 0;
    write_beats = 0;
    read_errors_sent = 0;
    write_errors_sent = 0;
    most_reads_open = 0;
    read_base = '0;
    read_limit = '0;
    write_base = '0;
    write_limit = '0;
    buffer_base = '0;
    buffer_limit = '0;
    buffer_bursts = 0;
    b_hold_until = -1;
  endfunction

  function automatic void inject_read_error(logic [31:0] addr, logic [1:0] resp);
    read_error[{addr[31:2], 2'b00}] = resp;
  endfunction

  function automatic void inject_write_error(logic [31:0] addr, logic [1:0] resp);
    write_error[{addr[31:2], 2'b00}] = resp;
  endfunction

  // TIMING MODES
  // Random latency and backpressure on every channel
  function automatic void set_random(int latency_max, int ready_percent);
    read_latency_min  = 1;
    read_latency_max  = latency_max;
    write_latency_max = 6;
    ar_ready_percent  = ready_percent;
    r_valid_percent   = ready_percent;
    aw_ready_percent  = ready_percent;
    w_ready_percent   = ready_percent;
    b_valid_percent   = ready_percent;
  endfunction

  // Every read beat exactly the given cycles after its address, no backpressure
  function automatic void set_fixed(int latency);
    read_latency_min  = latency;
    read_latency_max  = latency;
    write_latency_max = 1;
    ar_ready_percent  = 100;
    r_valid_percent   = 100;
    aw_ready_percent  = 100;
    w_ready_percent   = 100;
    b_valid_percent   = 100;
  endfunction

  function automatic void set_read_window(logic [31:0] base, logic [31:0] limit);
    read_base  = base;
    read_limit = limit;
  endfunction

  function automatic void set_write_window(logic [31:0] base, logic [31:0] limit);
    write_base  = base;
    write_limit = limit;
  endfunction

  function automatic void set_buffer_window(logic [31:0] base, logic [31:0] limit);
    buffer_base  = base;
    buffer_limit = limit;
  endfunction

  function automatic bit in_buffer(logic [31:0] addr, int len);
    longint first;
    longint last;
    first = longint'(addr);
    last  = first + 4 * (longint'(len) + 1);
    return buffer_limit > buffer_base && first >= longint'(buffer_base) &&
        last <= longint'(buffer_limit);
  endfunction

  function automatic int outstanding();
    return reads.size() + writes.size() + responses.size();
  endfunction

  // CHECKS
  function automatic void protocol_error(string text);
    if (!checking) return;
    protocol_errors++;
    if (protocol_errors <= ERROR_PRINTS) $error("[%0t] AXI cycle %0d: %s", $time, cycle, text);
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic void check_address(string channel, logic [3:0] id, logic [31:0] addr,
                                        logic [7:0] len, logic [2:0] size, logic [1:0] burst,
                                        logic [3:0] cache, logic [2:0] prot);
    longint first;
    longint last;
    if (id !== '0) protocol_error($sformatf("%s ID %h, expected 0", channel, id));
    if (size !== 3'd2) protocol_error($sformatf("%s size %0d, expected 2", channel, size));
    if (burst !== BURST_INCR)
      protocol_error($sformatf("%s burst %b, expected INCR", channel, burst));
    if (cache !== CACHE_EXPECTED) protocol_error($sformatf("%s cache %b", channel, cache));
    if (prot !== 3'b000) protocol_error($sformatf("%s prot %b", channel, prot));
    if ($isunknown(addr) || $isunknown(len)) begin
      protocol_error($sformatf("%s address %h length %h unknown", channel, addr, len));
      return;
    end
    if (addr[1:0] != 2'b00)
      protocol_error($sformatf("%s address %h not word aligned", channel, addr));
    if (int'(len) >= MAX_BEATS) protocol_error($sformatf("%s of %0d beats", channel, len + 1));
    first = longint'(addr);
    last  = first + 4 * (longint'(len) + 1) - 1;
    if ((first >> 12) != (last >> 12)) begin
      protocol_error($sformatf("%s at %h of %0d beats crosses 4 KB", channel, addr, len + 1));
    end
  endfunction

  function automatic void check_window(string kind, logic [31:0] addr, int len, logic [31:0] base,
                                       logic [31:0] limit);
    longint first;
    longint last;
    if (limit <= base) return;
    first = longint'(addr);
    last  = first + 4 * (longint'(len) + 1);
    if (first < longint'(base) || last > longint'(limit)) begin
      protocol_error($sformatf(
                     "%s burst %h to %h outside %h to %h", kind, addr, 32'(last), base, limit));
    end
  endfunction

  // Manager outputs in reset, and valid held until ready with a stable payload
  always @(posedge clk) begin : handshake_rules
    if (!rst_n && reset_before) begin
      if (arvalid !== 1'b0 || awvalid !== 1'b0 || wvalid !== 1'b0 || rready !== 1'b0 ||
          bready !== 1'b0) begin
        protocol_error($sformatf(
                       "outputs in reset: arvalid %b awvalid %b wvalid %b rready %b bready %b",
                       arvalid,
                       awvalid,
                       wvalid,
                       rready,
                       bready
                       ));
      end
    end else if (rst_n) begin
      if (ar_wait && (arvalid !== 1'b1 || araddr !== ar_held_addr || arlen !== ar_held_len)) begin
        protocol_error("arvalid or the read address changed before arready");
      end
      if (aw_wait && (awvalid !== 1'b1 || awaddr !== aw_held_addr || awlen !== aw_held_len)) begin
        protocol_error("awvalid or the write address changed before awready");
      end
      if (w_wait && (wvalid !== 1'b1 || wdata !== w_held_data || wlast !== w_held_last)) begin
        protocol_error("wvalid or the write data changed before wready");
      end
    end
    ar_wait <= rst_n && arvalid === 1'b1 && !arready;
    aw_wait <= rst_n && awvalid === 1'b1 && !awready;
    w_wait <= rst_n && wvalid === 1'b1 && !wready;
    ar_held_addr <= araddr;
    ar_held_len <= arlen;
    aw_held_addr <= awaddr;
    aw_held_len <= awlen;
    w_held_data <= wdata;
    w_held_last <= wlast;
    reset_before <= !rst_n;
  end

  // READ CHANNELS
  // A read burst counts as outstanding from the first cycle of its address to
  // the cycle of its last beat, both included.
  function automatic void check_read_start(int open_reads);
    longint first;
    longint last;
    if (open_reads + 1 > most_reads_open) most_reads_open = open_reads + 1;
    if (open_reads >= MAX_READS) begin
      protocol_error($sformatf("a read burst at %h with %0d outstanding", araddr, open_reads));
    end
    if ($isunknown(araddr) || $isunknown(arlen)) return;
    if (int'(arlen) >= MAX_READ_BEATS) begin
      protocol_error($sformatf("read of %0d beats at %h", arlen + 1, araddr));
    end
    first = longint'(araddr);
    last  = first + 4 * (longint'(arlen) + 1) - 1;
    if (first / READ_BOUNDARY != last / READ_BOUNDARY) begin
      protocol_error(
          $sformatf("read at %h of %0d beats crosses %0d bytes", araddr, arlen + 1, READ_BOUNDARY));
    end
  endfunction

  function automatic void take_read_address();
    burst_t burst;
    check_address("read", arid, araddr, arlen, arsize, arburst, arcache, arprot);
    burst.cycle = cycle;
    burst.due   = cycle + longint'($urandom_range(read_latency_max, read_latency_min));
    burst.addr  = araddr;
    burst.len   = int'(arlen);
    burst.beat  = 0;
    burst.resp  = RESP_OKAY;
    check_window("read", burst.addr, burst.len, read_base, read_limit);
    reads.push_back(burst);
    read_log.push_back(burst);
    last_read_cycle = cycle;
  endfunction

  task automatic offer_read_beat();
    logic [31:0] addr;
    addr = reads[0].addr + 32'(4 * reads[0].beat);
    rvalid <= 1'b1;
    rid <= '0;
    rdata <= read_word(addr);
    rresp <= read_error.exists(addr) ? read_error[addr] : RESP_OKAY;
    rlast <= reads[0].beat == reads[0].len;
  endtask

  // WRITE CHANNELS
  function automatic void take_write_address();
    burst_t burst;
    check_address("write", awid, awaddr, awlen, awsize, awburst, awcache, awprot);
    burst.cycle = cycle;
    burst.due   = 0;
    burst.addr  = awaddr;
    burst.len   = int'(awlen);
    burst.beat  = 0;
    burst.resp  = RESP_OKAY;
    if (in_buffer(burst.addr, burst.len)) begin
      buffer_bursts++;
    end else if (buffer_limit > buffer_base && write_limit <= write_base) begin
      protocol_error($sformatf("write burst at %h outside the buffer %h to %h", burst.addr,
                               buffer_base, buffer_limit));
    end else begin
      check_window("write", burst.addr, burst.len, write_base, write_limit);
    end
    writes.push_back(burst);
    last_write_cycle = cycle;
  endfunction

  function automatic void take_write_data();
    wbeat_t beat;
    beat.data = wdata;
    beat.strb = wstrb;
    beat.last = wlast;
    if (wstrb !== 4'hF) protocol_error($sformatf("write strobes %b", wstrb));
    wbeats.push_back(beat);
    last_write_cycle = cycle;
  endfunction

  // Data beats go to the oldest address without all its data, in order.
  function automatic void match_write_data();
    logic [31:0] addr;
    while (writes.size() > 0 && wbeats.size() > 0) begin
      addr = writes[0].addr + 32'(4 * writes[0].beat);
      if (wbeats[0].last !== (writes[0].beat == writes[0].len)) begin
        protocol_error($sformatf(
                       "wlast %b on beat %0d of a %0d-beat burst at %h",
                       wbeats[0].last,
                       writes[0].beat,
                       writes[0].len + 1,
                       writes[0].addr
                       ));
      end
      if (write_error.exists(addr)) writes[0].resp = write_error[addr];
      else write_word(addr, wbeats[0].data);
      wbeats.pop_front();
      write_beats++;
      writes[0].beat++;
      if (writes[0].beat > writes[0].len) begin
        writes[0].due = cycle + longint'($urandom_range(write_latency_max, 1));
        responses.push_back(writes[0]);
        write_log.push_back(writes[0]);
        void'(writes.pop_front());
      end
    end
  endfunction

  // CLOCKED BEHAVIOUR
  // Handshakes are taken from the values before the edge, and the next
  // cycle's outputs are driven with nonblocking writes.
  always @(posedge clk) begin : subordinate
    if (!rst_n) begin
      reads.delete();
      writes.delete();
      responses.delete();
      wbeats.delete();
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
      bvalid  <= 1'b0;
      arready <= ready_in_reset;
      awready <= ready_in_reset;
      wready  <= ready_in_reset;
    end else begin
      if (arvalid === 1'b1 && !ar_wait) check_read_start(reads.size());
      // read data
      if (rvalid && rready === 1'b1) begin
        read_beats++;
        if (rresp != RESP_OKAY) read_errors_sent++;
        reads[0].beat++;
        if (reads[0].beat > reads[0].len) void'(reads.pop_front());
        last_read_cycle = cycle;
      end
      if (arvalid === 1'b1 && arready) take_read_address();
      if (!(rvalid && rready !== 1'b1)) begin
        rvalid <= 1'b0;
        rlast  <= 1'b0;
        if (reads.size() > 0 && cycle + 1 >= reads[0].due && chance(r_valid_percent)) begin
          offer_read_beat();
        end
      end
      arready <= chance(ar_ready_percent);

      // write address, data and response
      if (bvalid && bready === 1'b1) begin
        if (bresp != RESP_OKAY) write_errors_sent++;
        void'(responses.pop_front());
        last_write_cycle = cycle;
      end
      if (awvalid === 1'b1 && awready) take_write_address();
      if (wvalid === 1'b1 && wready) take_write_data();
      match_write_data();
      if (!(bvalid && bready !== 1'b1)) begin
        bvalid <= 1'b0;
        if (responses.size() > 0 && cycle + 1 >= responses[0].due && cycle + 1 >= b_hold_until &&
            chance(
                b_valid_percent
            )) begin
          bvalid <= 1'b1;
          bid <= '0;
          bresp <= responses[0].resp;
        end
      end
      awready <= chance(aw_ready_percent);
      wready  <= chance(w_ready_percent);
    end
    cycle <= cycle + 1;
  end

endmodule
