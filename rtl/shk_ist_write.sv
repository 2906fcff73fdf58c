// Result writer of the sequencer: buffered words go out as AXI4 write bursts.
module shk_ist_write
  import shk_pkg::*;
#(
  parameter  int unsigned DEPTH = 4,  // buffered words, also the longest burst, a power of two
  localparam int unsigned WORD_ADDR_W = AXI_ADDR_W - 2
) (
  input  logic clk,
  input  logic i_rst_n,

  // words to write
  input  logic i_set_addr,  // the next word goes to i_addr
  input  logic [WORD_ADDR_W-1:0] i_addr,
  input  logic i_push,
  input  logic [AXI_DATA_W-1:0] i_data,
  output logic o_full,
  input  logic i_flush,  // write buffered words without waiting for a whole burst
  output logic o_idle,  // nothing buffered and every response in
  output logic o_error,  // an error response, one cycle

  // AXI4 write channels
  output logic o_axi_awvalid,
  input  logic i_axi_awready,
  output logic [AXI_ID_W-1:0] o_axi_awid,
  output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
  output logic [7:0] o_axi_awlen,
  output logic [2:0] o_axi_awsize,
  output logic [1:0] o_axi_awburst,
  output logic [3:0] o_axi_awcache,
  output logic [2:0] o_axi_awprot,
  output logic o_axi_wvalid,
  input  logic i_axi_wready,
  output logic [AXI_DATA_W-1:0] o_axi_wdata,
  output logic [AXI_DATA_W/8-1:0] o_axi_wstrb,
  output logic o_axi_wlast,
  input  logic i_axi_bvalid,
  output logic o_axi_bready,
  input  logic [1:0] i_axi_bresp
);

  localparam int unsigned BEAT_W = $clog2(DEPTH);
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);
  localparam int unsigned MAX_RESPONSES = 3;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_WORD = 3'd2;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0010;

  // BUFFER
  logic [FILL_W-1:0] count;
  logic head_valid;
  logic w_done;

  assign w_done = o_axi_wvalid & i_axi_wready;

  shk_ist_fifo #(
    .WIDTH(AXI_DATA_W),
    .DEPTH(DEPTH)
  ) u_fifo (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_clear(1'b0),
    .i_push(i_push),
    .i_data(i_data),
    .o_full(o_full),
    .i_pop(w_done),
    .o_head(o_axi_wdata),
    .o_head_valid(head_valid),
    .o_count(count)
  );

  // BURST DECISION
  // A burst ends on a DEPTH-word boundary, so none crosses 4 KB. It waits for the words up to
  // that boundary unless the buffer is flushed. WVALID does not wait for the address handshake.
  // The address register holds the pending burst's address and moves on at its handshake.
  logic [WORD_ADDR_W-1:0] addr_r;
  logic awvalid_r;
  logic [BEAT_W-1:0] awlen_r;
  logic w_active_r;
  logic [FILL_W-1:0] w_left_r;
  logic [1:0] responses_r;  // bursts issued and not yet answered
  logic [FILL_W-1:0] to_boundary;
  logic [FILL_W-1:0] burst_words;
  logic issue;
  logic aw_done;
  logic b_done;

  assign to_boundary = FILL_W'(DEPTH) - FILL_W'(addr_r[BEAT_W-1:0]);
  assign burst_words = (count < to_boundary) ? count : to_boundary;
  assign issue = ~awvalid_r & ~w_active_r & (32'(responses_r) < MAX_RESPONSES)
      & (count != '0) & ((count >= to_boundary) | i_flush);
  assign aw_done = o_axi_awvalid & i_axi_awready;
  assign b_done = i_axi_bvalid & o_axi_bready;

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      awvalid_r <= 1'b0;
      awlen_r <= '0;
      w_active_r <= 1'b0;
      w_left_r <= '0;
      responses_r <= '0;
    end else begin
      if (issue) begin
        awvalid_r <= 1'b1;
        awlen_r <= BEAT_W'(burst_words - 1'b1);
      end else if (aw_done) begin
        awvalid_r <= 1'b0;
      end

      if (issue) begin
        w_active_r <= 1'b1;
        w_left_r <= burst_words;
      end else if (w_done) begin
        w_active_r <= (w_left_r != FILL_W'(1));
        w_left_r <= w_left_r - 1'b1;
      end

      responses_r <= responses_r + 2'(issue) - 2'(b_done);
    end
  end

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      addr_r <= '0;
    end else if (i_set_addr) begin
      addr_r <= i_addr;
    end else if (aw_done) begin
      addr_r <= addr_r + WORD_ADDR_W'(awlen_r) + 1'b1;
    end
  end

  assign o_axi_awvalid = awvalid_r & i_rst_n;
  assign o_axi_awid = '0;
  assign o_axi_awaddr = {addr_r, 2'b00};
  assign o_axi_awlen = 8'(awlen_r);
  assign o_axi_awsize = AXI_SIZE_WORD;
  assign o_axi_awburst = AXI_BURST_INCR;
  assign o_axi_awcache = AXI_CACHE_MODIFIABLE;
  assign o_axi_awprot = '0;
  assign o_axi_wvalid = w_active_r & head_valid & i_rst_n;
  assign o_axi_wstrb = '1;
  assign o_axi_wlast = (w_left_r == FILL_W'(1));
  assign o_axi_bready = i_rst_n;

  assign o_idle = (count == '0) & ~awvalid_r & ~w_active_r & (responses_r == '0);
  assign o_error = b_done & i_axi_bresp[1];

  logic unused_bits;
  assign unused_bits = i_axi_bresp[0];

  // ASSERTIONS
  logic [FILL_W-1:0] beats_r;  // W beats of the current burst, checked against its length

  always_ff @(posedge clk) begin
    if (!i_rst_n || issue) begin
      beats_r <= '0;
    end else if (w_done) begin
      beats_r <= beats_r + 1'b1;
    end
  end

  a_awvalid_held : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid);

  a_aw_stable : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && o_axi_awvalid && !i_axi_awready |=> $stable({o_axi_awaddr, o_axi_awlen}));

  a_aw_no_4k_cross : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_axi_awvalid |-> 32'(o_axi_awaddr[11:0]) + 4 * (32'(o_axi_awlen) + 1) <= 4096);

  a_wvalid_held : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid);

  a_w_stable : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && o_axi_wvalid && !i_axi_wready |=> $stable({o_axi_wdata, o_axi_wlast}));

  a_w_words_buffered : assert property (@(posedge clk) disable iff (!i_rst_n)
    w_active_r |-> count >= w_left_r);

  a_wlast_on_last_beat : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_axi_wvalid |-> o_axi_wlast == (32'(beats_r) == 32'(awlen_r)));

  a_b_expected : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_axi_bvalid |-> responses_r != '0);

  a_responses_bounded : assert property (@(posedge clk) disable iff (!i_rst_n)
    32'(responses_r) <= MAX_RESPONSES);

endmodule
