// Fail-bitmap upload with one entry register per controller and a round-robin serializer.
module shk_fbm
  import shk_pkg::*;
#(
  parameter mem_table_t MEM_TABLE = MEM_TABLE_DEFAULT
) (
  input  logic clk,
  input  logic i_rst_n,

  // setup network
  input  scan_ctl_t i_scan_ctl,
  input  logic i_cfg_sel,
  input  logic i_cfg_si,
  output logic o_cfg_so,
  input  logic i_status_sel,
  input  logic i_status_si,
  output logic o_status_so,

  // controllers
  // verilator lint_off UNUSEDSIGNAL
  input  fbm_entry_t [NUM_CTRLS-1:0] i_entry,  // fields above the controller's widths are 0
  // verilator lint_on UNUSEDSIGNAL
  input  logic [NUM_CTRLS-1:0] i_entry_valid,  // the read taken in the last cycle
  input  logic [NUM_CTRLS-1:0] i_take,
  output logic [NUM_CTRLS-1:0] o_room,
  output logic [NUM_CTRLS-1:0] o_busy,

  // pin pair 0
  output logic o_pin_select,
  output bus_word_t o_pin_word,

  // diagnosis writer
  output fbm_entry_t o_mem_entry,
  output logic o_mem_valid,
  input  logic i_mem_ready,
  input  logic i_mem_pending,
  output logic o_empty
);

  localparam int unsigned OWNER_W = $clog2(NUM_CTRLS);
  localparam int unsigned WORD_W = $clog2(FBM_PIN_WORDS);
  localparam logic [WORD_W-1:0] LAST_WORD = WORD_W'(FBM_PIN_WORDS - 1);

  // An entry on the pins frees its register this many words before its last one, in time for
  // the next read taken to load it.
  localparam logic [WORD_W-1:0] EARLY_WORD = WORD_W'(FBM_PIN_WORDS - 3);

  function automatic int unsigned ctrl_width(input int unsigned ctrl);
    int unsigned result = 1;
    for (int j = 0; j < MEMS_PER_CTRL; j++) begin
      if (int'(MEM_TABLE[ctrl*MEMS_PER_CTRL+j].width) > result) begin
        result = int'(MEM_TABLE[ctrl*MEMS_PER_CTRL+j].width);
      end
    end
    return result;
  endfunction

  function automatic int unsigned ctrl_row_bits(input int unsigned ctrl);
    int unsigned result = 1;
    for (int j = 0; j < MEMS_PER_CTRL; j++) begin
      if (int'(MEM_TABLE[ctrl*MEMS_PER_CTRL+j].row_bits) > result) begin
        result = int'(MEM_TABLE[ctrl*MEMS_PER_CTRL+j].row_bits);
      end
    end
    return result;
  endfunction

  function automatic int unsigned ctrl_col_bits(input int unsigned ctrl);
    return int'(MEM_TABLE[ctrl*MEMS_PER_CTRL].col_bits) > 0 ?
        int'(MEM_TABLE[ctrl*MEMS_PER_CTRL].col_bits) : 1;
  endfunction

  function automatic logic [FBM_COUNT_W-1:0] add_saturating(input logic [FBM_COUNT_W-1:0] count,
                                                            input logic [1:0] increment);
    logic [FBM_COUNT_W:0] sum;
    sum = {1'b0, count} + (FBM_COUNT_W + 1)'(increment);
    return sum[FBM_COUNT_W] ? '1 : sum[FBM_COUNT_W-1:0];
  endfunction

  // Controller offset places after the owner, counted round
  function automatic logic [OWNER_W-1:0] next_owner(input logic [OWNER_W-1:0] owner,
                                                     input int unsigned offset);
    int unsigned position;
    position = int'(owner) + offset;
    return OWNER_W'(position >= NUM_CTRLS ? position - NUM_CTRLS : position);
  endfunction

  function automatic logic [1:0] ones(input logic [NUM_CTRLS-1:0] value);
    logic [1:0] result = '0;
    for (int c = 0; c < NUM_CTRLS; c++) result = result + 2'(value[c]);
    return result;
  endfunction

  // CONFIGURATION SEGMENT
  logic [FBM_CFG_W-1:0] cfg_value;
  fbm_cfg_t cfg;
  logic cfg_written;
  logic no_limit;

  shk_cfg_seg #(
    .WIDTH(FBM_CFG_W),
    .RESET('0),
    .RO_MASK('0)
  ) u_cfg_seg (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_scan_ctl(i_scan_ctl),
    .i_sel(i_cfg_sel),
    .i_si(i_cfg_si),
    .o_so(o_cfg_so),
    .i_ro_value('0),
    .o_value(cfg_value),
    .o_written(cfg_written)
  );

  assign cfg = fbm_cfg_t'(cfg_value);
  assign no_limit = cfg.limit == '0;

  // STATE
  logic [NUM_CTRLS-1:0] entry_valid_r;
  logic [NUM_CTRLS-1:0] room_r;
  logic [NUM_CTRLS-1:0] flight_r;  // taken by the writer, response not yet in
  logic [FBM_COUNT_W-1:0] run_count_r;  // entries below the limit in this diagnosis run
  logic [FBM_COUNT_W-1:0] uploaded_r;
  logic [FBM_COUNT_W-1:0] dropped_r;
  logic send_r;
  logic [OWNER_W-1:0] owner_r;
  logic [WORD_W-1:0] word_r;
  logic to_memory_r;

  fbm_entry_t [NUM_CTRLS-1:0] entry;
  logic [NUM_CTRLS-1:0] arriving;
  logic [NUM_CTRLS-1:0] below;
  logic [NUM_CTRLS-1:0] accepted;
  logic [NUM_CTRLS-1:0] past;
  logic [NUM_CTRLS-1:0] load;
  logic [NUM_CTRLS-1:0] lost;
  logic [NUM_CTRLS-1:0] release_now;
  logic [NUM_CTRLS-1:0] early;
  logic [NUM_CTRLS-1:0] candidate;
  logic [FBM_COUNT_W-1:0] remaining;
  logic [FBM_COUNT_W-1:0] run_count_nxt;
  logic past_limit_nxt;
  logic finish;
  logic start;
  logic [OWNER_W-1:0] chosen;
  fbm_entry_t selected;

  // LIMIT
  // Reads taken in the same cycle get the entries left below the limit in controller order.
  assign arriving = i_entry_valid & cfg.diagnose;
  assign remaining = (cfg.limit > run_count_r) ? (cfg.limit - run_count_r) : '0;

  always_comb begin
    logic [1:0] rank;
    rank = '0;
    for (int c = 0; c < NUM_CTRLS; c++) begin
      below[c] = no_limit || (remaining > FBM_COUNT_W'(rank));
      rank = rank + 2'(arriving[c]);
    end
  end

  assign accepted = arriving & below;
  assign past = arriving & ~below;
  assign run_count_nxt = no_limit ? run_count_r : run_count_r + FBM_COUNT_W'(ones(accepted));
  assign past_limit_nxt = !no_limit && (run_count_nxt >= cfg.limit);

  // ENTRY REGISTERS
  // A register is always free when its read arrives, unless the configuration changed under a
  // run. Such a read is counted as dropped rather than overwrite a waiting entry.
  assign load = accepted & (~entry_valid_r | release_now);
  assign lost = accepted & ~load;

  for (genvar c = 0; c < NUM_CTRLS; c++) begin : g_entry
    localparam int unsigned WIDTH = ctrl_width(c);
    localparam int unsigned ROW_BITS = ctrl_row_bits(c);
    localparam int unsigned COL_BITS = ctrl_col_bits(c);

    logic [SLOT_W-1:0] slot_r;
    logic [FBM_ELEMENT_W-1:0] element_r;
    logic [FBM_OP_W-1:0] op_index_r;
    logic [ROW_BITS-1:0] row_r;
    logic [COL_BITS-1:0] column_r;
    logic [WIDTH-1:0] bits_r;

    always_ff @(posedge clk) begin
      if (load[c]) begin
        slot_r <= i_entry[c].slot;
        element_r <= i_entry[c].element;
        op_index_r <= i_entry[c].op_index;
        row_r <= i_entry[c].row[ROW_BITS-1:0];
        column_r <= i_entry[c].column[COL_BITS-1:0];
        bits_r <= i_entry[c].bits[WIDTH-1:0];
      end
    end

    assign entry[c] = '{
      bits: MEM_DATA_W'(bits_r),
      zero: '0,
      column: COL_W'(column_r),
      row: ROW_W'(row_r),
      op_index: op_index_r,
      element: element_r,
      slot: slot_r,
      ctrl: FBM_CTRL_W'(c),
      sync: FBM_SYNC
    };
  end

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      entry_valid_r <= '0;
    end else begin
      entry_valid_r <= load | (entry_valid_r & ~release_now);
    end
  end

  // ROOM
  // The arbiter's take waits for this flop, so the hold path gains one gate. It is set when the
  // register will be free for a read taken in the next cycle, or when that read needs none.
  for (genvar c = 0; c < NUM_CTRLS; c++) begin : g_room
    assign early[c] = send_r && !to_memory_r && (owner_r == OWNER_W'(c)) && (word_r >= EARLY_WORD);
  end

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      room_r <= '1;
    end else begin
      room_r <= ~cfg.diagnose | {NUM_CTRLS{past_limit_nxt}} |
          (~i_take & ~i_entry_valid & (~entry_valid_r | release_now | early));
    end
  end

  assign o_room = room_r;

  // SERIALIZER
  // One whole entry at a time. A read arriving in this cycle may be chosen at once, because its
  // first word goes out in the next cycle.
  assign finish = send_r && (to_memory_r ? i_mem_ready : (word_r == LAST_WORD));
  assign candidate = (entry_valid_r & ~release_now) | load;
  assign start = (!send_r || finish) && (candidate != '0);

  always_comb begin
    release_now = '0;
    if (finish) begin
      release_now[owner_r] = 1'b1;
    end
  end

  always_comb begin
    logic found;
    logic [OWNER_W-1:0] index;
    found = 1'b0;
    chosen = owner_r;
    for (int offset = 1; offset <= NUM_CTRLS; offset++) begin
      index = next_owner(owner_r, offset);
      if (!found && candidate[index]) begin
        found = 1'b1;
        chosen = index;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      send_r <= 1'b0;
      owner_r <= OWNER_W'(NUM_CTRLS - 1);
      word_r <= '0;
      to_memory_r <= 1'b0;
    end else if (start) begin
      send_r <= 1'b1;
      owner_r <= chosen;
      word_r <= '0;
      to_memory_r <= cfg.target;
    end else if (finish) begin
      send_r <= 1'b0;
    end else if (send_r && !to_memory_r) begin
      word_r <= word_r + 1'b1;
    end
  end

  assign selected = entry[owner_r];

  // PINS AND WRITER
  assign o_pin_select = (!cfg.target && (cfg.diagnose != '0)) || (send_r && !to_memory_r);
  assign o_pin_word.valid = send_r && !to_memory_r;
  assign o_pin_word.data = o_pin_word.valid ? selected[BUS_WIDTH*word_r+:BUS_WIDTH] : '0;

  assign o_mem_entry = selected;
  assign o_mem_valid = send_r && to_memory_r;

  // END OF A RUN
  // With one write in flight at a time, the writer's pending flag belongs to the last entry it
  // took, and the flag of a dropped entry never rises.
  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
    end else begin
      flight_r <= (release_now & {NUM_CTRLS{to_memory_r}}) | (flight_r & {NUM_CTRLS{i_mem_pending}});
    end
  end

  assign o_busy = entry_valid_r | flight_r;

  // COUNTS
  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      run_count_r <= '0;
      uploaded_r <= '0;
      dropped_r <= '0;
    end else if (cfg_written) begin
      run_count_r <= '0;
      uploaded_r <= '0;
      dropped_r <= '0;
    end else begin
      run_count_r <= run_count_nxt;
      uploaded_r <= add_saturating(uploaded_r, {1'b0, finish});
      dropped_r <= add_saturating(dropped_r, ones(past | lost));
    end
  end

  assign o_empty = (entry_valid_r == '0) && (arriving == '0);

  // STATUS SEGMENT
  fbm_status_t status;

  assign status = '{dropped: dropped_r, uploaded: uploaded_r, empty: o_empty};

  shk_cfg_status #(
    .WIDTH(FBM_STATUS_W),
    .CMD_MASK('0)
  ) u_status_seg (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_scan_ctl(i_scan_ctl),
    .i_sel(i_status_sel),
    .i_si(i_status_si),
    .o_so(o_status_so),
    .i_value(status),
    // verilator lint_off PINCONNECTEMPTY
    .o_captured(),
    .o_command()
    // verilator lint_on PINCONNECTEMPTY
  );

  // ASSERTIONS
  a_take_with_room : assert property (@(posedge clk) disable iff (!i_rst_n)
    (i_take & ~o_room) == '0);

  a_arrival_after_take : assert property (@(posedge clk) disable iff (!i_rst_n)
    $past(i_rst_n) |-> i_entry_valid == $past(i_take));

  a_no_entry_lost : assert property (@(posedge clk) disable iff (!i_rst_n)
    $past(i_rst_n) && $stable(cfg_value) && $past($stable(cfg_value)) |-> lost == '0);

  a_sending_valid : assert property (@(posedge clk) disable iff (!i_rst_n)
    send_r |-> entry_valid_r[owner_r]);

  a_words_consecutive : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && send_r && !to_memory_r && (word_r != LAST_WORD)
    |=> send_r && !to_memory_r && (owner_r == $past(owner_r)) && (word_r == $past(word_r) + 1'b1));

  a_words_from_zero : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && start |=> (word_r == '0) && entry_valid_r[owner_r]);

  a_entry_stable : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && send_r && !finish |=> send_r && $stable(owner_r) && $stable(selected));

  a_writer_offer_held : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && o_mem_valid && !i_mem_ready |=> o_mem_valid && $stable(o_mem_entry));

  a_pins_quiet_between : assert property (@(posedge clk) disable iff (!i_rst_n)
    !o_pin_word.valid |-> o_pin_word.data == '0);

  a_sync_sent : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_pin_word.valid && (word_r == '0) |-> o_pin_word.data[FBM_SYNC_W-1:0] == FBM_SYNC);

  // The count runs on past a lower limit shifted in later, so only its growth is checked.
  a_count_within_limit : assert property (@(posedge clk) disable iff (!i_rst_n)
    (run_count_nxt != run_count_r) |-> run_count_nxt <= cfg.limit);

  for (genvar c = 0; c < NUM_CTRLS; c++) begin : g_assert
    // On the pins the round-robin order passes each register within two other entries.
    a_room_bound : assert property (@(posedge clk) disable iff (!i_rst_n || cfg.target ||
                                                               to_memory_r || cfg_written)
      $past(i_rst_n) && i_rst_n && $fell(o_room[c]) |-> ##[1:23] o_room[c]);

    a_room_past_limit : assert property (@(posedge clk) disable iff (!i_rst_n)
      $past(i_rst_n) && i_rst_n && past_limit_nxt && $stable(cfg_value) |=> o_room[c]);
  end

endmodule
