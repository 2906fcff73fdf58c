// Entries of three controllers through the fail-bitmap unit to the pins or the writer.
module fbm_harness
  import shk_pkg::*;
(
  input logic clk,
  input logic [NUM_CTRLS-1:0] i_take,  // a controller moves a failing read into its FIFO
  input fbm_entry_t [NUM_CTRLS-1:0] i_entry,  // the read of the last cycle's take
  input logic [NUM_CTRLS-1:0] i_diagnose,
  input logic i_target,
  input logic [1:0] i_limit,
  input logic i_mem_ready,
  input logic i_mem_pending
);

  localparam int unsigned EXPECT_DEPTH = 2;
  localparam int unsigned EXPECT_W = 2;
  localparam int unsigned ROOM_BOUND = 23;
  localparam int unsigned WATCHED = 0;  // the controller whose entries are checked in full

  // Each controller has one-bit memories with one row bit, so that its entry register is
  // small. The entries the harness offers have the zero fields of such a controller.
  function automatic mem_table_t harness_table();
    mem_table_t table_out;
    for (int m = 0; m < NUM_MEMS; m++) begin
      table_out[m] = '{row_bits: 4'd1, col_bits: 2'd1, width: 7'd2, max_read_latency: 2'd1};
    end
    return table_out;
  endfunction

  localparam mem_table_t TABLE = harness_table();

  // DESIGN
  logic started_r;
  logic rst_n;
  logic [NUM_CTRLS-1:0] entry_valid_r;
  fbm_entry_t [NUM_CTRLS-1:0] entry_r;
  logic [NUM_CTRLS-1:0] room;
  logic [NUM_CTRLS-1:0] busy;
  logic pin_select;
  bus_word_t pin_word;
  fbm_entry_t mem_entry;
  logic mem_valid;
  logic empty;

  initial started_r = 1'b0;

  always_ff @(posedge clk) begin
    started_r <= 1'b1;
  end

  assign rst_n = started_r;

  // UNIT CONFIGURATION
  // The configuration is shifted in once after reset, and no read is taken before that.
  localparam int unsigned CFG_STEPS = FBM_CFG_W + 1;

  logic [4:0] cfg_step_r;
  logic cfg_phase;
  fbm_cfg_t cfg_value;
  fbm_cfg_t cfg_held_r;
  fbm_cfg_t cfg_r;  // the value written, once the phase ends
  scan_ctl_t scan_ctl;

  always_ff @(posedge clk) begin
    cfg_held_r <= cfg_value;
    if (cfg_step_r == 5'(FBM_CFG_W)) cfg_r <= cfg_value;
    if (!rst_n) begin
      cfg_step_r <= '0;
    end else if (cfg_phase) begin
      cfg_step_r <= cfg_step_r + 1'b1;
    end
  end

  assign cfg_phase = cfg_step_r != 5'(CFG_STEPS);
  assign cfg_value = '{limit: FBM_COUNT_W'(i_limit), target: i_target, diagnose: i_diagnose};
  assign scan_ctl = '{
    capture: 1'b0,
    shift: cfg_phase && cfg_step_r < 5'(FBM_CFG_W),
    update: cfg_phase && cfg_step_r == 5'(FBM_CFG_W)
  };

  // READS OF THE CONTROLLERS
  // A take needs the room bit, and its read arrives in the next cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_r <= '0;
    end else begin
      entry_valid_r <= i_take;
    end
    entry_r <= i_entry;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  shk_fbm #(
    .MEM_TABLE(TABLE)
  ) u_fbm (
    .clk(clk),
    .i_rst_n(rst_n),
    .i_scan_ctl(scan_ctl),
    .i_cfg_sel(cfg_phase),
    .i_cfg_si(cfg_value[cfg_step_r[$clog2(FBM_CFG_W)-1:0]]),
    .o_cfg_so(),
    .i_status_sel(1'b0),
    .i_status_si(1'b0),
    .o_status_so(),
    .i_entry(entry_r),
    .i_entry_valid(entry_valid_r),
    .i_take(i_take),
    .o_room(room),
    .o_busy(busy),
    .o_pin_select(pin_select),
    .o_pin_word(pin_word),
    .o_mem_entry(mem_entry),
    .o_mem_valid(mem_valid),
    .i_mem_ready(i_mem_ready),
    .i_mem_pending(i_mem_pending),
    .o_empty(empty)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    if (cfg_phase) assume (i_take == '0);
    if (cfg_phase && cfg_step_r != '0) assume (cfg_value == cfg_held_r);
    for (int c = 0; c < NUM_CTRLS; c++) begin
      if (i_take[c]) assume (room[c]);
      assume (i_entry[c].sync == '0 && i_entry[c].ctrl == '0 && i_entry[c].zero == '0);
      assume (i_entry[c].bits[MEM_DATA_W-1:2] == '0 && i_entry[c].row[ROW_W-1:1] == '0);
      assume (i_entry[c].column[COL_W-1:1] == '0);
    end
  end

  // LIMIT
  // The harness counts the reads of diagnosed controllers and gives the remaining entries below
  // the limit to the lower controller numbers.
  logic [2:0] counted_r;  // entries below the limit so far, up to the largest limit
  logic [NUM_CTRLS-1:0] arriving;
  logic [NUM_CTRLS-1:0] accepted;

  assign arriving = entry_valid_r & cfg_r.diagnose;

  always_comb begin
    int unsigned given;
    given = 0;
    for (int c = 0; c < NUM_CTRLS; c++) begin
      accepted[c] = arriving[c] &&
          (cfg_r.limit == '0 || int'(counted_r) + given < int'(cfg_r.limit));
      given += int'(accepted[c]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cfg_phase) begin
      counted_r <= '0;
    end else if (counted_r < 3'd4) begin
      counted_r <= counted_r + 3'(accepted[0]) + 3'(accepted[1]) + 3'(accepted[2]);
    end
  end

  // EXPECTED ENTRIES
  // Each controller's entries leave in the order of its reads. The watched controller's entries
  // are compared in full, and the others are counted.
  // Only the fields that the offered entries can vary are kept.
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [FBM_ELEMENT_W-1:0] element;
    logic [FBM_OP_W-1:0] op_index;
    logic row;
    logic column;
    logic [1:0] bits;
  } kept_t;

  function automatic fbm_entry_t unpack(input kept_t kept);
    unpack = '0;
    unpack.sync = FBM_SYNC;
    unpack.ctrl = FBM_CTRL_W'(WATCHED);
    unpack.slot = kept.slot;
    unpack.element = kept.element;
    unpack.op_index = kept.op_index;
    unpack.row = ROW_W'(kept.row);
    unpack.column = COL_W'(kept.column);
    unpack.bits = MEM_DATA_W'(kept.bits);
  endfunction

  logic [EXPECT_W-1:0] expected_r;
  kept_t [EXPECT_DEPTH-1:0] expect_r;
  kept_t arriving_entry;
  fbm_entry_t expected_head;
  logic [NUM_CTRLS-1:0] leave;
  logic [NUM_CTRLS-1:0][EXPECT_W-1:0] inside_r;  // accepted and not yet left
  logic [2:0] pin_index_r;
  logic [1:0] pin_owner_r;
  logic [1:0] pin_owner;

  assign arriving_entry = '{
    slot: entry_r[WATCHED].slot,
    element: entry_r[WATCHED].element,
    op_index: entry_r[WATCHED].op_index,
    row: entry_r[WATCHED].row[0],
    column: entry_r[WATCHED].column[0],
    bits: entry_r[WATCHED].bits[1:0]
  };
  assign expected_head = unpack(expect_r[0]);

  assign pin_owner = (pin_index_r == '0) ? pin_word.data[13:12] : pin_owner_r;

  always_comb begin
    for (int c = 0; c < NUM_CTRLS; c++) begin
      leave[c] = (pin_word.valid && pin_owner == 2'(c) && pin_index_r == 3'd7) ||
          (mem_valid && i_mem_ready && mem_entry.ctrl == 2'(c));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_r <= '0;
      inside_r <= '0;
      pin_index_r <= '0;
      pin_owner_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTRLS; c++) begin
        inside_r[c] <= inside_r[c] + EXPECT_W'(accepted[c]) - EXPECT_W'(leave[c]);
      end
      expected_r <= expected_r + EXPECT_W'(accepted[WATCHED]) - EXPECT_W'(leave[WATCHED]);
      for (int e = 0; e < EXPECT_DEPTH; e++) begin
        if (leave[WATCHED]) expect_r[e] <= (e + 1 < EXPECT_DEPTH) ? expect_r[e+1] : '0;
        if (accepted[WATCHED] && e == int'(expected_r) - int'(leave[WATCHED])) begin
          expect_r[e] <= arriving_entry;
        end
      end
      if (pin_word.valid) begin
        pin_index_r <= pin_index_r + 1'b1;
        pin_owner_r <= pin_owner;
      end
    end
  end

  // ROOM BOUND
  // With every entry on the pins, each room bit stays low for a bounded number of cycles.
  logic [NUM_CTRLS-1:0][4:0] room_low_r;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CTRLS; c++) begin
      if (!rst_n || room[c]) begin
        room_low_r[c] <= '0;
      end else if (room_low_r[c] != 5'(ROOM_BOUND + 1)) begin
        room_low_r[c] <= room_low_r[c] + 1'b1;
      end
    end
  end

  // REACHED STATES
  always_ff @(posedge clk) begin
    if (started_r) begin
      c_watched_on_pins : cover (leave[WATCHED] && pin_word.valid && accepted[WATCHED]);
      c_watched_to_memory : cover (leave[WATCHED] && mem_valid && !i_take[WATCHED]);
      c_three_waiting : cover (&busy && !cfg_r.target && pin_word.valid);
      c_limit_in_take : cover (cfg_r.limit == 16'd2 && counted_r == '0 && &arriving &&
                               accepted == 3'b011);
      c_room_long : cover (!cfg_r.target && room_low_r[WATCHED] == 5'(ROOM_BOUND - 8));
    end
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (started_r) begin
      if (pin_word.valid && pin_owner == 2'(WATCHED)) begin
        a_pin_word : assert (pin_word.data == expected_head[BUS_WIDTH*pin_index_r+:BUS_WIDTH]);
      end
      if (mem_valid && mem_entry.ctrl == 2'(WATCHED)) begin
        a_memory_entry : assert (mem_entry == expected_head);
      end
      a_pin_sync : assert (!pin_word.valid || pin_index_r != '0 ||
                           pin_word.data[FBM_SYNC_W-1:0] == FBM_SYNC);
      a_empty : assert (!empty || inside_r == '0);
      a_pins_only : assert (!(pin_word.valid && mem_valid));
    end
  end

  for (genvar c = 0; c < NUM_CTRLS; c++) begin : g_check
    always_ff @(posedge clk) begin
      if (started_r) begin
        a_leave_inside : assert (!leave[c] || inside_r[c] != '0);
        a_inside_bound : assert (int'(inside_r[c]) + int'(accepted[c]) - int'(leave[c]) <= 2);
        a_busy_inside : assert (busy[c] || inside_r[c] == '0);
        if (!cfg_r.target && !cfg_phase) begin
          a_room_bound : assert (room_low_r[c] <= 5'(ROOM_BOUND));
        end
      end
    end
  end

endmodule
