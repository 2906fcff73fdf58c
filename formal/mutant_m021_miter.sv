// Equivalence miter of the fault FIFO unit against its copy with mutant M021 applied.
module mutant_m021_miter
  import shk_pkg::*;
#(
  parameter int unsigned FIFO_DEPTH = 8
) (
  input logic clk,
  input logic i_rst_n,
  input scan_ctl_t i_scan_ctl,
  input logic i_cfg_sel,
  input logic i_cfg_si,
  input logic i_status_sel,
  input logic i_status_si,
  input record_t i_record,
  input logic i_record_valid,
  input logic i_run_start,
  input logic [MEMS_PER_CTRL-1:0] i_slot_enable,
  input logic i_ctrl_busy,
  input repair_t [MEMS_PER_CTRL-1:0] i_shadow,
  input logic i_apply_active,
  input logic [SLOT_W-1:0] i_apply_slot,
  input logic [MEMS_PER_CTRL-1:0] i_clear_changed,
  input logic i_pop,

  // outputs of the analysis engine, the same in both copies
  input logic i_engine_ready,
  input logic i_engine_busy,
  input logic [MEMS_PER_CTRL-1:0][1:0] i_engine_status,
  input logic [MEMS_PER_CTRL-1:0] i_engine_changed,
  input repair_t i_engine_solution
);

  typedef struct packed {
    logic cfg_so;
    logic status_so;
    logic record_ready;
    logic [MEMS_PER_CTRL-1:0][1:0] result_status;
    logic [MEMS_PER_CTRL-1:0] result_changed;
    logic analysis_busy;
    repair_t solution;
    record_t head;
    logic head_valid;
    logic [3:0] count;
  } outputs_t;

  outputs_t golden;
  outputs_t mutant;

  // DESIGN
  shk_bira #(
    .FIFO_DEPTH(FIFO_DEPTH)
  ) u_golden (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_scan_ctl(i_scan_ctl),
    .i_cfg_sel(i_cfg_sel),
    .i_cfg_si(i_cfg_si),
    .o_cfg_so(golden.cfg_so),
    .i_status_sel(i_status_sel),
    .i_status_si(i_status_si),
    .o_status_so(golden.status_so),
    .i_record(i_record),
    .i_record_valid(i_record_valid),
    .o_record_ready(golden.record_ready),
    .i_run_start(i_run_start),
    .i_slot_enable(i_slot_enable),
    .i_ctrl_busy(i_ctrl_busy),
    .i_shadow(i_shadow),
    .o_result_status(golden.result_status),
    .o_result_changed(golden.result_changed),
    .o_analysis_busy(golden.analysis_busy),
    .i_apply_active(i_apply_active),
    .i_apply_slot(i_apply_slot),
    .o_solution(golden.solution),
    .i_clear_changed(i_clear_changed),
    .i_pop(i_pop),
    .o_head(golden.head),
    .o_head_valid(golden.head_valid),
    .o_count(golden.count)
  );

  // MUTANT
  shk_bira_m021 #(
    .FIFO_DEPTH(FIFO_DEPTH)
  ) u_mutant (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_scan_ctl(i_scan_ctl),
    .i_cfg_sel(i_cfg_sel),
    .i_cfg_si(i_cfg_si),
    .o_cfg_so(mutant.cfg_so),
    .i_status_sel(i_status_sel),
    .i_status_si(i_status_si),
    .o_status_so(mutant.status_so),
    .i_record(i_record),
    .i_record_valid(i_record_valid),
    .o_record_ready(mutant.record_ready),
    .i_run_start(i_run_start),
    .i_slot_enable(i_slot_enable),
    .i_ctrl_busy(i_ctrl_busy),
    .i_shadow(i_shadow),
    .o_result_status(mutant.result_status),
    .o_result_changed(mutant.result_changed),
    .o_analysis_busy(mutant.analysis_busy),
    .i_apply_active(i_apply_active),
    .i_apply_slot(i_apply_slot),
    .o_solution(mutant.solution),
    .i_clear_changed(i_clear_changed),
    .i_pop(i_pop),
    .o_head(mutant.head),
    .o_head_valid(mutant.head_valid),
    .o_count(mutant.count)
  );

  // RESET AT START
  // The first cycle is a reset. The registers without a reset then hold the same arbitrary
  // values in both copies, and the outputs are compared from that cycle on.
  logic started_r;
  logic reset_done_r;

  initial started_r = 1'b0;
  initial reset_done_r = 1'b0;

  always_ff @(posedge clk) begin
    started_r <= 1'b1;
    reset_done_r <= started_r;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (started_r && !reset_done_r) begin
      assume (u_golden.u_fifo.u_ram.rdata_r == u_mutant.u_fifo.u_ram.rdata_r);
      for (int word = 0; word < FIFO_DEPTH; word++) begin
        assume (u_golden.u_fifo.u_ram.u_array.mem_r[word] == u_mutant.u_fifo.u_ram.u_array.mem_r[word]);
      end
    end
  end

  // CAPTURE FIRST
  // Every scan of the status segment starts with Capture-DR, so a shift or Update-DR with the
  // segment selected comes only after a capture with it selected since reset.
  logic captured_r;

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      captured_r <= 1'b0;
    end else if (i_status_sel && i_scan_ctl.capture) begin
      captured_r <= 1'b1;
    end
  end

  always_comb begin
    if (i_status_sel && (i_scan_ctl.shift || i_scan_ctl.update)) begin
      assume (captured_r);
    end
  end

  // OUTPUTS EQUAL
  always_comb begin
    if (started_r) begin
      a_outputs : assert (golden == mutant);
    end
  end

  // INDUCTION
  // Under the rule above both copies hold the same state, except the mutated flag before
  // the first capture. These invariants make that state inductive. The engine is the same
  // module in both copies and is replaced by shared free outputs, so equal engine inputs in
  // every cycle stand for equal engine state.
  `define SAME(path) (u_golden.path == u_mutant.path)

  logic fifo_ram_same;

  always_comb begin
    fifo_ram_same = 1'b1;
    for (int word = 0; word < FIFO_DEPTH; word++) begin
      fifo_ram_same &= `SAME(u_fifo.u_ram.u_array.mem_r[word]);
    end
  end

  always_comb begin
    if (reset_done_r) begin
      inv_flag : assert (!captured_r || `SAME(captured_valid_r));
      inv_cfg : assert (`SAME(u_cfg_seg.shift_r));
      inv_status : assert (`SAME(u_status_seg.shift_r));
      inv_fifo : assert (`SAME(u_fifo.write_r) && `SAME(u_fifo.write_ptr_r) &&
                         `SAME(u_fifo.read_ptr_r) && `SAME(u_fifo.count_r) &&
                         `SAME(u_fifo.fresh_r) && `SAME(u_fifo.u_ram.rdata_r));
      inv_fifo_ram : assert (fifo_ram_same);
      inv_engine_inputs : assert (`SAME(g_engine.u_engine.i_rst_n) &&
                                  `SAME(g_engine.u_engine.i_start) &&
                                  `SAME(g_engine.u_engine.i_start_slots) &&
                                  `SAME(g_engine.u_engine.i_shadow) &&
                                  `SAME(g_engine.u_engine.i_record) &&
                                  `SAME(g_engine.u_engine.i_record_valid) &&
                                  `SAME(g_engine.u_engine.i_clear_changed) &&
                                  `SAME(g_engine.u_engine.i_solution_slot));
    end
  end

  `undef SAME

endmodule
