// Fault records of three small collars through the hold, the arbiter and a two-record FIFO.
module hold_harness
  import shk_pkg::*;
  import hold_formal_pkg::*;
(
  input logic clk,
  input logic i_rst_n,  // a reset at any time after the first cycle
  input mem_op_t i_op,
  input logic [2:0][MEM_DATA_W-1:0] i_pattern,  // failing bits of a read issued now
  input logic [MEM_DATA_W-1:0] i_upper,  // macro outputs above the memory's width
  input logic i_pop,
  input scan_ctl_t i_scan_ctl,
  input logic [2:0] i_cfg_sel,
  input logic [2:0] i_cfg_si
);

  localparam int unsigned FIFO_DEPTH = 2;

  // DESIGN
  logic started_r;
  logic rst_n;
  logic hold;
  logic [COLLARS-1:0] col_hold;
  logic [COLLARS-1:0] col_enable;
  logic [COLLARS-1:0][GROUP_W-1:0] col_group;
  logic [COLLARS-1:0] col_rec_valid;
  fail_read_t [COLLARS-1:0] col_rec;
  logic [COLLARS-1:0] col_take;
  logic [COLLARS-1:0] mem_ce;
  logic [COLLARS-1:0] mem_we;
  logic [COLLARS-1:0][MEM_ADDR_W-1:0] mem_addr;
  logic [COLLARS-1:0][MEM_DATA_W-1:0] mem_rdata;
  logic [COLLARS-1:0] latency2;
  logic [MEMS_PER_CTRL-1:0] rec_valid;
  fail_read_t [MEMS_PER_CTRL-1:0] rec;
  logic [MEMS_PER_CTRL-1:0] take;
  record_t record;
  logic push;
  logic record_pending;
  logic fifo_ready;
  record_t head;
  logic head_valid;
  logic [3:0] fifo_count;

  initial started_r = 1'b0;

  always_ff @(posedge clk) begin
    started_r <= 1'b1;
  end

  assign rst_n = started_r && i_rst_n;

  // The controller's hold is the OR of its collars' holds.
  assign hold = |col_hold;

  for (genvar k = 0; k < COLLARS; k++) begin : g_col
    /* verilator lint_off PINCONNECTEMPTY */
    shk_col #(
      .CFG(CFGS[k])
    ) u_col (
      .clk(clk),
      .i_rst_n(rst_n),
      .i_scan_ctl(i_scan_ctl),
      .i_cfg_sel(i_cfg_sel[k]),
      .i_cfg_si(i_cfg_si[k]),
      .o_cfg_so(),
      .i_status_sel(1'b0),
      .i_status_si(1'b0),
      .o_status_so(),
      .i_op(i_op),
      .i_hold(hold),
      .o_enable(col_enable[k]),
      .o_group(col_group[k]),
      .o_latency2(),
      .o_fail(),
      .o_rec_valid(col_rec_valid[k]),
      .o_rec(col_rec[k]),
      .i_rec_take(col_take[k]),
      .o_hold(col_hold[k]),
      .i_block(1'b0),
      .i_load_hold(1'b0),
      .i_chain_shift(1'b0),
      .i_chain_si(1'b0),
      .o_chain_so(),
      .i_sys_ce(1'b0),
      .i_sys_we(1'b0),
      .i_sys_addr('0),
      .i_sys_wdata('0),
      .o_mem_ready(),
      .o_mem_ce(mem_ce[k]),
      .o_mem_we(mem_we[k]),
      .o_mem_addr(mem_addr[k]),
      .o_mem_wdata(),
      .i_mem_rdata(mem_rdata[k]),
      .o_row_en(),
      .o_row(),
      .o_io_en(),
      .o_io()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign latency2[k] = u_col.latency2;
    assign col_take[k] = take[SLOTS[k]];
  end

  always_comb begin
    rec_valid = '0;
    rec = '0;
    for (int k = 0; k < COLLARS; k++) begin
      rec_valid[SLOTS[k]] = col_rec_valid[k];
      rec[SLOTS[k]] = col_rec[k];
    end
  end

  shk_mbc_arb #(
    .WIDTH(DATA_MAX_W)
  ) u_arb (
    .clk(clk),
    .i_rst_n(rst_n),
    .i_rec_valid(rec_valid),
    .i_rec(rec),
    .o_rec_take(take),
    .o_record(record),
    .o_record_valid(push),
    .o_record_pending(record_pending),
    .i_record_ready(fifo_ready),
    .i_room(1'b1),
    .i_rec_tag('0),
    .o_entry()
  );

  shk_bira_fifo #(
    .DEPTH(FIFO_DEPTH)
  ) u_fifo (
    .clk(clk),
    .i_rst_n(rst_n),
    .i_push(push),
    .i_record(record),
    .o_ready(fifo_ready),
    .i_pop(i_pop),
    .o_head(head),
    .o_head_valid(head_valid),
    .o_count(fifo_count)
  );

  // QUIET RUN
  // As in the controller, a run may end after four cycles in a row without an operation, a
  // hold, a pending record or a record on its way into the FIFO.
  logic quiet;
  logic [2:0] quiet_run_r;  // quiet cycles before this one, saturating

  assign quiet = !i_op.valid && !hold && !(|col_rec_valid) && !record_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet_run_r <= '0;
    end else if (!quiet) begin
      quiet_run_r <= '0;
    end else if (quiet_run_r != 3'(QUIET_CYCLES)) begin
      quiet_run_r <= quiet_run_r + 1'b1;
    end
  end

  // OPERATION SOURCE
  // Any operation, except that a cycle with hold high is repeated exactly in the next cycle,
  // and an operation comes only once busy has been high for a cycle. The setup network
  // writes a collar's configuration only once the controller has finished its run.
  logic hold_r;
  logic busy_r;
  mem_op_t op_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_r <= 1'b0;
      busy_r <= 1'b0;
    end else begin
      hold_r <= hold;
      busy_r <= i_op.busy;
    end
    op_r <= i_op;
  end

  always_comb begin
    if (hold_r) assume (i_op == op_r);
    if (i_op.valid) assume (i_op.busy && busy_r);
    assume (int'(i_scan_ctl.capture) + int'(i_scan_ctl.shift) + int'(i_scan_ctl.update) <= 1);
    if (|i_cfg_sel && |i_scan_ctl) begin
      assume (!i_op.busy && quiet && quiet_run_r == 3'(QUIET_CYCLES));
    end
  end

  // MACROS AND SCOREBOARD
  // Read data for a read in cycle t appears from t + L and holds until the next read's data.
  // A failing read is queued for its collar with its row and failing bits.
  logic [COLLARS-1:0] read;
  logic [COLLARS-1:0] failing;
  logic [COLLARS-1:0][DATA_MAX_W-1:0] fail_bits;
  logic [COLLARS-1:0][ROW_MAX_W-1:0] read_row;
  logic [COLLARS-1:0][DATA_MAX_W-1:0] read_word;
  logic [COLLARS-1:0] participates;
  logic [COLLARS-1:0] inside_r;
  logic [COLLARS-1:0][DATA_MAX_W-1:0] inside_word_r;
  logic [COLLARS-1:0][DATA_MAX_W-1:0] macro_out_r;
  logic [COLLARS-1:0][QUEUE_W-1:0] queued_r;
  logic [COLLARS-1:0][QUEUE_DEPTH-1:0][ROW_MAX_W-1:0] queue_row_r;
  logic [COLLARS-1:0][QUEUE_DEPTH-1:0][DATA_MAX_W-1:0] queue_bits_r;

  always_comb begin
    for (int k = 0; k < COLLARS; k++) begin
      participates[k] = i_op.valid && i_op.busy && col_enable[k] && i_op.group == col_group[k] &&
          (int'(i_op.addr) >> (int'(CFGS[k].row_bits) + int'(CFGS[k].col_bits))) == 0;
      read[k] = mem_ce[k] && !mem_we[k];
      fail_bits[k] = i_pattern[k][DATA_MAX_W-1:0] & width_mask(CFGS[k]);
      failing[k] = read[k] && fail_bits[k] != '0;
      read_row[k] = ROW_MAX_W'(int'(i_op.addr) >> int'(CFGS[k].col_bits));
      read_word[k] = expected_word(CFGS[k], i_op) ^ fail_bits[k];
      mem_rdata[k] = i_upper;
      mem_rdata[k][DATA_MAX_W-1:0] = macro_out_r[k];
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < COLLARS; k++) begin
      if (!rst_n) begin
        inside_r[k] <= 1'b0;
        queued_r[k] <= '0;
      end else begin
        inside_r[k] <= read[k] && latency2[k];
        if (read[k] && latency2[k]) inside_word_r[k] <= read_word[k];
        if (read[k] && !latency2[k]) begin
          macro_out_r[k] <= read_word[k];
        end else if (inside_r[k]) begin
          macro_out_r[k] <= inside_word_r[k];
        end

        queued_r[k] <= queued_r[k] + QUEUE_W'(failing[k]) - QUEUE_W'(col_take[k]);
        for (int e = 0; e < QUEUE_DEPTH; e++) begin
          if (col_take[k]) begin
            queue_row_r[k][e] <= (e + 1 < QUEUE_DEPTH) ? queue_row_r[k][e+1] : '0;
            queue_bits_r[k][e] <= (e + 1 < QUEUE_DEPTH) ? queue_bits_r[k][e+1] : '0;
          end
          if (failing[k] && e == int'(queued_r[k]) - int'(col_take[k])) begin
            queue_row_r[k][e] <= read_row[k];
            queue_bits_r[k][e] <= fail_bits[k];
          end
        end
      end
    end
  end

  // LATENCY-1 PAUSE RULE
  // With latency2 clear, a read is at compare in the cycle after it and again after each cycle
  // in which it paused the controller. The collar pauses the controller exactly when its record
  // register is full and not taken while a read is at compare, whatever that read returns.
  logic [COLLARS-1:0] at_compare_r;
  logic [COLLARS-1:0] compare_failing_r;  // the read at compare fails
  logic [COLLARS-1:0] rule_pause;

  always_comb begin
    for (int k = 0; k < COLLARS; k++) begin
      rule_pause[k] = !latency2[k] && at_compare_r[k] && col_rec_valid[k] && !col_take[k];
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < COLLARS; k++) begin
      if (!rst_n) begin
        at_compare_r[k] <= 1'b0;
      end else begin
        at_compare_r[k] <= (read[k] && !latency2[k]) || rule_pause[k];
      end
      if (read[k]) compare_failing_r[k] <= failing[k];
    end
  end

  // RECORD CHECK
  // The record of a push is on the arbiter's output one cycle after the take.
  logic check_r;
  logic [SLOT_W-1:0] check_slot_r;
  logic [ROW_MAX_W-1:0] check_row_r;
  logic [DATA_MAX_W-1:0] check_bits_r;
  logic [IO_W-1:0] first_io;
  logic [IO_W-1:0] last_io;
  logic more;
  int unsigned ones;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_r <= 1'b0;
    end else begin
      check_r <= push;
    end
    for (int k = 0; k < COLLARS; k++) begin
      if (col_take[k]) begin
        check_slot_r <= SLOTS[k];
        check_row_r <= queue_row_r[k][0];
        check_bits_r <= queue_bits_r[k][0];
      end
    end
  end

  always_comb begin
    first_io = '0;
    last_io = '0;
    ones = 0;
    for (int b = DATA_MAX_W - 1; b >= 0; b--) begin
      if (check_bits_r[b]) first_io = IO_W'(b);
    end
    for (int b = 0; b < DATA_MAX_W; b++) begin
      if (check_bits_r[b]) begin
        last_io = IO_W'(b);
        ones++;
      end
    end
    more = ones > 2;
  end

  // FIFO ORDER
  // Records leave the FIFO as they were pushed.
  localparam int unsigned STORE_DEPTH = FIFO_DEPTH + 1;

  logic [1:0] stored_r;
  record_t [STORE_DEPTH-1:0] store_r;
  logic pop;

  assign pop = i_pop && head_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stored_r <= '0;
    end else begin
      stored_r <= stored_r + 2'(check_r) - 2'(pop);
      for (int e = 0; e < STORE_DEPTH; e++) begin
        if (pop) store_r[e] <= (e + 1 < STORE_DEPTH) ? store_r[e+1] : '0;
        if (check_r && e == int'(stored_r) - int'(pop)) store_r[e] <= record;
      end
    end
  end

  // REACHED STATES
  // The cover run must reach each of these, so that the proof cannot pass for want of traffic.
  logic late_record_r;  // a record of collar 1 taken at latency 2
  logic held_r;  // collar 0 held in the last cycle
  logic reset_held_r;  // a reset came while collar 0 held

  always_ff @(posedge clk) begin
    held_r <= col_hold[0];
    if (!rst_n) begin
      late_record_r <= 1'b0;
    end else if (col_take[1] && latency2[1]) begin
      late_record_r <= 1'b1;
    end
    if (!started_r) begin
      reset_held_r <= 1'b0;
    end else if (!i_rst_n && held_r) begin
      reset_held_r <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (started_r) begin
      c_latency1_held : cover (held_r && col_take[0] && col_rec_valid[1]);
      c_latency2_stuck : cover (latency2[1] && g_col[1].u_col.compare_stuck);
      c_latency2_inside : cover (latency2[2] && col_hold[2] && inside_r[2] && col_rec_valid[2]);
      c_all_pending : cover (&col_rec_valid && !fifo_ready && fifo_count == 4'(FIFO_DEPTH));
      c_latency_change : cover (late_record_r && col_take[1] && !latency2[1]);
      c_drained : cover (late_record_r && quiet && quiet_run_r == 3'(QUIET_CYCLES - 1));
      c_latency1_passing_held : cover (col_hold[0] && at_compare_r[0] && !compare_failing_r[0]);
      c_latency1_mode_held : cover (!latency2[2] && col_hold[2] && !compare_failing_r[2] &&
                                    i_op.valid && !i_op.write);
      c_reset_after_hold : cover (reset_held_r && col_take[0] && fifo_count != '0);
    end
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (started_r) begin
      a_push_room : assert (!push || fifo_ready);
      a_fifo_in_range : assert (int'(u_fifo.count_r) + int'(u_fifo.write_r) <= FIFO_DEPTH);
      a_write_lands : assert (!u_fifo.write_r || int'(u_fifo.count_r) < FIFO_DEPTH);
      a_store_bound : assert (int'(stored_r) + int'(check_r) - int'(pop) <= STORE_DEPTH);
      if (pop) begin
        a_pop_stored : assert (stored_r != '0);
        a_head : assert (head == store_r[0]);
      end
      if (check_r) begin
        a_slot : assert (record.slot == check_slot_r);
        a_row : assert (record.fault.row == ROW_W'(check_row_r));
        a_first_io : assert (record.fault.first_io == first_io);
        a_last_io : assert (record.fault.last_io == last_io);
        a_more : assert (record.fault.more == more);
      end
    end
  end

  for (genvar k = 0; k < COLLARS; k++) begin : g_check
    always_ff @(posedge clk) begin
      if (started_r) begin
        a_issue_once : assert (mem_ce[k] == (participates[k] && !hold));
        if (mem_ce[k]) begin
          a_issue_address : assert (mem_addr[k] == i_op.addr);
          a_issue_write : assert (mem_we[k] == i_op.write);
        end
        if (!latency2[k]) begin
          a_latency1_hold : assert (col_hold[k] == rule_pause[k]);
        end
        a_record_has_read : assert (!col_take[k] || queued_r[k] != '0);
        a_queue_bound : assert (int'(queued_r[k]) + int'(failing[k]) - int'(col_take[k]) <=
                                QUEUE_DEPTH);
        if (quiet && quiet_run_r == 3'(QUIET_CYCLES - 1)) begin
          a_none_left : assert (queued_r[k] == '0);
        end
      end
    end
  end

endmodule
