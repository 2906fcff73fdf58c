// Tags of the failing reads of three small collars through the hold and the arbiter.
module fbm_tag_harness
  import shk_pkg::*;
  import hold_formal_pkg::*;
(
  input logic clk,
  input logic i_rst_n,  // a reset at any time after the first cycle
  input mem_op_t i_op,
  input fbm_tag_t i_tag,  // element, operation and column of the operation on the bus
  input logic [2:0][MEM_DATA_W-1:0] i_pattern,  // failing bits of a read issued now
  input logic [MEM_DATA_W-1:0] i_upper,  // macro outputs above the memory's width
  input logic i_ready,  // the FIFO has room
  input logic i_room,  // the entry register has room
  input scan_ctl_t i_scan_ctl,
  input logic [2:0] i_cfg_sel,
  input logic [2:0] i_cfg_si
);

  // The tag pipeline finds the collars built for latency 2 in the table.
  function automatic mem_table_t harness_table();
    mem_table_t table_out;
    for (int m = 0; m < NUM_MEMS; m++) begin
      table_out[m] = '{row_bits: 4'd1, col_bits: 2'd0, width: 7'd1, max_read_latency: 2'd1};
    end
    for (int k = 0; k < COLLARS; k++) table_out[SLOTS[k]] = CFGS[k];
    return table_out;
  endfunction

  localparam mem_table_t TABLE = harness_table();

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
  logic [MEMS_PER_CTRL-1:0] latency2_slot;
  fbm_tag_t [MEMS_PER_CTRL-1:0] rec_tag;
  logic [MEMS_PER_CTRL-1:0] take;
  record_t record;
  logic push;
  logic record_pending;
  fbm_entry_t entry;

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
      .o_latency2(latency2[k]),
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

    assign col_take[k] = take[SLOTS[k]];
  end

  always_comb begin
    rec_valid = '0;
    rec = '0;
    latency2_slot = '0;
    for (int k = 0; k < COLLARS; k++) begin
      rec_valid[SLOTS[k]] = col_rec_valid[k];
      rec[SLOTS[k]] = col_rec[k];
      latency2_slot[SLOTS[k]] = latency2[k];
    end
  end

  shk_mbc_tag #(
    .CTRL(0),
    .MEM_TABLE(TABLE)
  ) u_tag (
    .clk(clk),
    .i_rst_n(rst_n),
    .i_issue_read(i_op.valid && !i_op.write && !hold),
    .i_bus_tag(i_tag),
    .i_col_latency2(latency2_slot),
    .i_rec_valid(rec_valid),
    .i_rec_take(take),
    .o_rec_tag(rec_tag)
  );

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
    .i_record_ready(i_ready),
    .i_room(i_room),
    .i_rec_tag(rec_tag),
    .o_entry(entry)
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
  // with its tag, and an operation comes only once busy has been high for a cycle. The setup
  // network writes a collar's configuration only once the controller has finished its run.
  logic hold_r;
  logic busy_r;
  mem_op_t op_r;
  fbm_tag_t tag_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_r <= 1'b0;
      busy_r <= 1'b0;
    end else begin
      hold_r <= hold;
      busy_r <= i_op.busy;
    end
    op_r <= i_op;
    tag_r <= i_tag;
  end

  always_comb begin
    if (hold_r) assume (i_op == op_r && i_tag == tag_r);
    if (i_op.valid) assume (i_op.busy && busy_r);
    assume (int'(i_scan_ctl.capture) + int'(i_scan_ctl.shift) + int'(i_scan_ctl.update) <= 1);
    if (|i_cfg_sel && |i_scan_ctl) begin
      assume (!i_op.busy && quiet && quiet_run_r == 3'(QUIET_CYCLES));
    end
    assume (i_tag.column[COL_W-1:1] == '0);
  end

  // MACROS AND FAILING READS
  // Read data for a read in cycle t appears from t + L and holds until the next read's data.
  // A failing read is queued for its collar with its row, failing bits and tag.
  typedef struct packed {
    fbm_tag_t tag;
    logic [ROW_MAX_W-1:0] row;
    logic [DATA_MAX_W-1:0] bits;
  } read_t;

  logic [COLLARS-1:0] read;
  logic [COLLARS-1:0] failing;
  logic [COLLARS-1:0][DATA_MAX_W-1:0] fail_bits;
  logic [COLLARS-1:0][ROW_MAX_W-1:0] read_row;
  logic [COLLARS-1:0][DATA_MAX_W-1:0] read_word;
  logic [COLLARS-1:0] inside_r;
  logic [COLLARS-1:0][DATA_MAX_W-1:0] inside_word_r;
  logic [COLLARS-1:0][DATA_MAX_W-1:0] macro_out_r;
  logic [COLLARS-1:0][QUEUE_W-1:0] queued_r;
  read_t [COLLARS-1:0][QUEUE_DEPTH-1:0] queue_r;

  always_comb begin
    for (int k = 0; k < COLLARS; k++) begin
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
            queue_r[k][e] <= (e + 1 < QUEUE_DEPTH) ? queue_r[k][e+1] : '0;
          end
          if (failing[k] && e == int'(queued_r[k]) - int'(col_take[k])) begin
            queue_r[k][e] <= '{tag: i_tag, row: read_row[k], bits: fail_bits[k]};
          end
        end
      end
    end
  end

  // ENTRY CHECK
  // The arbiter shows the read of a take one cycle later, with the tags of that read.
  logic check_r;
  fbm_entry_t check_entry_r;
  logic late_tag_r;  // a latency-2 read of collar 1 was taken

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_r <= 1'b0;
      late_tag_r <= 1'b0;
    end else begin
      check_r <= push;
      late_tag_r <= late_tag_r || (col_take[1] && latency2[1]);
    end
    check_entry_r <= '0;
    for (int k = 0; k < COLLARS; k++) begin
      if (col_take[k]) begin
        check_entry_r.slot <= SLOTS[k];
        check_entry_r.element <= queue_r[k][0].tag.element;
        check_entry_r.op_index <= queue_r[k][0].tag.op_index;
        check_entry_r.column <= queue_r[k][0].tag.column;
        check_entry_r.row <= ROW_W'(queue_r[k][0].row);
        check_entry_r.bits <= MEM_DATA_W'(queue_r[k][0].bits);
      end
    end
  end

  // REACHED STATES
  always_ff @(posedge clk) begin
    if (started_r) begin
      c_latency2_held : cover (latency2[2] && g_col[2].u_col.compare_stuck && !i_room);
      c_latency2_inside : cover (latency2[1] && col_hold[1] && inside_r[1] && col_rec_valid[1]);
      c_latency1_held : cover (col_hold[0] && !i_room && i_ready);
      c_latency1_read_past_record : cover (col_rec_valid[0] && !col_take[0] && read[0] &&
                                           queued_r[0] == QUEUE_W'(1));
      c_tag_change : cover (late_tag_r && check_r && entry.slot == 3'd1 && entry.element != '0);
    end
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (started_r) begin
      a_take_room : assert (!push || (i_room && i_ready));
      if (check_r) begin
        a_pending : assert (record_pending);
        a_entry : assert (entry == check_entry_r);
      end
    end
  end

  for (genvar k = 0; k < COLLARS; k++) begin : g_check
    always_ff @(posedge clk) begin
      if (started_r) begin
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
