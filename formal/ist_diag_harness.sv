// Diagnosis writer and result bursts on one write channel, against a modelled subordinate.
module ist_diag_harness
  import shk_pkg::*;
#(
  parameter  bit CHECK_WAIT = 1'b0,  // the wait in cycles, with a subordinate that stalls briefly
  localparam int unsigned BEATS = 4,
  localparam int unsigned COUNT_W = 3,
  localparam int unsigned BASE_W = AXI_ADDR_W - 4
) (
  input logic clk,
  input logic i_rst_n,
  input logic [BEATS-1:0][AXI_DATA_W-1:0] i_entry,
  input logic i_valid,
  input logic i_enable_write,
  input logic i_enable_value,
  input logic i_lock,
  input logic i_buffer_write,
  input logic [BASE_W-1:0] i_base,
  input logic [COUNT_W-1:0] i_size,
  input logic i_result_start,
  input logic [1:0] i_result_len,
  input logic [AXI_DATA_W-1:0] i_result_data,
  input logic i_awready,
  input logic i_wready,
  input logic i_answer,
  input logic [1:0] i_bresp
);

  // BOUNDS
  // With CHECK_WAIT the subordinate stalls an address or a beat at most STALL cycles and
  // answers a complete burst within ANSWER cycles, and no entry is then refused WAIT_BOUND
  // cycles in a row. Without it the subordinate stalls and answers freely.
  localparam int unsigned STALL = 1;
  localparam int unsigned ANSWER = 2;
  localparam int unsigned WAIT_BOUND = 24;  // 23 is reached
  localparam int unsigned RESULT_RESPONSES = 3;
  localparam int unsigned QUEUE_DEPTH = 4;

  // RESET
  logic started_r;

  initial started_r = 1'b0;

  always_ff @(posedge clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // DESIGN
  logic ready;
  logic pending;
  logic written;
  logic dropped;
  logic overflow;
  logic error;
  logic result_awvalid_r;
  logic result_awready;
  logic [AXI_ADDR_W-1:0] result_awaddr_r;
  logic [7:0] result_awlen_r;
  logic result_wvalid_r;
  logic result_wready;
  logic [AXI_DATA_W-1:0] result_wdata_r;
  logic result_wlast;
  logic result_bvalid;
  logic awvalid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic wvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic wlast;
  logic bvalid;
  logic enable_r;
  logic [BASE_W-1:0] base_r;
  logic [COUNT_W-1:0] size_r;
  logic [COUNT_W-1:0] written_r;

  shk_ist_diag #(
    .ENTRY_BEATS(BEATS),
    .ENTRY_COUNT_W(COUNT_W)
  ) u_diag (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_entry(i_entry),
    .i_valid(i_valid),
    .o_ready(ready),
    .o_pending(pending),
    .i_enable(enable_r),
    .i_lock(i_lock),
    .i_base(base_r),
    .i_size(size_r),
    .i_written(written_r),
    .o_written(written),
    .o_dropped(dropped),
    .o_overflow(overflow),
    .o_error(error),
    .i_result_awvalid(result_awvalid_r),
    .o_result_awready(result_awready),
    .i_result_awaddr(result_awaddr_r),
    .i_result_awlen(result_awlen_r),
    .i_result_wvalid(result_wvalid_r),
    .o_result_wready(result_wready),
    .i_result_wdata(result_wdata_r),
    .i_result_wlast(result_wlast),
    .o_result_bvalid(result_bvalid),
    .o_axi_awvalid(awvalid),
    .i_axi_awready(i_awready),
    .o_axi_awaddr(awaddr),
    .o_axi_awlen(awlen),
    .o_axi_wvalid(wvalid),
    .i_axi_wready(i_wready),
    .o_axi_wdata(wdata),
    .o_axi_wlast(wlast),
    .i_axi_bvalid(bvalid),
    .i_axi_bready(i_rst_n),
    .i_axi_bresp(i_bresp)
  );

  // REGISTERS
  // As in the register block: an enable write with bit 0 set starts a new buffer when no entry
  // is in flight, and software changes base and size only while the writer is disabled and idle.
  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      base_r <= '0;
      size_r <= '0;
      written_r <= '0;
    end else begin
      if (error) begin
        enable_r <= 1'b0;
      end else if (i_enable_write) begin
        enable_r <= i_enable_value;
      end
      if (i_buffer_write && !enable_r && !pending) begin
        base_r <= i_base;
        size_r <= i_size;
      end
      if (i_enable_write && i_enable_value && !pending) begin
        written_r <= '0;
      end else if (written) begin
        written_r <= written_r + 1'b1;
      end
    end
  end

  // ENTRY SOURCE
  logic hold_r;
  logic [BEATS-1:0][AXI_DATA_W-1:0] entry_r;

  always_ff @(posedge clk) begin
    hold_r <= i_rst_n & i_valid & ~ready;
    entry_r <= i_entry;
  end

  always_comb begin
    if (hold_r) assume (i_valid && i_entry == entry_r);
  end

  // RESULT WRITER
  // Bursts of one to four beats with at most three unanswered, as the result writer issues them.
  logic [1:0] result_beat_r;
  logic [2:0] result_open_r;
  logic result_busy;
  logic result_aw_done;
  logic result_w_done;

  assign result_busy = result_awvalid_r | result_wvalid_r;
  assign result_aw_done = result_awvalid_r & result_awready;
  assign result_w_done = result_wvalid_r & result_wready;
  assign result_wlast = (8'(result_beat_r) == result_awlen_r);

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      result_awvalid_r <= 1'b0;
      result_wvalid_r <= 1'b0;
      result_awaddr_r <= '0;
      result_awlen_r <= '0;
      result_beat_r <= '0;
      result_wdata_r <= '0;
      result_open_r <= '0;
    end else begin
      if (!result_busy && i_result_start && 32'(result_open_r) < RESULT_RESPONSES) begin
        result_awvalid_r <= 1'b1;
        result_wvalid_r <= 1'b1;
        result_awlen_r <= 8'(i_result_len);
        result_awaddr_r <= result_awaddr_r + 32'h10;
        result_beat_r <= '0;
        result_wdata_r <= i_result_data;
      end else begin
        if (result_aw_done) begin
          result_awvalid_r <= 1'b0;
        end
        if (result_w_done) begin
          result_wvalid_r <= ~result_wlast;
          result_beat_r <= result_beat_r + 1'b1;
          result_wdata_r <= i_result_data;
        end
      end
      result_open_r <= result_open_r + 3'(result_aw_done) - 3'(result_bvalid);
    end
  end

  // SUBORDINATE
  // The owner of every address taken is queued, oldest in bit 0, and a response answers the
  // oldest burst whose address and last beat are both in.
  logic aw_done;
  logic w_last_done;
  logic [QUEUE_DEPTH-1:0] owner_r;  // 1 for an entry burst
  logic [2:0] addresses_r;  // addresses taken and not answered
  logic [2:0] lasts_r;  // last beats taken and not answered
  logic [1:0] aw_stall_r;
  logic [1:0] w_stall_r;
  logic [1:0] answer_wait_r;
  logic complete;

  assign aw_done = awvalid & i_awready;
  assign w_last_done = wvalid & i_wready & wlast;
  assign complete = (addresses_r != '0) & (lasts_r != '0);
  assign bvalid = complete & i_answer;

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      owner_r <= '0;
      addresses_r <= '0;
      lasts_r <= '0;
      aw_stall_r <= '0;
      w_stall_r <= '0;
      answer_wait_r <= '0;
    end else begin
      if (bvalid) begin
        owner_r <= {1'b0, owner_r[QUEUE_DEPTH-1:1]};
      end
      if (aw_done) begin
        owner_r[addresses_r[1:0]-2'(bvalid)] <= ~result_aw_done;
      end
      addresses_r <= addresses_r + 3'(aw_done) - 3'(bvalid);
      lasts_r <= lasts_r + 3'(w_last_done) - 3'(bvalid);
      aw_stall_r <= (awvalid && !i_awready) ? aw_stall_r + 1'b1 : '0;
      w_stall_r <= (wvalid && !i_wready) ? w_stall_r + 1'b1 : '0;
      answer_wait_r <= (complete && !bvalid) ? answer_wait_r + 1'b1 : '0;
    end
  end

  always_comb begin
    if (CHECK_WAIT) begin
      assume (32'(aw_stall_r) <= STALL);
      assume (32'(w_stall_r) <= STALL);
      assume (32'(answer_wait_r) <= ANSWER);
      if (32'(aw_stall_r) == STALL) assume (!awvalid || i_awready);
      if (32'(w_stall_r) == STALL) assume (!wvalid || i_wready);
      if (32'(answer_wait_r) == ANSWER) assume (!complete || i_answer);
    end
  end

  // ENTRY BURSTS SEEN ON THE CHANNEL
  // A beat that the result writer does not take is an entry beat.
  logic entry_beat;
  logic [1:0] entry_beat_r;
  logic [1:0] entry_addresses_r;
  logic [1:0] entry_lasts_r;
  logic entry_aw_done;
  logic entry_open;  // an entry burst has started on one channel and not ended on both
  logic result_open;

  assign entry_beat = wvalid & i_wready & ~result_w_done;
  assign entry_aw_done = aw_done & ~result_aw_done;
  assign entry_open = (entry_beat_r != '0) | (entry_addresses_r != entry_lasts_r);
  assign result_open = result_busy & ~(result_awvalid_r & result_wvalid_r & (result_beat_r == '0));

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      entry_beat_r <= '0;
      entry_addresses_r <= '0;
      entry_lasts_r <= '0;
    end else begin
      if (entry_beat) begin
        entry_beat_r <= entry_beat_r + 1'b1;
      end
      entry_addresses_r <= entry_addresses_r + 2'(entry_aw_done);
      entry_lasts_r <= entry_lasts_r + 2'(entry_beat & wlast);
    end
  end

  // COUNTS
  logic [3:0] taken_r;
  logic [3:0] counted_r;
  logic [4:0] wait_r;
  logic take;
  logic answered_entry;

  assign take = i_valid & ready;
  assign answered_entry = bvalid & owner_r[0];

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      taken_r <= '0;
      counted_r <= '0;
      wait_r <= '0;
    end else begin
      taken_r <= taken_r + 4'(take);
      counted_r <= counted_r + 4'(written) + 4'(dropped);
      wait_r <= (i_valid && !ready) ? wait_r + 1'b1 : '0;
    end
  end

  // ENTRY WAIT
  // An entry's wait for the channel starts once no earlier entry burst waits for its response,
  // and ends when the writer takes the entry.
  logic window;
  logic waiting;
  logic window_r;
  logic result_end;
  logic idle;
  logic [1:0] result_ends_r;  // result bursts ended in this wait
  logic [1:0] idle_r;  // cycles of this wait with the channel idle

  assign window = window_r | (i_valid & (owner_r == '0));
  assign waiting = window & ~take;
  assign result_end = result_busy & (~result_awvalid_r | result_aw_done)
      & (~result_wvalid_r | (result_w_done & result_wlast));
  assign idle = ~awvalid & ~wvalid;

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      window_r <= 1'b0;
      result_ends_r <= '0;
      idle_r <= '0;
    end else begin
      window_r <= waiting;
      result_ends_r <= waiting ? result_ends_r + 2'(result_end) : '0;
      idle_r <= waiting ? idle_r + 2'(idle) : '0;
    end
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (i_rst_n && started_r) begin
      // an entry waits for the response of at most one earlier entry burst, and then for at
      // most one result burst and its own burst, with the channel idle in one cycle at most
      if (i_valid && !window) assert (owner_r != '0 && (owner_r & (owner_r - 1'b1)) == '0);
      if (waiting) begin
        assert (32'(result_ends_r) + 32'(result_end) <= 1);
        assert (32'(idle_r) + 32'(idle) <= 1);
      end

      // every entry write is exactly the held entry, beat k being bits 32k+31:32k
      if (entry_beat) begin
        assert (i_valid && wdata == i_entry[entry_beat_r] && wlast == (entry_beat_r == 2'd3));
      end

      // result beats pass unchanged
      if (result_w_done) begin
        assert (wvalid && i_wready && wdata == result_wdata_r && wlast == result_wlast);
      end

      // one burst at a time: neither writer's address or beats fall inside the other's burst
      if (result_aw_done || result_w_done) assert (!entry_open && !entry_aw_done);
      if (entry_aw_done || entry_beat) assert (!result_open);

      // an entry burst goes to its place below the size, four beats, 16-byte aligned
      if (entry_aw_done) begin
        assert (awaddr == {base_r + BASE_W'(written_r), 4'b0000} && awlen == 8'(BEATS - 1)
                && written_r < size_r);
      end

      // responses go to the burst they answer
      if (bvalid) assert (result_bvalid == !owner_r[0]);

      // every entry taken is counted once, as written or dropped, or waits for its response
      assert (taken_r == counted_r + 4'(pending && !u_diag.active_r));

      // a dropped entry is dropped for a reason, and overflow only for a full buffer
      if (dropped && !error) assert (!enable_r || i_lock || written_r >= size_r);
      if (overflow) assert (dropped && enable_r && !i_lock && written_r >= size_r);
      if (error) assert (answered_entry && i_bresp[1]);
      if (written) assert (answered_entry && !i_bresp[1]);

      // an entry is taken only when no other entry write is in flight
      if (take) assert (u_diag.active_r || !pending);

      // at most one entry write is in flight
      assert (32'(addresses_r) <= RESULT_RESPONSES + 1);

      // no entry waits longer than the bound
      if (CHECK_WAIT) assert (32'(wait_r) < WAIT_BOUND);
    end
  end

  // INVARIANTS
  // The channel model and the writer's own state agree, which makes the properties inductive.
  logic diag_open;

  assign diag_open = (u_diag.diag_awvalid_r ^ u_diag.diag_wvalid_r) | (u_diag.beat_r != '0);

  always_ff @(posedge clk) begin
    if (i_rst_n && started_r) begin
      assert (entry_beat_r == u_diag.beat_r);
      assert (u_diag.queue_r == owner_r && 32'(u_diag.queue_count_r) == 32'(addresses_r));
      assert (u_diag.answer_wait_r == (owner_r != '0));
      assert ((owner_r >> addresses_r) == '0 && (owner_r & (owner_r - 1'b1)) == '0);
      assert (32'(result_open_r) == 32'(addresses_r) - 32'(owner_r != '0));
      assert (32'(lasts_r) <= 32'(addresses_r) + 1 && 32'(addresses_r) <= 32'(lasts_r) + 1);
      if (!u_diag.active_r) assert (!u_diag.diag_awvalid_r && !u_diag.diag_wvalid_r);
      if (u_diag.active_r) assert (i_valid);
      if (u_diag.diag_awvalid_r || u_diag.diag_wvalid_r) assert (!u_diag.answer_wait_r
          || !u_diag.diag_awvalid_r);
      if (!u_diag.grant_r) assert (!result_open && !diag_open);
      if (u_diag.grant_r && !u_diag.owner_diag_r) begin
        assert (u_diag.aw_left_r == result_awvalid_r && u_diag.w_left_r == result_wvalid_r
                && !diag_open);
      end
      if (u_diag.grant_r && u_diag.owner_diag_r) begin
        assert (u_diag.aw_left_r == u_diag.diag_awvalid_r
                && u_diag.w_left_r == u_diag.diag_wvalid_r && !result_open);
      end
      if (!u_diag.diag_awvalid_r && u_diag.diag_wvalid_r) begin
        assert (entry_addresses_r == entry_lasts_r + 2'd1);
      end else if (u_diag.diag_awvalid_r && !u_diag.diag_wvalid_r && u_diag.active_r) begin
        assert (entry_lasts_r == entry_addresses_r + 2'd1);
      end else begin
        assert (entry_addresses_r == entry_lasts_r);
      end
      if ((result_awvalid_r && !result_wvalid_r)
          || (u_diag.diag_awvalid_r && !u_diag.diag_wvalid_r)) begin
        assert (lasts_r == addresses_r + 3'd1);
      end else if ((!result_awvalid_r && result_wvalid_r)
          || (!u_diag.diag_awvalid_r && u_diag.diag_wvalid_r)) begin
        assert (addresses_r == lasts_r + 3'd1);
      end else begin
        assert (addresses_r == lasts_r);
      end
      assert (32'(result_open_r) <= RESULT_RESPONSES);

      // a free subordinate can stall any state, so induction also needs these
      if (result_awvalid_r) assert (32'(result_open_r) < RESULT_RESPONSES);
      if (u_diag.grant_r) begin
        assert ((u_diag.aw_left_r || u_diag.w_left_r)
                && u_diag.last_diag_r == u_diag.owner_diag_r);
      end
      assert (window_r == u_diag.active_r);
      if (u_diag.active_r && !u_diag.diag_awvalid_r) begin
        assert (u_diag.answer_wait_r && owner_r == QUEUE_DEPTH'(1) << (addresses_r - 1'b1));
      end
      if (u_diag.active_r) assert (written_r < size_r);
      if (!u_diag.diag_wvalid_r) assert (u_diag.beat_r == '0);
      if (u_diag.active_r && result_ends_r != '0 && u_diag.diag_awvalid_r) begin
        assert (u_diag.grant_r ? u_diag.owner_diag_r : !u_diag.last_diag_r);
      end
    end
  end

endmodule
