// Candidate store, results and solution of the analysis engine for one watched slot.
module bira_engine_harness
  import shk_pkg::*;
  import bira_rules::*;
(
  input logic clk,
  input logic i_rst_n,
  input logic i_start,
  input logic [MEMS_PER_CTRL-1:0] i_start_slots,
  input repair_t [MEMS_PER_CTRL-1:0] i_shadow,
  input record_t i_record,
  input logic i_record_valid,
  input logic [MEMS_PER_CTRL-1:0] i_clear_changed,
  input logic [SLOT_W-1:0] i_solution_slot
);

  // DESIGN
  logic record_ready;
  logic busy;
  logic [MEMS_PER_CTRL-1:0][1:0] status;
  logic [MEMS_PER_CTRL-1:0] changed;
  repair_t solution;

  shk_bira_engine u_engine (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_start(i_start),
    .i_start_slots(i_start_slots),
    .i_shadow(i_shadow),
    .i_record(i_record),
    .i_record_valid(i_record_valid),
    .o_record_ready(record_ready),
    .o_busy(busy),
    .o_status(status),
    .o_changed(changed),
    .i_clear_changed(i_clear_changed),
    .i_solution_slot(i_solution_slot),
    .o_solution(solution)
  );

  // ENVIRONMENT
  // The first cycle is a reset. A run starts only while analysis is idle, and Apply, which
  // clears changed flags, is refused while analysis is busy.
  logic started_r;
  logic [SLOT_W-1:0] watch;  // any slot, fixed for the trace

  initial started_r = 1'b0;

  always_ff @(posedge clk) begin
    started_r <= 1'b1;
    watch <= watch;
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (i_start) assume (!i_record_valid && !busy);
    if (|i_clear_changed) assume (!i_record_valid && !busy);
  end

  // REFERENCE SLOT
  // The candidate update itself is proved against the rules on its own, so the reference
  // takes the engine's update of the watched slot and checks that it always starts from the
  // slot's own candidates, whatever the store does.
  logic taken_r;
  record_t taken_record_r;
  logic [1:0] ref_status_r;
  logic ref_changed_r;
  repair_t ref_start_r;
  candidate_t [5:0] ref_r;
  candidate_t [5:0] ref_next;
  logic ref_alive;

  always_comb begin
    ref_alive = 1'b0;
    for (int c = 0; c < 6; c++) begin
      ref_next[c] = u_engine.next[c];
      ref_alive |= ref_next[c].alive;
    end
  end

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      taken_r <= 1'b0;
      ref_status_r <= REPAIR_UNTESTED;
      ref_changed_r <= 1'b0;
    end else begin
      taken_r <= i_record_valid;
      taken_record_r <= i_record;
      if (i_start && i_start_slots[watch]) begin
        ref_status_r <= REPAIR_CLEAN;
        ref_changed_r <= 1'b0;
        ref_start_r <= i_shadow[watch];
        for (int c = 0; c < 6; c++) ref_r[c] <= '{alive: 1'b1, value: i_shadow[watch]};
      end else if (taken_r && taken_record_r.slot == watch && ref_status_r != REPAIR_UNTESTED) begin
        ref_status_r <= ref_alive ? REPAIR_REPAIRED : REPAIR_UNREPAIRABLE;
        ref_changed_r <= ref_alive;
        ref_r <= ref_next;
      end else if (i_clear_changed[watch]) begin
        ref_changed_r <= 1'b0;
      end
    end
  end

  // The watched slot's shadow value may change at any time, except while a record of the
  // slot is in the update stage. The chain lock keeps it at its starting value until then.
  always_comb begin
    if (taken_r && taken_record_r.slot == watch && ref_status_r != REPAIR_UNTESTED) begin
      assume (i_shadow[watch] == ref_start_r);
    end
  end

  // EXPECTED SOLUTION
  // Fewest spares in use, the lower candidate number on a tie. A clean slot shows its shadow
  // value as it is now.
  repair_t ref_solution;
  logic [2:0] fewest;
  logic [2:0] spares;

  always_comb begin
    ref_solution = '0;
    fewest = 3'd7;
    if (ref_status_r == REPAIR_CLEAN) begin
      ref_solution = i_shadow[watch];
    end else if (ref_status_r == REPAIR_REPAIRED) begin
      for (int c = 0; c < 6; c++) begin
        spares = {1'b0, ones(ref_r[c].value.row_en)} + {1'b0, ones(ref_r[c].value.io_en)};
        if (ref_r[c].alive && spares < fewest) begin
          fewest = spares;
          ref_solution = ref_r[c].value;
        end
      end
    end
  end

  // A solution read in cycle t is shown from cycle t + 2. A read in the cycle of a start
  // of its slot may still show the old solution, while analysis_busy is 1.
  logic asked_r;
  logic asked_rr;
  repair_t expected_r;

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      asked_r <= 1'b0;
      asked_rr <= 1'b0;
    end else begin
      asked_r <= !i_record_valid && i_solution_slot == watch &&
                 !(i_start && i_start_slots[watch]);
      asked_rr <= asked_r;
    end
    expected_r <= ref_solution;
  end

  // RESULTS
  always_ff @(posedge clk) begin
    if (started_r && i_rst_n) begin
      if (u_engine.update && u_engine.slot_r == watch) begin
        a_current : assert (u_engine.current == ref_r);
        a_replaced : assert (u_engine.start_value == ref_start_r);
        a_fault : assert (u_engine.fault_r == taken_record_r.fault);
      end
      a_ready : assert (record_ready);
      a_status : assert (status[watch] == ref_status_r);
      a_changed : assert (changed[watch] == ref_changed_r);
      if (asked_rr) a_solution : assert (solution == expected_r);
    end
  end

  // INDUCTION
  // Invariants of the pipeline and the store that make the proof unbounded. The store word of
  // a slot is written at its first record, so it holds the candidates once the slot has one.
  logic running_r;  // out of reset since the last cycle

  always_ff @(posedge clk) begin
    running_r <= i_rst_n;
  end

  always_ff @(posedge clk) begin
    if (started_r && i_rst_n) begin
      inv_taken : assert (u_engine.valid_r == (running_r && taken_r));
      if (u_engine.valid_r) begin
        inv_slot : assert (u_engine.slot_r == taken_record_r.slot);
      end
      inv_update : assert ((u_engine.update && u_engine.slot_r == watch) ==
                         (u_engine.valid_r && taken_record_r.slot == watch &&
                          ref_status_r != REPAIR_UNTESTED));
      if (ref_status_r == REPAIR_REPAIRED || ref_status_r == REPAIR_UNREPAIRABLE) begin
        inv_stored : assert (u_engine.u_store.mem_r[watch] == ref_r);
      end
      if (ref_status_r == REPAIR_CLEAN) begin
        inv_fresh : assert (ref_r == {6{candidate_t'{alive: 1'b1, value: ref_start_r}}});
      end
      if (running_r && u_engine.slot_r == watch) begin
        inv_fresh_flag : assert (u_engine.fresh == (ref_status_r == REPAIR_CLEAN));
      end
      if (asked_r) begin
        inv_asked : assert (u_engine.slot_r == watch && !u_engine.valid_r);
        if (ref_status_r == REPAIR_REPAIRED || ref_status_r == REPAIR_UNREPAIRABLE) begin
          inv_asked_current : assert (u_engine.current == ref_r);
        end
      end
    end
  end

endmodule
