// Fault records against failing reads, and the hold against the record rule, for every controller.
`timescale 1ns / 1ps

module shk_hold_check
  import shk_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = 8,
    parameter mem_table_t  MEM_TABLE  = MEM_TABLE_DEFAULT
) (
    input logic clk,
    input logic i_rst_n,
    input mem_op_t [NUM_CTRLS-1:0] mem_op,
    input logic [NUM_CTRLS-1:0] mem_hold,
    input logic [NUM_CTRLS-1:0] ctrl_busy,
    input logic [NUM_MEMS-1:0] col_enable,
    input logic [NUM_MEMS-1:0][GROUP_W-1:0] col_group,
    input logic [NUM_MEMS-1:0] o_mem_ready,
    input logic [NUM_MEMS-1:0] o_mem_ce,
    input logic [NUM_MEMS-1:0] o_mem_we,
    input logic [NUM_MEMS-1:0][MEM_ADDR_W-1:0] o_mem_addr,
    input logic [NUM_MEMS-1:0][MEM_DATA_W-1:0] i_mem_rdata,
    input record_t [NUM_CTRLS-1:0] record,
    input logic [NUM_CTRLS-1:0] record_valid,
    input record_t [NUM_CTRLS-1:0] log_head,
    input logic [NUM_CTRLS-1:0] log_head_valid
);

  // A collar has at most three failing reads without a record in the FIFO: one in its record
  // register, one at compare behind it (the read that pauses the run, held on the macro output)
  // and one taken in the cycle before and not yet written. The queue is deeper, so that a lost
  // read shows up as a wrong record rather than as an overflow.
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned STORE_DEPTH = FIFO_DEPTH + 1;
  localparam int unsigned STORE_W = $clog2(STORE_DEPTH + 1);
  localparam int unsigned COL_LATENCY2 = 4;  // field of the collar configuration segment

  function automatic fault_t encode(input logic [ROW_W-1:0] row, input logic [MEM_DATA_W-1:0] bits);
    /*verilator no_inline_task*/
    int unsigned ones;
    encode = '0;
    encode.row = row;
    ones = 0;
    /*verilator unroll_disable*/
    for (int b = MEM_DATA_W - 1; b >= 0; b--) begin
      if (bits[b]) encode.first_io = IO_W'(b);
    end
    /*verilator unroll_disable*/
    for (int b = 0; b < MEM_DATA_W; b++) begin
      if (bits[b]) begin
        encode.last_io = IO_W'(b);
        ones++;
      end
    end
    encode.more = ones > 2;
  endfunction

  // Parity of the physical column of every bit, per column of the word
  localparam int unsigned COLUMNS = 1 << COL_W;

  function automatic logic [COLUMNS-1:0][MEM_DATA_W-1:0] odd_columns(input int unsigned mux,
                                                                     input int unsigned width);
    odd_columns = '0;
    for (int unsigned k = 0; k < mux; k++) begin
      for (int unsigned b = 0; b < width; b++) odd_columns[k][b] = 1'((b * mux + k) % 2);
    end
  endfunction

  function automatic string text(input record_t value);  /*verilator no_inline_task*/
    return $sformatf(
        "slot %0d row %0d I/O %0d to %0d more %0d",
        value.slot,
        value.fault.row,
        value.fault.first_io,
        value.fault.last_io,
        value.fault.more
    );
  endfunction

  for (genvar c = 0; c < NUM_CTRLS; c++) begin : g_ctrl_check
    logic written_r;  // the record on the FIFO input is written in this cycle
    logic busy_r;
    logic ended;  // first cycle after the run
    logic pop;
    logic op_held;
    logic [STORE_W-1:0] stored_r;
    record_t store_r[STORE_DEPTH];
    logic [MEMS_PER_CTRL-1:0] access;
    logic [MEMS_PER_CTRL-1:0] participates;
    logic [MEMS_PER_CTRL-1:0] access_differs;
    logic [MEMS_PER_CTRL-1:0] queued;
    logic [MEMS_PER_CTRL-1:0] overflow;
    logic [MEMS_PER_CTRL-1:0] pending;
    logic [MEMS_PER_CTRL-1:0] blocked;
    logic [MEMS_PER_CTRL-1:0] taken_early;
    logic [MEMS_PER_CTRL-1:0] latency2_on;
    fault_t [MEMS_PER_CTRL-1:0] expected;
    logic [SLOT_W-1:0] slot;
    int unsigned memory;  // of the record on the FIFO input

    // FIFO MODEL
    // Records leave the FIFO in the order they entered it.
    assign pop = g_ctrl[c].u_bira.u_fifo.i_pop && log_head_valid[c];
    assign ended = busy_r && !ctrl_busy[c];
    assign slot = record[c].slot;
    assign memory = c * MEMS_PER_CTRL + int'(slot);

    always_ff @(posedge clk) begin
      if (!i_rst_n) begin
        written_r <= 1'b0;
        busy_r <= 1'b0;
        stored_r <= '0;
      end else begin
        written_r <= record_valid[c];
        busy_r <= ctrl_busy[c];
        stored_r <= stored_r + STORE_W'(written_r) - STORE_W'(pop);
      end
      if (i_rst_n && (written_r || pop)) begin
        for (int e = 0; e < STORE_DEPTH; e++) begin
          if (pop) store_r[e] <= (e + 1 < STORE_DEPTH) ? store_r[e+1] : '0;
          if (written_r && e == int'(stored_r) - int'(pop)) store_r[e] <= record[c];
        end
      end
    end

    // FAILING READS OF EACH COLLAR
    for (genvar j = 0; j < MEMS_PER_CTRL; j++) begin : g_col_check
      localparam int unsigned M = c * MEMS_PER_CTRL + j;
      localparam int unsigned ROW_BITS = int'(MEM_TABLE[M].row_bits);
      localparam int unsigned COL_BITS = int'(MEM_TABLE[M].col_bits);
      localparam int unsigned WIDTH = int'(MEM_TABLE[M].width);
      localparam int unsigned MUX = 1 << COL_BITS;
      localparam bit LATENCY2_EN = int'(MEM_TABLE[M].max_read_latency) >= 2;
      localparam logic [MEM_DATA_W-1:0] WIDTH_MASK = MEM_DATA_W'((65'(1) << WIDTH) - 1);

      logic latency2;
      logic test_access;
      logic read;
      logic [ROW_W-1:0] read_row;
      logic [MEM_DATA_W-1:0] read_word;
      logic inside_r;  // read in the macro, data in the next cycle
      logic [ROW_W-1:0] inside_row_r;
      logic [MEM_DATA_W-1:0] inside_word_r;
      logic due_r;  // read data on the macro output in this cycle
      logic [ROW_W-1:0] due_row_r;
      logic [MEM_DATA_W-1:0] due_word_r;
      logic [MEM_DATA_W-1:0] fail_bits;
      logic failing;
      logic recorded;
      logic enqueue;
      logic dequeue;
      logic [QUEUE_W-1:0] queued_r;
      logic [ROW_W-1:0] queue_row_r[QUEUE_DEPTH];
      logic [MEM_DATA_W-1:0] queue_bits_r[QUEUE_DEPTH];

      assign latency2 = LATENCY2_EN && g_ctrl[c].g_col[j].u_col.u_cfg_seg.o_value[COL_LATENCY2];

      // EXPECTED ACCESS
      assign participates[j] = mem_op[c].valid && mem_op[c].busy && col_enable[M] &&
          mem_op[c].group == col_group[M] && (int'(mem_op[c].addr) >> (ROW_BITS + COL_BITS)) == 0;
      assign test_access = o_mem_ce[M] && !o_mem_ready[M];
      assign read = test_access && !o_mem_we[M];
      assign access[j] = test_access;
      assign access_differs[j] = test_access &&
          (o_mem_addr[M] != mem_op[c].addr || o_mem_we[M] != mem_op[c].write);

      // EXPECTED DATA
      // Bit b at row r and column k lies in physical column p = b * mux + k. Checkerboard is
      // (r + p) % 2, row stripe r % 2 and column stripe p % 2, inverted by the polarity. The
      // parity of p is tabled per column at elaboration, to keep a loop out of every read.
      localparam logic [COLUMNS-1:0][MEM_DATA_W-1:0] ODD_COLUMNS = odd_columns(MUX, WIDTH);

      always_comb begin
        logic [MEM_DATA_W-1:0] row_odd;
        logic [MEM_DATA_W-1:0] column_odd;
        read_row = ROW_W'((o_mem_addr[M] >> COL_BITS) & ((1 << ROW_BITS) - 1));
        row_odd = {MEM_DATA_W{read_row[0]}};
        column_odd = ODD_COLUMNS[o_mem_addr[M][COL_W-1:0]&COL_W'(MUX-1)];
        unique case (mem_op[c].background)
          BG_CHECKER: read_word = row_odd ^ column_odd;
          BG_ROW_STRIPE: read_word = row_odd;
          BG_COL_STRIPE: read_word = column_odd;
          default: read_word = '0;
        endcase
        read_word = (read_word ^ {MEM_DATA_W{mem_op[c].polarity}}) & WIDTH_MASK;
      end

      // MACRO OUTPUT
      // Data of a read in cycle t is compared in cycle t + L, whatever the hold does.
      always_ff @(posedge clk) begin
        if (!i_rst_n) begin
          inside_r <= 1'b0;
          due_r <= 1'b0;
        end else begin
          inside_r <= read && latency2;
          due_r <= (read && !latency2) || inside_r;
        end
        if (read) begin
          inside_row_r  <= read_row;
          inside_word_r <= read_word;
        end
        if (read && !latency2) begin
          due_row_r  <= read_row;
          due_word_r <= read_word;
        end else if (inside_r) begin
          due_row_r  <= inside_row_r;
          due_word_r <= inside_word_r;
        end
      end

      assign fail_bits = (i_mem_rdata[M] ^ due_word_r) & WIDTH_MASK;
      assign failing = due_r && fail_bits != '0;

      // OUTSTANDING FAILING READS
      assign recorded = written_r && slot == SLOT_W'(j);
      assign queued[j] = queued_r != '0;
      assign overflow[j] = int'(queued_r) + int'(failing) > QUEUE_DEPTH;
      assign pending[j] = queued_r != '0 || due_r || inside_r;
      assign expected[j] = encode(queue_row_r[0], queue_bits_r[0]);
      assign enqueue = failing && queued_r != QUEUE_W'(QUEUE_DEPTH);
      assign dequeue = recorded && queued_r != '0;

      always_ff @(posedge clk) begin
        if (!i_rst_n) begin
          queued_r <= '0;
        end else begin
          queued_r <= queued_r + QUEUE_W'(enqueue) - QUEUE_W'(dequeue);
        end
        if (i_rst_n && (enqueue || dequeue)) begin
          for (int e = 0; e < QUEUE_DEPTH; e++) begin
            if (dequeue) begin
              queue_row_r[e]  <= (e + 1 < QUEUE_DEPTH) ? queue_row_r[e+1] : '0;
              queue_bits_r[e] <= (e + 1 < QUEUE_DEPTH) ? queue_bits_r[e+1] : '0;
            end
            if (enqueue && e == int'(queued_r) - int'(dequeue)) begin
              queue_row_r[e]  <= due_row_r;
              queue_bits_r[e] <= fail_bits;
            end
          end
        end
      end

      // RECORD RULE AT READ LATENCY 1
      // The slot of a record taken in cycle n shows on the FIFO input in cycle n + 1, where
      // recorded marks it, so the collar's record register and compare are followed one cycle
      // late. A read is at compare in the cycle after it and stays there while its register is
      // full and not taken.
      logic read_r;  // read of latency 1 in the cycle before
      logic comparing_r;  // a read at compare in the cycle before
      logic compare_fails_r;
      logic full_r;  // record register in the cycle before

      assign latency2_on[j] = col_enable[M] && latency2;
      assign blocked[j] = comparing_r && full_r && !recorded;
      assign taken_early[j] = recorded && !full_r && !latency2;

      always_ff @(posedge clk) begin
        if (!i_rst_n) begin
          read_r <= 1'b0;
          comparing_r <= 1'b0;
          compare_fails_r <= 1'b0;
          full_r <= 1'b0;
        end else begin
          read_r <= read && !latency2;
          comparing_r <= read_r || blocked[j];
          if (read_r) compare_fails_r <= failing;
          full_r <= (full_r && !recorded) ||
              (comparing_r && !blocked[j] && compare_fails_r && !taken_early[j]);
        end
      end
    end

    // ACCESSES AND RECORDS
    // The checks of the eight collars are folded into one assertion each, to keep their cost
    // in the simulator low.
    a_access_once :
    assert property (@(posedge clk) disable iff (!i_rst_n)
      access == (participates & {MEMS_PER_CTRL{!mem_hold[c]}}))
    else
      $error(
          "controller %0d: test accesses %b where the operation and hold give %b",
          c,
          $sampled(
              access
          ),
          $sampled(
              participates & {MEMS_PER_CTRL{!mem_hold[c]}}
          )
      );

    a_access_operation :
    assert property (@(posedge clk) disable iff (!i_rst_n) access_differs == '0)
    else
      $error(
          "controller %0d: test access of slots %b differs from the operation",
          c,
          $sampled(
              access_differs
          )
      );

    a_record_has_read :
    assert property (@(posedge clk) disable iff (!i_rst_n) written_r |-> queued[slot])
    else
      $error(
          "memory %0d: record %s enters FIFO %0d without a failing read",
          $sampled(
              memory
          ),
          text(
              $sampled(record[c])
          ),
          c
      );

    a_record_fields :
    assert property (@(posedge clk) disable iff (!i_rst_n)
      written_r && queued[slot] |-> record[c].fault == expected[slot])
    else
      $error(
          "memory %0d: record %s enters FIFO %0d, oldest failing read gives %s",
          $sampled(
              memory
          ),
          text(
              $sampled(record[c])
          ),
          c,
          text(
              '{slot: $sampled(slot), fault: $sampled(expected[slot])}
          )
      );

    a_reads_held :
    assert property (@(posedge clk) disable iff (!i_rst_n) overflow == '0)
    else
      $error(
          "controller %0d: slots %b have more than %0d failing reads without a record",
          c,
          $sampled(
              overflow
          ),
          QUEUE_DEPTH
      );

    a_none_lost :
    assert property (@(posedge clk) disable iff (!i_rst_n) ended |-> pending == '0)
    else
      $error(
          "controller %0d: slots %b have failing reads without a record when the run ended",
          c,
          $sampled(
              pending
          )
      );

    // RECORDS IN THE FIFO
    a_fifo_room :
    assert property (@(posedge clk) disable iff (!i_rst_n)
      written_r |-> int'(stored_r) < FIFO_DEPTH)
    else $error("FIFO %0d: a record enters while %0d are held", c, $sampled(stored_r));

    a_pop_held :
    assert property (@(posedge clk) disable iff (!i_rst_n) pop |-> stored_r != '0)
    else $error("FIFO %0d: head %s removed while empty", c, text($sampled(log_head[c])));

    a_head_order :
    assert property (@(posedge clk) disable iff (!i_rst_n)
      pop && stored_r != '0 |-> log_head[c] == store_r[0])
    else
      $error(
          "FIFO %0d: head %s removed, expected %s",
          c,
          text(
              $sampled(log_head[c])
          ),
          text(
              $sampled(store_r[0])
          )
      );

    a_head_held :
    assert property (@(posedge clk) disable iff (!i_rst_n) log_head_valid[c] |-> stored_r != '0)
    else $error("FIFO %0d: head %s shown while empty", c, text($sampled(log_head[c])));

    a_head_shown :
    assert property (@(posedge clk) disable iff (!i_rst_n)
      (stored_r != '0 && !pop) [*3] |-> log_head_valid[c])
    else $error("FIFO %0d: %0d records held but no head shown", c, $sampled(stored_r));

    // HOLD
    // The held operation is kept in a register of the checker and compared without $stable,
    // which Verilator evaluated against another controller's hold.
    mem_op_t held_op_r;
    logic held_r;

    assign op_held = mem_hold[c] && mem_op[c].valid;

    always_ff @(posedge clk) begin
      held_r <= i_rst_n && op_held;
      held_op_r <= mem_op[c];
    end

    a_hold_repeats :
    assert property (@(posedge clk) disable iff (!i_rst_n) held_r |-> mem_op[c] == held_op_r)
    else $error("controller %0d: operation changed during a hold", c);

    a_idle_no_record :
    assert property (@(posedge clk) disable iff (!i_rst_n)
      !ctrl_busy[c] |-> !record_valid[c] && !written_r)
    else $error("controller %0d: record in flight after the run ended", c);

    // The rule's pause in the cycle before, against the hold with an operation on the bus. A
    // latency-2 collar also pauses the run as needed, so with one enabled only the rule's
    // pauses are checked.
    logic op_r;
    logic hold_r;
    logic rule_pause;

    assign rule_pause = blocked != '0;

    always_ff @(posedge clk) begin
      if (!i_rst_n) begin
        op_r   <= 1'b0;
        hold_r <= 1'b0;
      end else begin
        op_r   <= mem_op[c].valid && mem_op[c].busy;
        hold_r <= mem_hold[c];
      end
    end

    a_rule_pauses :
    assert property (@(posedge clk) disable iff (!i_rst_n) op_r && rule_pause |-> hold_r)
    else
      $error(
          "controller %0d: slots %b had a read at compare behind a record not taken, but no hold",
          c,
          $sampled(
              blocked
          )
      );

    a_taken_after_load :
    assert property (@(posedge clk) disable iff (!i_rst_n) taken_early == '0)
    else
      $error(
          "controller %0d: slots %b had a record taken before it loaded, in the cycle of its compare",
          c,
          $sampled(
              taken_early
          )
      );

    a_hold_from_rule :
    assert property (@(posedge clk) disable iff (!i_rst_n)
      op_r && hold_r && latency2_on == '0 |-> rule_pause)
    else $error("controller %0d: hold without a read at compare behind a waiting record", c);

    c_full_hold :
    cover property (@(posedge clk) disable iff (!i_rst_n)
      mem_hold[c] && int'(stored_r) + int'(written_r) == FIFO_DEPTH);
  end

endmodule

// A controller's collars, arbiter output and FIFO meet only in a generate block of shk_top, which
// cannot be a bind target. The checker therefore binds to shk_top, and reads the FIFO's pop port
// and each collar's configuration segment by hierarchical name.
bind shk_top shk_hold_check #(
    .FIFO_DEPTH(FIFO_DEPTH),
    .MEM_TABLE (MEM_TABLE)
) u_hold_check (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .mem_op(mem_op),
    .mem_hold(mem_hold),
    .ctrl_busy(ctrl_busy),
    .col_enable(col_enable),
    .col_group(col_group),
    .o_mem_ready(o_mem_ready),
    .o_mem_ce(o_mem_ce),
    .o_mem_we(o_mem_we),
    .o_mem_addr(o_mem_addr),
    .i_mem_rdata(i_mem_rdata),
    .record(record),
    .record_valid(record_valid),
    .log_head(log_head),
    .log_head_valid(log_head_valid)
);
