// Diagnosis writer of the sequencer: fail entries go to a memory buffer over the shared write channel.
module shk_ist_diag
  import shk_pkg::*;
#(
  parameter  int unsigned ENTRY_BEATS = 4,
  parameter  int unsigned ENTRY_COUNT_W = 16,
  localparam int unsigned BASE_W = AXI_ADDR_W - $clog2(ENTRY_BEATS * AXI_DATA_W / 8)
) (
  input  logic clk,
  input  logic i_rst_n,

  // fail entries
  input  logic [ENTRY_BEATS-1:0][AXI_DATA_W-1:0] i_entry,
  input  logic i_valid,
  output logic o_ready,
  output logic o_pending,  // an entry being written or waiting for its response

  // buffer and counts
  input  logic i_enable,
  input  logic i_lock,
  input  logic [BASE_W-1:0] i_base,
  input  logic [ENTRY_COUNT_W-1:0] i_size,
  input  logic [ENTRY_COUNT_W-1:0] i_written,
  output logic o_written,  // one cycle
  output logic o_dropped,  // one cycle
  output logic o_overflow,  // one cycle
  output logic o_error,  // one cycle

  // result writer
  input  logic i_result_awvalid,
  output logic o_result_awready,
  input  logic [AXI_ADDR_W-1:0] i_result_awaddr,
  input  logic [7:0] i_result_awlen,
  input  logic i_result_wvalid,
  output logic o_result_wready,
  input  logic [AXI_DATA_W-1:0] i_result_wdata,
  input  logic i_result_wlast,
  output logic o_result_bvalid,

  // AXI4 write channels
  output logic o_axi_awvalid,
  input  logic i_axi_awready,
  output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
  output logic [7:0] o_axi_awlen,
  output logic o_axi_wvalid,
  input  logic i_axi_wready,
  output logic [AXI_DATA_W-1:0] o_axi_wdata,
  output logic o_axi_wlast,
  input  logic i_axi_bvalid,
  input  logic i_axi_bready,
  input  logic [1:0] i_axi_bresp
);

  localparam int unsigned BEAT_W = $clog2(ENTRY_BEATS);
  localparam int unsigned ENTRY_OFFSET_W = AXI_ADDR_W - BASE_W;
  localparam int unsigned QUEUE_DEPTH = 4;  // three result bursts and one entry burst
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // CHANNEL ARBITER
  // One writer holds the channel from its address to its last data beat, so the two writers'
  // bursts never interleave. When both wait, the one that did not go last goes first.
  logic grant_r;
  logic owner_diag_r;  // the burst holding the channel is an entry
  logic aw_left_r;
  logic w_left_r;
  logic last_diag_r;
  logic diag_request;
  logic pick_diag;
  logic owner_diag;
  logic holding;
  logic aw_pending;
  logic w_pending;
  logic aw_done;
  logic w_last_done;
  logic burst_end;

  logic diag_awvalid_r;
  logic diag_wvalid_r;

  assign diag_request = diag_awvalid_r;
  assign pick_diag = diag_request & (~i_result_awvalid | ~last_diag_r);
  assign owner_diag = grant_r ? owner_diag_r : pick_diag;
  assign holding = grant_r | i_result_awvalid | diag_request;
  assign aw_pending = grant_r ? aw_left_r : 1'b1;
  assign w_pending = grant_r ? w_left_r : 1'b1;

  assign o_axi_awvalid = i_rst_n & holding & aw_pending
      & (owner_diag ? diag_awvalid_r : i_result_awvalid);
  assign o_axi_wvalid = i_rst_n & holding & w_pending
      & (owner_diag ? diag_wvalid_r : i_result_wvalid);
  assign aw_done = o_axi_awvalid & i_axi_awready;
  assign w_last_done = o_axi_wvalid & i_axi_wready & o_axi_wlast;
  assign burst_end = holding & (aw_done | ~aw_pending) & (w_last_done | ~w_pending);

  assign o_result_awready = ~owner_diag & holding & aw_pending & i_axi_awready;
  assign o_result_wready = ~owner_diag & holding & w_pending & i_axi_wready;

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      grant_r <= 1'b0;
      owner_diag_r <= 1'b0;
      aw_left_r <= 1'b0;
      w_left_r <= 1'b0;
      last_diag_r <= 1'b0;
    end else begin
      grant_r <= holding & ~burst_end;
      owner_diag_r <= owner_diag;
      aw_left_r <= aw_pending & ~aw_done;
      w_left_r <= w_pending & ~w_last_done;
      if (!grant_r && holding) begin
        last_diag_r <= pick_diag;
      end
    end
  end

  // RESPONSE ORDER
  // Every burst uses ID 0, so responses come back in address order. The queue holds the owner
  // of each address sent, oldest in bit 0.
  logic [QUEUE_DEPTH-1:0] queue_r;
  logic [QUEUE_COUNT_W-1:0] queue_count_r;
  logic [QUEUE_COUNT_W-1:0] queue_tail;
  logic [QUEUE_DEPTH-1:0] queue_shifted;
  logic b_done;
  logic diag_b;

  assign b_done = i_axi_bvalid & i_axi_bready;
  assign diag_b = b_done & queue_r[0];
  assign o_result_bvalid = i_axi_bvalid & ~queue_r[0];
  assign queue_shifted = b_done ? {1'b0, queue_r[QUEUE_DEPTH-1:1]} : queue_r;
  assign queue_tail = queue_count_r - QUEUE_COUNT_W'(b_done);

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      queue_r <= '0;
      queue_count_r <= '0;
    end else begin
      queue_r <= queue_shifted;
      if (aw_done) begin
        queue_r[queue_tail[QUEUE_COUNT_W-2:0]] <= owner_diag;
      end
      queue_count_r <= queue_tail + QUEUE_COUNT_W'(aw_done);
    end
  end

  // ENTRY BURSTS
  // The decision to write or drop an entry is made only while no entry write is in flight, so
  // it sees the written count and the enable that the last response left. A written entry stays
  // on the input until its last beat is sent, so the writer keeps no copy, and is taken in the
  // cycle after. A dropped entry is taken at once.
  logic active_r;  // the entry on the input is being written
  logic answer_wait_r;  // an entry burst has its address sent and no response yet
  logic [BEAT_W-1:0] beat_r;
  logic in_flight;
  logic full;
  logic drop;
  logic start;
  logic take;
  logic diag_aw_done;
  logic diag_w_done;

  assign in_flight = active_r | answer_wait_r;
  assign full = (i_written >= i_size);
  assign drop = ~i_enable | i_lock | full;
  assign start = i_valid & ~in_flight & ~drop;
  assign o_ready = active_r ? (~diag_awvalid_r & ~diag_wvalid_r) : (~answer_wait_r & drop);
  assign take = i_valid & o_ready;
  assign diag_aw_done = aw_done & owner_diag;
  assign diag_w_done = o_axi_wvalid & i_axi_wready & owner_diag;

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      answer_wait_r <= 1'b0;
      diag_awvalid_r <= 1'b0;
      diag_wvalid_r <= 1'b0;
      beat_r <= '0;
    end else begin
      if (start) begin
        active_r <= 1'b1;
      end else if (take) begin
        active_r <= 1'b0;
      end

      if (diag_aw_done) begin
        answer_wait_r <= 1'b1;
      end else if (diag_b) begin
        answer_wait_r <= 1'b0;
      end

      if (start) begin
        diag_awvalid_r <= 1'b1;
      end else if (diag_aw_done) begin
        diag_awvalid_r <= 1'b0;
      end

      if (start) begin
        diag_wvalid_r <= 1'b1;
        beat_r <= '0;
      end else if (diag_w_done) begin
        diag_wvalid_r <= (32'(beat_r) != ENTRY_BEATS - 1);
        beat_r <= beat_r + 1'b1;
      end
    end
  end

  // PORT
  logic [AXI_ADDR_W-1:0] entry_addr;
  logic [AXI_DATA_W-1:0] beat_data;

  assign entry_addr = {i_base + BASE_W'(i_written), ENTRY_OFFSET_W'(0)};

  assign o_axi_awaddr = owner_diag ? entry_addr : i_result_awaddr;
  assign o_axi_awlen = owner_diag ? 8'(ENTRY_BEATS - 1) : i_result_awlen;
  assign beat_data = owner_diag ? i_entry[beat_r] : i_result_wdata;

  // The write FIFO's storage has no reset, so the data is gated by the valid.
  assign o_axi_wdata = o_axi_wvalid ? beat_data : '0;
  assign o_axi_wlast = owner_diag ? (32'(beat_r) == ENTRY_BEATS - 1) : i_result_wlast;

  // COUNTS
  logic drop_taken;

  assign drop_taken = take & ~active_r;
  assign o_pending = in_flight;
  assign o_written = diag_b & ~i_axi_bresp[1];
  assign o_error = diag_b & i_axi_bresp[1];
  assign o_dropped = drop_taken | o_error;
  assign o_overflow = drop_taken & full & i_enable & ~i_lock;

  logic unused_bits;
  assign unused_bits = ^{i_axi_bresp[0], queue_tail[QUEUE_COUNT_W-1]};

  // ASSERTIONS
  logic [7:0] port_beats_r;  // data beats of the burst on the channel

  always_ff @(posedge clk) begin
    if (!i_rst_n || w_last_done) begin
      port_beats_r <= '0;
    end else if (o_axi_wvalid && i_axi_wready) begin
      port_beats_r <= port_beats_r + 1'b1;
    end
  end

  a_entry_held : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && i_valid && !o_ready |=> i_valid && $stable(i_entry));

  a_valid_while_active : assert property (@(posedge clk) disable iff (!i_rst_n)
    active_r |-> i_valid);

  a_aw_held : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && o_axi_awvalid && !i_axi_awready
    |=> o_axi_awvalid && $stable({o_axi_awaddr, o_axi_awlen}));

  a_w_held : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && o_axi_wvalid && !i_axi_wready
    |=> o_axi_wvalid && $stable({o_axi_wdata, o_axi_wlast}));

  a_idle_wdata_zero : assert property (@(posedge clk) disable iff (!i_rst_n)
    !o_axi_wvalid |-> o_axi_wdata == '0);

  a_wlast_on_last_beat : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_axi_wvalid |-> o_axi_wlast == (port_beats_r == o_axi_awlen));

  a_entry_aligned : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_axi_awvalid && owner_diag |-> o_axi_awaddr[ENTRY_OFFSET_W-1:0] == '0 && o_axi_awlen == 8'(ENTRY_BEATS - 1));

  a_queue_bounded : assert property (@(posedge clk) disable iff (!i_rst_n)
    32'(queue_count_r) <= QUEUE_DEPTH);

  a_b_expected : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_axi_bvalid |-> queue_count_r != '0);

  a_one_entry_in_flight : assert property (@(posedge clk) disable iff (!i_rst_n)
    diag_aw_done |-> !answer_wait_r);

  a_answer_after_burst : assert property (@(posedge clk) disable iff (!i_rst_n)
    diag_b |-> answer_wait_r && !diag_wvalid_r);

  a_written_in_buffer : assert property (@(posedge clk) disable iff (!i_rst_n)
    start |-> i_written < i_size);

endmodule
