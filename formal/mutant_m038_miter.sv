// Equivalence miter of the logic BIST against its copy with mutant M038 applied.
module mutant_m038_miter
  import shk_pkg::*;
(
  input logic clk,
  input logic i_rst_n,
  input scan_ctl_t i_scan_ctl,
  input logic i_cfg_sel,
  input logic i_cfg_si,
  input logic i_status_sel,
  input logic i_status_si,
  input logic i_sig_sel,
  input logic i_sig_si,
  input logic [NUM_NODES-1:0] i_node_blocked,
  input logic [NUM_NODES-1:0][CHANNELS-1:0] i_scan_out,
  input logic [NUM_NODES-1:0] i_capture_ack,
  input logic i_sched_enable,
  input logic i_sched_over,
  input logic i_sched_grant,
  input logic i_sched_cancel
);

  typedef struct packed {
    logic cfg_so;
    logic status_so;
    logic sig_so;
    logic sig_lock;
    logic [NUM_NODES-1:0] own;
    logic [CHANNELS-1:0] scan_in;
    logic scan_en;
    logic shift_en;
    logic [NUM_NODES-1:0] capture_req;
    lbist_status_t status;
    logic done_set;
    logic [NUM_NODES-1:0] sched_cores;
    logic sched_start;
    logic sched_refuse;
    logic sched_request;
    logic sched_release;
  } outputs_t;

  outputs_t golden;
  outputs_t mutant;

  // DESIGN
  shk_lbist u_golden (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_scan_ctl(i_scan_ctl),
    .i_cfg_sel(i_cfg_sel),
    .i_cfg_si(i_cfg_si),
    .o_cfg_so(golden.cfg_so),
    .i_status_sel(i_status_sel),
    .i_status_si(i_status_si),
    .o_status_so(golden.status_so),
    .i_sig_sel(i_sig_sel),
    .i_sig_si(i_sig_si),
    .o_sig_so(golden.sig_so),
    .o_sig_lock(golden.sig_lock),
    .i_node_blocked(i_node_blocked),
    .o_own(golden.own),
    .o_scan_in(golden.scan_in),
    .o_scan_en(golden.scan_en),
    .o_shift_en(golden.shift_en),
    .o_capture_req(golden.capture_req),
    .i_scan_out(i_scan_out),
    .i_capture_ack(i_capture_ack),
    .o_status(golden.status),
    .o_done_set(golden.done_set),
    .i_sched_enable(i_sched_enable),
    .o_sched_cores(golden.sched_cores),
    .i_sched_over(i_sched_over),
    .o_sched_start(golden.sched_start),
    .o_sched_refuse(golden.sched_refuse),
    .o_sched_request(golden.sched_request),
    .i_sched_grant(i_sched_grant),
    .o_sched_release(golden.sched_release),
    .i_sched_cancel(i_sched_cancel)
  );

  // MUTANT
  shk_lbist_m038 u_mutant (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_scan_ctl(i_scan_ctl),
    .i_cfg_sel(i_cfg_sel),
    .i_cfg_si(i_cfg_si),
    .o_cfg_so(mutant.cfg_so),
    .i_status_sel(i_status_sel),
    .i_status_si(i_status_si),
    .o_status_so(mutant.status_so),
    .i_sig_sel(i_sig_sel),
    .i_sig_si(i_sig_si),
    .o_sig_so(mutant.sig_so),
    .o_sig_lock(mutant.sig_lock),
    .i_node_blocked(i_node_blocked),
    .o_own(mutant.own),
    .o_scan_in(mutant.scan_in),
    .o_scan_en(mutant.scan_en),
    .o_shift_en(mutant.shift_en),
    .o_capture_req(mutant.capture_req),
    .i_scan_out(i_scan_out),
    .i_capture_ack(i_capture_ack),
    .o_status(mutant.status),
    .o_done_set(mutant.done_set),
    .i_sched_enable(i_sched_enable),
    .o_sched_cores(mutant.sched_cores),
    .i_sched_over(i_sched_over),
    .o_sched_start(mutant.sched_start),
    .o_sched_refuse(mutant.sched_refuse),
    .o_sched_request(mutant.sched_request),
    .i_sched_grant(i_sched_grant),
    .o_sched_release(mutant.sched_release),
    .i_sched_cancel(i_sched_cancel)
  );

  // RESET AT START
  // Both copies start from arbitrary register values, so the first cycle is a reset and the
  // outputs are compared from the cycle after it. The pattern generator has no reset and may
  // differ between the copies until a start loads it.
  logic started_r;

  initial started_r = 1'b0;

  always_ff @(posedge clk) begin
    started_r <= 1'b1;
  end

  // The scheduler never cancels the logic BIST in the cycle of its grant.
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    assume (!(i_sched_cancel && i_sched_grant));
  end

  // OUTPUTS EQUAL
  always_comb begin
    if (started_r) begin
      a_outputs : assert (golden == mutant);
    end
  end

  // INDUCTION
  // Both copies hold the same state, except the last-load flag and the pattern generator
  // while no run is busy. These invariants make that state inductive.
  `define SAME(path) (u_golden.path == u_mutant.path)

  logic busy;

  assign busy = (u_golden.own_r != '0);

  always_comb begin
    if (started_r) begin
      inv_run : assert (`SAME(own_r) && `SAME(shift_en_r) && `SAME(request_r) &&
                        `SAME(low_seen_r) && `SAME(step_r) && `SAME(loads_r));
      inv_status : assert (`SAME(done_r) && `SAME(refused_r) && `SAME(overrun_r));
      inv_scan : assert (`SAME(scan_in_r) && `SAME(misr_r));
      inv_segments : assert (`SAME(u_cfg_seg.shift_r) && `SAME(u_status_seg.shift_r));
      inv_busy_same : assert (!busy || (`SAME(last_load_r) && `SAME(prpg_r)));
      inv_shift_busy : assert (!u_golden.shift_en_r || busy);
      inv_request_owned : assert ((u_golden.request_r & ~u_golden.own_r) == '0);
      inv_no_request_in_shift : assert (!u_golden.shift_en_r || (u_golden.request_r == '0));
      inv_no_request_first : assert (!u_golden.phase_first || (u_golden.request_r == '0));
    end
  end

  `undef SAME

endmodule
