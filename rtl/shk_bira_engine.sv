// Redundancy-analysis engine for the eight memory slots of one controller.
module shk_bira_engine
  import shk_pkg::*;
(
  input  logic clk,
  input  logic i_rst_n,

  // test start
  input  logic i_start,
  input  logic [MEMS_PER_CTRL-1:0] i_start_slots,
  input  repair_t [MEMS_PER_CTRL-1:0] i_shadow,

  // records
  input  record_t i_record,
  input  logic i_record_valid,
  output logic o_record_ready,

  // results
  output logic o_busy,
  output logic [MEMS_PER_CTRL-1:0][1:0] o_status,
  output logic [MEMS_PER_CTRL-1:0] o_changed,
  input  logic [MEMS_PER_CTRL-1:0] i_clear_changed,
  input  logic [SLOT_W-1:0] i_solution_slot,
  output repair_t o_solution
);

  typedef struct packed {
    logic alive;
    repair_t value;
  } candidate_t;

  typedef candidate_t [NUM_CANDIDATES-1:0] word_t;

  localparam int unsigned WORD_W = $bits(word_t);
  localparam int unsigned SPARES_W = 3;

  // RRCC, RCRC, RCCR, CRRC, CRCR, CCRR with the first letter in bit 0 and 1 for a row
  localparam logic [NUM_CANDIDATES-1:0][3:0] ORDERS = {
    4'b1100, 4'b1010, 4'b0110, 4'b1001, 4'b0101, 4'b0011
  };

  // slot state
  logic [MEMS_PER_CTRL-1:0][1:0] status_r;
  logic [MEMS_PER_CTRL-1:0] changed_r;

  // take stage
  logic take;
  logic [SLOT_W-1:0] read_slot;

  // update stage
  logic valid_r;
  logic [SLOT_W-1:0] slot_r;
  fault_t fault_r;
  logic [1:0] slot_status;
  logic update;  // record of a slot under test
  logic fresh;  // candidates are the starting value
  repair_t start_value;
  logic [SLOT_W-1:0] store_raddr;
  word_t stored;
  word_t current;
  word_t next;
  logic any_alive;

  // solution
  logic [NUM_CANDIDATES-1:0] current_alive;
  logic [NUM_CANDIDATES-1:0][SPARES_W-1:0] spare_count;
  logic [NUM_CANDIDATES-1:0] best;
  repair_t best_value;
  logic solution_shown;
  repair_t solution_r;

  // TAKE STAGE
  // The record offered is taken, or else the solution slot is looked up.
  assign o_record_ready = i_rst_n;
  assign take = i_record_valid & o_record_ready;
  assign read_slot = i_record_valid ? i_record.slot : i_solution_slot;

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= take;
    end
  end

  always_ff @(posedge clk) begin
    slot_r <= read_slot;
    fault_r <= i_record.fault;
  end

  // CANDIDATE STORE
  // The update stage reads its slot's word and writes it back at the end of the cycle, so a
  // record of the same slot in the next cycle reads the new word. The read address is forced
  // to 0 in reset to keep an unknown slot off the range check.
  assign store_raddr = i_rst_n ? slot_r : '0;

  shk_rf_1r1w #(
    .WIDTH(WORD_W),
    .DEPTH(MEMS_PER_CTRL)
  ) u_store (
    .clk(clk),
    .i_we(update),
    .i_waddr(slot_r),
    .i_wdata(next),
    .i_raddr(store_raddr),
    .o_rdata(stored)
  );

  // UPDATE STAGE
  // A slot has no word in the store until its first record. The starting value comes from the
  // live shadow register, which the chain lock keeps steady while analysis runs.
  assign slot_status = status_r[slot_r];
  assign update = valid_r & (slot_status != REPAIR_UNTESTED);
  assign fresh = slot_status == REPAIR_CLEAN;
  assign start_value = i_shadow[slot_r];

  always_comb begin
    for (int c = 0; c < NUM_CANDIDATES; c++) begin
      if (fresh) current[c] = '{alive: 1'b1, value: start_value};
      else current[c] = stored[c];
    end
  end

  for (genvar c = 0; c < NUM_CANDIDATES; c++) begin : g_candidate
    shk_bira_candidate #(
      .ORDER(ORDERS[c])
    ) u_candidate (
      .i_alive(current[c].alive),
      .i_value(current[c].value),
      .i_replaced_rows(start_value.row_en),
      .i_replaced_ios(start_value.io_en),
      .i_fault(fault_r),
      .o_alive(next[c].alive),
      .o_value(next[c].value)
    );
  end

  always_comb begin
    any_alive = 1'b0;
    for (int c = 0; c < NUM_CANDIDATES; c++) any_alive |= next[c].alive;
  end

  // SLOT RESULTS
  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      status_r <= {MEMS_PER_CTRL{REPAIR_UNTESTED}};
      changed_r <= '0;
    end else begin
      for (int s = 0; s < MEMS_PER_CTRL; s++) begin
        if (i_start && i_start_slots[s]) begin
          status_r[s] <= REPAIR_CLEAN;
          changed_r[s] <= 1'b0;
        end else if (update && 32'(slot_r) == s) begin
          status_r[s] <= any_alive ? REPAIR_REPAIRED : REPAIR_UNREPAIRABLE;
          changed_r[s] <= any_alive;
        end else if (i_clear_changed[s]) begin
          changed_r[s] <= 1'b0;
        end
      end
    end
  end

  assign o_busy = valid_r;
  assign o_status = status_r;
  assign o_changed = changed_r;

  // SOLUTION
  // The candidate with the fewest spares in use wins, the lower number on a tie. With status
  // clean, every candidate holds the starting value.
  for (genvar c = 0; c < NUM_CANDIDATES; c++) begin : g_count
    assign current_alive[c] = current[c].alive;
    assign spare_count[c] = SPARES_W'(current[c].value.row_en[0]) +
                            SPARES_W'(current[c].value.row_en[1]) +
                            SPARES_W'(current[c].value.io_en[0]) +
                            SPARES_W'(current[c].value.io_en[1]);
  end

  always_comb begin
    for (int c = 0; c < NUM_CANDIDATES; c++) begin
      best[c] = current_alive[c];
      for (int d = 0; d < NUM_CANDIDATES; d++) begin
        if (d < c && current_alive[d] && spare_count[d] <= spare_count[c]) best[c] = 1'b0;
        if (d > c && current_alive[d] && spare_count[d] < spare_count[c]) best[c] = 1'b0;
      end
    end
  end

  always_comb begin
    best_value = '0;
    for (int c = 0; c < NUM_CANDIDATES; c++) begin
      best_value |= current[c].value & {REPAIR_W{best[c]}};
    end
  end

  assign solution_shown = (slot_status == REPAIR_CLEAN) | (slot_status == REPAIR_REPAIRED);

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      solution_r <= '0;
    end else begin
      solution_r <= solution_shown ? best_value : '0;
    end
  end

  assign o_solution = solution_r;

  // ASSERTIONS
  a_start_idle : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_start |-> !i_record_valid && !o_busy);
  a_take_busy : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && take |=> o_busy);
  a_update_taken : assert property (@(posedge clk) disable iff (!i_rst_n)
    update |-> valid_r);
  a_best_alive : assert property (@(posedge clk) disable iff (!i_rst_n)
    solution_shown && |current_alive |-> $onehot(best));

  // The shadow value of a record's slot does not change between its take and its update.
  repair_t offered_shadow;
  assign offered_shadow = i_shadow[read_slot];

  a_shadow_held : assert property (@(posedge clk) disable iff (!i_rst_n)
    $past(i_rst_n) && update |-> start_value == $past(offered_shadow));

  for (genvar c = 0; c < NUM_CANDIDATES; c++) begin : g_check
    repair_t previous;
    candidate_t updated;
    logic [1:0] new_rows;
    logic [1:0] new_ios;
    logic row_covered;
    logic first_covered;
    logic last_covered;

    assign previous = current[c].value;
    assign updated = next[c];
    assign new_rows = updated.value.row_en & ~start_value.row_en;
    assign new_ios = updated.value.io_en & ~start_value.io_en;
    assign row_covered = (new_rows[0] & (updated.value.row[0] == fault_r.row))
                       | (new_rows[1] & (updated.value.row[1] == fault_r.row));
    assign first_covered = (new_ios[0] & (updated.value.io[0] == fault_r.first_io))
                         | (new_ios[1] & (updated.value.io[1] == fault_r.first_io));
    assign last_covered = (new_ios[0] & (updated.value.io[0] == fault_r.last_io))
                        | (new_ios[1] & (updated.value.io[1] == fault_r.last_io));

    // A spare in use keeps its line.
    a_row_spare_kept : assert property (@(posedge clk) disable iff (!i_rst_n)
      update && updated.alive |->
        ((previous.row_en & ~updated.value.row_en) == '0) &&
        (!previous.row_en[0] || updated.value.row[0] == previous.row[0]) &&
        (!previous.row_en[1] || updated.value.row[1] == previous.row[1]));
    a_io_spare_kept : assert property (@(posedge clk) disable iff (!i_rst_n)
      update && updated.alive |->
        ((previous.io_en & ~updated.value.io_en) == '0) &&
        (!previous.io_en[0] || updated.value.io[0] == previous.io[0]) &&
        (!previous.io_en[1] || updated.value.io[1] == previous.io[1]));

    // A new line names no line that another spare already replaces.
    a_rows_distinct : assert property (@(posedge clk) disable iff (!i_rst_n)
      update && updated.alive && (&updated.value.row_en) && (|new_rows) |->
        updated.value.row[0] != updated.value.row[1]);
    a_ios_distinct : assert property (@(posedge clk) disable iff (!i_rst_n)
      update && updated.alive && (&updated.value.io_en) && (|new_ios) |->
        updated.value.io[0] != updated.value.io[1]);

    // The record just processed is covered by a new row or by new I/Os.
    a_record_covered : assert property (@(posedge clk) disable iff (!i_rst_n)
      update && updated.alive |->
        row_covered ||
        (!fault_r.more && first_covered && (last_covered || fault_r.first_io == fault_r.last_io)));
  end

endmodule
