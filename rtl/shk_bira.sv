// Fault FIFO, fail log and redundancy analysis of one March controller.
module shk_bira
  import shk_pkg::*;
#(
  parameter bit BIRA_EN = 1'b1,
  parameter int unsigned FIFO_DEPTH = 8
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

  // records from the controller
  input  record_t i_record,
  input  logic i_record_valid,
  output logic o_record_ready,

  // run of the controller
  input  logic i_run_start,  // accepted start, one cycle
  input  logic [MEMS_PER_CTRL-1:0] i_slot_enable,  // collar enables at the start
  input  logic i_ctrl_busy,
  input  repair_t [MEMS_PER_CTRL-1:0] i_shadow,  // current shadow registers

  // results
  output logic [MEMS_PER_CTRL-1:0][1:0] o_result_status,
  output logic [MEMS_PER_CTRL-1:0] o_result_changed,
  output logic o_analysis_busy,

  // fuse manager, Apply
  input  logic i_apply_active,  // the fuse manager reads solutions
  input  logic [SLOT_W-1:0] i_apply_slot,
  output repair_t o_solution,  // of i_apply_slot while i_apply_active
  input  logic [MEMS_PER_CTRL-1:0] i_clear_changed,

  // fail log
  input  logic i_pop,
  output record_t o_head,
  output logic o_head_valid,
  output logic [3:0] o_count
);

  // configuration fields
  localparam int unsigned CFG_LOG_ONLY = 0;
  localparam int unsigned CFG_SELECT = 1;
  localparam logic [BIRA_CFG_W-1:0] CFG_RESET = BIRA_EN ? '0 : BIRA_CFG_W'(1) << CFG_LOG_ONLY;
  localparam logic [BIRA_CFG_W-1:0] CFG_RO_MASK = BIRA_EN ? '0 : '1;

  // status fields
  localparam int unsigned ST_POP = 0;
  localparam logic [BIRA_STATUS_W-1:0] STATUS_CMD_MASK = BIRA_STATUS_W'(1) << ST_POP;

  logic [BIRA_STATUS_W-1:0] status_value;
  logic [BIRA_STATUS_W-1:0] status_command;
  logic status_captured;
  logic captured_valid_r;  // head valid at the last capture
  logic scan_pop;
  logic log_pop;
  logic fifo_pop;
  logic [BIRA_CFG_W-1:0] cfg_value;
  logic log_only;
  logic [SLOT_W-1:0] select;
  logic engine_valid;
  logic engine_ready;
  logic engine_busy;
  logic [MEMS_PER_CTRL-1:0][2:0] result;

  // CONFIGURATION SEGMENT
  shk_cfg_seg #(
    .WIDTH(BIRA_CFG_W),
    .RESET(CFG_RESET),
    .RO_MASK(CFG_RO_MASK)
  ) u_cfg_seg (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_scan_ctl(i_scan_ctl),
    .i_sel(i_cfg_sel),
    .i_si(i_cfg_si),
    .o_so(o_cfg_so),
    .i_ro_value(CFG_RESET),
    .o_value(cfg_value),
    /* verilator lint_off PINCONNECTEMPTY */
    .o_written()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // Without the engine the shift register still moves while it is scanned, so the fields are
  // forced here as well as at capture.
  assign log_only = !BIRA_EN || cfg_value[CFG_LOG_ONLY];
  assign select = BIRA_EN ? cfg_value[CFG_SELECT+:SLOT_W] : '0;

  // ANALYSIS
  // In analysis only the engine pops, so that a pop from the setup network or the registers
  // can never remove a record before the engine has seen it.
  assign engine_valid = !log_only && o_head_valid;

  if (BIRA_EN) begin : g_engine
    shk_bira_engine u_engine (
      .clk(clk),
      .i_rst_n(i_rst_n),
      .i_start(i_run_start && !log_only),
      .i_start_slots(i_slot_enable),
      .i_shadow(i_shadow),
      .i_record(o_head),
      .i_record_valid(engine_valid),
      .o_record_ready(engine_ready),
      .o_busy(engine_busy),
      .o_status(o_result_status),
      .o_changed(o_result_changed),
      .i_clear_changed(i_clear_changed),
      .i_solution_slot(i_apply_active ? i_apply_slot : select),
      .o_solution(o_solution)
    );
  end else begin : g_log_only
    assign engine_ready = 1'b0;
    assign engine_busy = 1'b0;
    assign o_result_status = {MEMS_PER_CTRL{REPAIR_UNTESTED}};
    assign o_result_changed = '0;
    assign o_solution = '0;

    logic unused_analysis;
    assign unused_analysis = ^{select, i_run_start, i_slot_enable, i_shadow, i_apply_active,
                               i_apply_slot, i_clear_changed};
  end

  assign o_analysis_busy = !log_only && (i_ctrl_busy || o_head_valid || engine_busy);

  // STATUS SEGMENT
  for (genvar s = 0; s < MEMS_PER_CTRL; s++) begin : g_result
    assign result[s] = {o_result_changed[s], o_result_status[s]};
  end

  assign status_value = {o_solution, o_analysis_busy, result, o_head, o_count, o_head_valid, 1'b0};

  shk_cfg_status #(
    .WIDTH(BIRA_STATUS_W),
    .CMD_MASK(STATUS_CMD_MASK)
  ) u_status_seg (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_scan_ctl(i_scan_ctl),
    .i_sel(i_status_sel),
    .i_si(i_status_si),
    .o_so(o_status_so),
    .i_value(status_value),
    .o_captured(status_captured),
    .o_command(status_command)
  );

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      captured_valid_r <= 1'b0;
    end else if (status_captured) begin
      captured_valid_r <= o_head_valid;
    end
  end

  assign scan_pop = status_command[ST_POP] & captured_valid_r;
  assign log_pop = log_only & (scan_pop | i_pop);
  assign fifo_pop = log_pop | (engine_valid & engine_ready);

  // FIFO
  shk_bira_fifo #(
    .DEPTH(FIFO_DEPTH)
  ) u_fifo (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_push(i_record_valid),
    .i_record(i_record),
    .o_ready(o_record_ready),
    .i_pop(fifo_pop),
    .o_head(o_head),
    .o_head_valid(o_head_valid),
    .o_count(o_count)
  );

  // ASSERTIONS
  a_push_with_room : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_record_valid |-> o_record_ready);

  a_engine_takes_head : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && engine_valid |-> engine_ready && fifo_pop);
  a_start_idle : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_run_start && !log_only |-> !o_analysis_busy);

  if (!BIRA_EN) begin : g_check_log_only
    a_untested : assert property (@(posedge clk) disable iff (!i_rst_n)
      o_result_status == {MEMS_PER_CTRL{REPAIR_UNTESTED}});
  end

endmodule
