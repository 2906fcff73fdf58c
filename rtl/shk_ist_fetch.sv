// Program fetch of the sequencer: AXI4 read bursts into a prefetch FIFO.
module shk_ist_fetch
  import shk_pkg::*;
#(
  parameter  int unsigned DEPTH = 4,  // prefetch FIFO words
  parameter  int unsigned WINDOW = 32,  // words requested and not yet taken, at most 32
  parameter  int unsigned BURST = 8,  // beats, a power of two
  parameter  int unsigned MAX_OUTSTANDING = 4,  // bursts issued and not complete
  localparam int unsigned WORD_ADDR_W = AXI_ADDR_W - 2,
  localparam int unsigned PAGE_W = AXI_ADDR_W - 12,
  localparam int unsigned FILL_W = $clog2(WINDOW + 1),
  localparam int unsigned FIFO_COUNT_W = $clog2(DEPTH + 1),
  localparam int unsigned PAYLOAD_W = 24
) (
  input  logic clk,
  input  logic i_rst_n,

  // run control
  input  logic i_start,  // load the program address
  input  logic [WORD_ADDR_W-1:0] i_start_addr,
  input  logic i_run,  // fetch and keep words; while low, read data is dropped
  output logic o_idle,  // no read outstanding

  // AXI4 read channels
  output logic o_axi_arvalid,
  input  logic i_axi_arready,
  output logic [AXI_ID_W-1:0] o_axi_arid,
  output logic [AXI_ADDR_W-1:0] o_axi_araddr,
  output logic [7:0] o_axi_arlen,
  output logic [2:0] o_axi_arsize,
  output logic [1:0] o_axi_arburst,
  output logic [3:0] o_axi_arcache,
  output logic [2:0] o_axi_arprot,
  input  logic i_axi_rvalid,
  output logic o_axi_rready,
  input  logic [AXI_DATA_W-1:0] i_axi_rdata,
  input  logic [1:0] i_axi_rresp,
  input  logic i_axi_rlast,

  // command words
  output logic [AXI_DATA_W-1:0] o_head,
  output logic o_head_error,  // the word came with an error response
  output logic o_head_valid,
  output logic [WORD_ADDR_W-1:0] o_head_addr,
  input  logic i_pop,
  input  logic i_header,  // the popped word is a command header
  input  logic [PAYLOAD_W-1:0] i_payload_words  // payload of that header
);

  localparam int unsigned BURST_W = $clog2(BURST + 1);
  localparam int unsigned BEAT_W = $clog2(BURST);
  localparam int unsigned OUTSTANDING_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int unsigned ENTRY_W = AXI_DATA_W + 1;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_WORD = 3'd2;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0010;

  if (WINDOW < 2 * BURST || WINDOW > 32) begin : g_bad_window
    $error("shk_ist_fetch: WINDOW must hold two bursts and at most 32 words");
  end

  if (MAX_OUTSTANDING * BURST > WINDOW) begin : g_bad_outstanding
    $error("shk_ist_fetch: the outstanding bursts must fit in WINDOW");
  end

  // ADDRESSES
  // The window counts the words requested and not yet taken from the FIFO, so the fetch runs at
  // most WINDOW words ahead of the head.
  logic [WORD_ADDR_W-1:0] fetch_addr_r;
  logic [WORD_ADDR_W-1:0] head_addr_r;
  logic [PAGE_W-1:0] last_used_page_r;  // page of the last payload word of the command
  logic [FILL_W-1:0] window_r;
  logic [WORD_ADDR_W-1:0] last_used_addr;
  logic fifo_full;
  logic pop;

  // BURST DECISION
  // Bursts end on BURST-word boundaries, so none crosses 4 KB. A burst may enter a new page only
  // once the program is known to use it: the head is in that page, or the current command's
  // payload reaches it.
  logic arvalid_r;
  logic [BEAT_W-1:0] arlen_r;
  logic [OUTSTANDING_W-1:0] outstanding_r;
  logic [BURST_W-1:0] burst_words;
  logic page_used;
  logic issue;
  logic ar_done;
  logic r_last_done;

  assign burst_words = BURST_W'(BURST) - BURST_W'(fetch_addr_r[BEAT_W-1:0]);
  assign page_used = (fetch_addr_r[WORD_ADDR_W-1-:PAGE_W] == head_addr_r[WORD_ADDR_W-1-:PAGE_W])
      | (fetch_addr_r[WORD_ADDR_W-1-:PAGE_W] <= last_used_page_r);
  assign issue = i_run & ~arvalid_r & (32'(outstanding_r) < MAX_OUTSTANDING) & page_used
      & (32'(window_r) + 32'(burst_words) <= WINDOW);
  assign ar_done = o_axi_arvalid & i_axi_arready;
  assign last_used_addr = head_addr_r + WORD_ADDR_W'(i_payload_words);
  assign r_last_done = i_axi_rvalid & o_axi_rready & i_axi_rlast;

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      arvalid_r <= 1'b0;
      arlen_r <= '0;
      outstanding_r <= '0;
    end else begin
      if (issue) begin
        arvalid_r <= 1'b1;
        arlen_r <= BEAT_W'(burst_words - 1'b1);
      end else if (ar_done) begin
        arvalid_r <= 1'b0;
      end
      outstanding_r <= outstanding_r + OUTSTANDING_W'(ar_done) - OUTSTANDING_W'(r_last_done);
    end
  end

  // The fetch address is the address of a pending burst, and moves on at its handshake.
  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      fetch_addr_r <= '0;
      head_addr_r <= '0;
      last_used_page_r <= '0;
      window_r <= '0;
    end else if (i_start) begin
      fetch_addr_r <= i_start_addr;
      head_addr_r <= i_start_addr;
      last_used_page_r <= i_start_addr[WORD_ADDR_W-1-:PAGE_W];
      window_r <= '0;
    end else begin
      if (ar_done) begin
        fetch_addr_r <= fetch_addr_r + WORD_ADDR_W'(burst_words);
      end
      if (pop) begin
        head_addr_r <= head_addr_r + 1'b1;
      end
      if (pop && i_header) begin
        last_used_page_r <= last_used_addr[WORD_ADDR_W-1-:PAGE_W];
      end
      window_r <= window_r + (issue ? FILL_W'(burst_words) : '0) - FILL_W'(pop);
    end
  end

  assign o_axi_arvalid = arvalid_r & i_rst_n;
  assign o_axi_arid = '0;
  assign o_axi_araddr = {fetch_addr_r, 2'b00};
  assign o_axi_arlen = 8'(arlen_r);
  assign o_axi_arsize = AXI_SIZE_WORD;
  assign o_axi_arburst = AXI_BURST_INCR;
  assign o_axi_arcache = AXI_CACHE_MODIFIABLE;
  assign o_axi_arprot = '0;

  // Read data waits in the subordinate while the FIFO is full. Data that arrives after the
  // commands have ended is taken and dropped.
  assign o_axi_rready = i_rst_n & (~fifo_full | ~i_run);
  assign o_idle = ~arvalid_r & (outstanding_r == '0);

  logic unused_bits;
  assign unused_bits = ^{i_axi_rresp[0], last_used_addr[WORD_ADDR_W-PAGE_W-1:0]};

  // PREFETCH FIFO
  logic [ENTRY_W-1:0] head_entry;
  logic [FIFO_COUNT_W-1:0] fifo_count;

  assign pop = i_pop & o_head_valid;

  shk_ist_fifo #(
    .WIDTH(ENTRY_W),
    .DEPTH(DEPTH)
  ) u_fifo (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_clear(~i_run),
    .i_push(i_axi_rvalid & o_axi_rready & i_run),
    .i_data({i_axi_rresp[1], i_axi_rdata}),
    .o_full(fifo_full),
    .i_pop(pop),
    .o_head(head_entry),
    .o_head_valid(o_head_valid),
    .o_count(fifo_count)
  );

  assign o_head = head_entry[AXI_DATA_W-1:0];
  assign o_head_error = head_entry[AXI_DATA_W];
  assign o_head_addr = head_addr_r;

  // ASSERTIONS
  a_arvalid_held : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid);

  a_ar_stable : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && o_axi_arvalid && !i_axi_arready |=> $stable({o_axi_araddr, o_axi_arlen}));

  a_ar_no_4k_cross : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_axi_arvalid |-> 32'(o_axi_araddr[11:0]) + 4 * (32'(o_axi_arlen) + 1) <= 4096);

  a_ar_burst_length : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_axi_arvalid |-> 32'(o_axi_arlen) < BURST);

  a_ar_within_burst : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_axi_arvalid |-> 32'(o_axi_araddr[BEAT_W+1:2]) + 32'(o_axi_arlen) < BURST);

  a_reads_outstanding : assert property (@(posedge clk) disable iff (!i_rst_n)
    32'(outstanding_r) + 32'(arvalid_r) <= MAX_OUTSTANDING);

  a_r_expected : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_axi_rvalid |-> outstanding_r != '0);

  a_window : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_run |-> 32'(window_r) <= WINDOW && 32'(fifo_count) <= 32'(window_r));

  a_no_overflow : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_run && i_axi_rvalid && o_axi_rready |-> !fifo_full);

endmodule
