// Logic BIST runs of up to three shifts and two patterns on two of the eight cores.
module lbist_harness
  import shk_pkg::*;
  import lbist_formal_pkg::*;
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
  input logic [NUM_NODES-1:0] i_capture_ack
);

  // SIZE
  localparam int unsigned CORE_A = 0;
  localparam int unsigned CORE_B = NUM_NODES - 1;
  localparam logic [NUM_NODES-1:0] CORES_ALLOWED = NUM_NODES'((1 << CORE_A) | (1 << CORE_B));
  localparam logic [15:0] LENGTH_MAX = 16'd2;  // L up to 3
  localparam logic [15:0] PATTERNS_MAX = 16'd1;  // N up to 2
  localparam int unsigned COUNT_W = 2;
  localparam int unsigned WAIT_W = WINDOW_W + 1;
  localparam int unsigned STEP_W = 16;  // the unit's step counter

  // DESIGN
  logic started_r;
  logic [NUM_NODES-1:0] own;
  logic [CHANNELS-1:0] scan_in;
  logic scan_en;
  logic shift_en;
  logic [NUM_NODES-1:0] capture_req;
  lbist_status_t status;
  logic sig_lock;
  logic done_set;
  logic sched_request;  // granted at once, as with the scheduler off

  initial started_r = 1'b0;

  always_ff @(posedge clk) begin
    started_r <= 1'b1;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  shk_lbist u_lbist (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_scan_ctl(i_scan_ctl),
    .i_cfg_sel(i_cfg_sel),
    .i_cfg_si(i_cfg_si),
    .o_cfg_so(),
    .i_status_sel(i_status_sel),
    .i_status_si(i_status_si),
    .o_status_so(),
    .i_sig_sel(i_sig_sel),
    .i_sig_si(i_sig_si),
    .o_sig_so(),
    .o_sig_lock(sig_lock),
    .i_node_blocked(i_node_blocked),
    .o_own(own),
    .o_scan_in(scan_in),
    .o_scan_en(scan_en),
    .o_shift_en(shift_en),
    .o_capture_req(capture_req),
    .i_scan_out(i_scan_out),
    .i_capture_ack(i_capture_ack),
    .o_status(status),
    .o_done_set(done_set),
    .i_sched_enable(1'b0),
    .o_sched_cores(),
    .i_sched_over(1'b0),
    .o_sched_start(),
    .o_sched_refuse(),
    .o_sched_request(sched_request),
    .i_sched_grant(sched_request),
    .o_sched_release(),
    .i_sched_cancel(1'b0)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The configuration and the start command are read where the segments hold them, so that
  // any configuration can be loaded in one cycle.
  lbist_cfg_t cfg;
  logic start_cmd;
  logic busy;

  assign cfg = lbist_cfg_t'(u_lbist.u_cfg_seg.o_value);
  assign start_cmd = u_lbist.u_status_seg.o_command[0];
  assign busy = status.busy;

  // ENVIRONMENT
  // One strobe at a time. Software writes the configuration only while the unit is idle, and
  // the signature SIB is locked closed during a run.
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    assume (int'(i_scan_ctl.capture) + int'(i_scan_ctl.shift) + int'(i_scan_ctl.update) <= 1);
    if (busy) begin
      assume (!(i_cfg_sel && i_scan_ctl.shift));
      assume (!i_sig_sel);
    end
    if (start_cmd) begin
      assume ((cfg.cores & ~CORES_ALLOWED) == '0);
      assume (cfg.length <= LENGTH_MAX);
      assume (cfg.patterns <= PATTERNS_MAX);
    end
  end

  // RUN OBSERVER
  logic accept;
  logic accept_r;
  logic accept_late_r;  // accepted two cycles ago
  lbist_cfg_t run_r;  // configuration of the accepted run
  logic busy_prev_r;
  logic shift_prev_r;
  logic [NUM_NODES-1:0] own_prev_r;
  logic [NUM_NODES-1:0] request_prev_r;
  logic [NUM_NODES-1:0] ack_prev_r;
  logic [COUNT_W-1:0] loads_r;  // loads begun in this run
  logic [COUNT_W-1:0] shifts_r;  // shifts of the current or last load
  logic [WAIT_W-1:0] wait_r;  // cycles since the end of the last load, from its second cycle
  logic [NUM_NODES-1:0] low_seen_r;  // acknowledge low since the end of the load
  logic [NUM_NODES-1:0] risen_r;  // requests risen since the last shift
  logic [NUM_NODES-1:0] risen_twice_r;
  logic [NUM_NODES-1:0] finished_r;  // acknowledge seen with the request high
  logic [PRPG_W-1:0] prpg_r;
  logic [MISR_W-1:0] misr_a_r;
  logic [MISR_W-1:0] misr_b_r;

  logic load_first;  // first shift of a load
  logic [COUNT_W-1:0] load_index;  // load of this shift
  logic [COUNT_W-1:0] shifts;  // shifts of this load up to this cycle
  logic [WAIT_W-1:0] wait_now;
  logic capturing;
  logic [NUM_NODES-1:0] rise;
  logic [NUM_NODES-1:0] fall;
  logic [NUM_NODES-1:0] low_seen;
  logic [NUM_NODES-1:0] unfinished;
  logic [NUM_NODES-1:0] overrun_due;
  logic end_normal;
  logic end_early;
  logic compact;

  assign accept = start_cmd && !busy && cfg.cores != '0 && cfg.seed != '0 &&
      (cfg.cores & i_node_blocked) == '0;
  assign load_first = shift_en && !shift_prev_r;
  assign load_index = load_first ? loads_r + 1'b1 : loads_r;
  assign shifts = !shift_en ? shifts_r : load_first ? COUNT_W'(1) : shifts_r + 1'b1;
  assign wait_now = shift_prev_r ? '0 : wait_r;
  assign capturing = busy && !shift_en && loads_r != '0;
  assign rise = capture_req & ~request_prev_r;
  assign fall = ~capture_req & request_prev_r;
  assign low_seen = low_seen_r | ~i_capture_ack;
  assign unfinished = run_r.cores & ~finished_r;
  assign overrun_due = (risen_r != '0) ? unfinished :
      ((low_seen_r | ~run_r.cores) == '1) ? run_r.cores : run_r.cores & ~low_seen_r;
  assign end_normal = busy_prev_r && !busy && shift_prev_r;
  assign end_early = busy_prev_r && !busy && !shift_prev_r;
  assign compact = shift_en && load_index >= COUNT_W'(2);

  always_ff @(posedge clk) begin
    busy_prev_r <= i_rst_n && busy;
    shift_prev_r <= i_rst_n && shift_en;
    own_prev_r <= i_rst_n ? own : '0;
    request_prev_r <= i_rst_n ? capture_req : '0;
    ack_prev_r <= i_capture_ack;
    accept_r <= i_rst_n && accept;
    accept_late_r <= i_rst_n && accept_r;
    if (!i_rst_n) begin
      run_r <= '0;
      loads_r <= '0;
      shifts_r <= '0;
      wait_r <= '0;
      low_seen_r <= '0;
      risen_r <= '0;
      risen_twice_r <= '0;
      finished_r <= '0;
    end else if (accept) begin
      run_r <= cfg;
      loads_r <= '0;
      shifts_r <= '0;
      wait_r <= '0;
      low_seen_r <= '0;
      risen_r <= '0;
      risen_twice_r <= '0;
      finished_r <= '0;
    end else if (shift_en) begin
      if (load_first) loads_r <= loads_r + 1'b1;
      shifts_r <= shifts;
      wait_r <= '0;
      low_seen_r <= '0;
      risen_r <= '0;
      risen_twice_r <= '0;
      finished_r <= '0;
    end else begin
      if (capturing && wait_now <= WAIT_W'(run_r.window)) wait_r <= wait_now + 1'b1;
      if (risen_r == '0) low_seen_r <= low_seen;
      risen_r <= risen_r | rise;
      risen_twice_r <= risen_twice_r | (risen_r & rise);
      finished_r <= finished_r | (capture_req & i_capture_ack);
    end
  end

  // REFERENCE GENERATOR AND SIGNATURES
  always_ff @(posedge clk) begin
    if (accept) begin
      prpg_r <= cfg.seed;
    end else if (shift_en) begin
      prpg_r <= galois_step(prpg_r);
    end
    if (!i_rst_n || accept) begin
      misr_a_r <= '0;
      misr_b_r <= '0;
    end else if (compact) begin
      if (run_r.cores[CORE_A]) misr_a_r <= galois_step(misr_a_r) ^ MISR_W'(i_scan_out[CORE_A]);
      if (run_r.cores[CORE_B]) misr_b_r <= galois_step(misr_b_r) ^ MISR_W'(i_scan_out[CORE_B]);
    end
  end

  // REACHED STATES
  always_ff @(posedge clk) begin
    if (started_r && i_rst_n) begin
      c_full_run : cover (end_normal && loads_r == COUNT_W'(PATTERNS_MAX + 2) &&
                          shifts_r == COUNT_W'(LENGTH_MAX + 1) && run_r.cores == CORES_ALLOWED);
      c_overrun_acked : cover (end_early && status.overrun == NUM_NODES'(1 << CORE_B) &&
                               run_r.cores == CORES_ALLOWED && risen_r != '0);
      c_overrun_low : cover (end_early && status.overrun != '0 && risen_r == '0);
      c_slow_load : cover (load_first && loads_r == 2'd1 && wait_r > 9'd3);
    end
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (started_r && i_rst_n) begin
      // start and ownership
      a_busy_rise : assert (!busy || busy_prev_r || accept_r);
      a_accepted_runs : assert (!accept_r || busy);
      a_first_load : assert (!accept_late_r || shift_en);
      a_own : assert (own == (busy ? run_r.cores : '0));
      a_switch_quiet : assert ((own ^ own_prev_r) == '0 ||
                               (!scan_en && !shift_en && (capture_req & (own ^ own_prev_r)) == '0));
      a_scan_en : assert (scan_en == shift_en);
      a_shift_owned : assert (!shift_en || busy);

      // shifts
      a_no_shift_in_request : assert (!shift_en || capture_req == '0);
      a_shifts_per_load : assert (!shift_en || shifts <= COUNT_W'(run_r.length) + 1'b1);
      a_load_complete : assert (!(shift_prev_r && !shift_en) ||
                                shifts_r == COUNT_W'(run_r.length) + 1'b1);
      a_loads_per_run : assert (!load_first || loads_r <= COUNT_W'(run_r.patterns) + 1'b1);
      a_scan_in : assert (!shift_en || scan_in == phase_shift(prpg_r));

      // one capture between loads
      a_request_owned : assert ((capture_req & ~own) == '0);
      a_request_in_capture : assert (rise == '0 ||
                                     (capturing && loads_r <= COUNT_W'(run_r.patterns) + 1'b1));
      a_requests_together : assert (rise == '0 || rise == run_r.cores);
      a_request_after_low : assert (rise == '0 || (low_seen_r | ~run_r.cores) == '1);
      a_request_on_time : assert (!(busy && capturing && risen_r == '0 && wait_now != '0 &&
                                    wait_now <= WAIT_W'(run_r.window) &&
                                    (low_seen_r | ~run_r.cores) == '1) || rise != '0);
      a_request_held : assert (!busy || (fall & ~ack_prev_r) == '0);
      a_request_drops : assert ((request_prev_r & ack_prev_r & capture_req) == '0);
      a_one_capture : assert (!load_first || loads_r == '0 ||
                              ((risen_r == run_r.cores) && risen_twice_r == '0 &&
                               finished_r == run_r.cores));
      a_no_capture_first : assert (!load_first || loads_r != '0 || risen_r == '0);
      a_load_on_time : assert (!(capturing && risen_r != '0 && unfinished == '0));

      // bound and overrun
      a_capture_bound : assert (!capturing || wait_now <= WAIT_W'(run_r.window));
      a_end_normal : assert (!end_normal || (loads_r == COUNT_W'(run_r.patterns) + 2'd2 &&
                                             risen_r == '0 && status.overrun == '0));
      a_end_early_time : assert (!end_early ||
                                 (loads_r != '0 && wait_now == WAIT_W'(run_r.window) + 1'b1));
      a_end_early_cause : assert (!end_early || unfinished != '0);
      a_end_early_flagged : assert (!end_early || status.overrun != '0);
      a_overrun_cores : assert (!end_early || status.overrun == overrun_due);
      a_end_requests_low : assert (!end_early || capture_req == '0);
      a_overrun_held : assert (!busy || status.overrun == '0);

      // signatures
      a_misr_a : assert (!(busy || busy_prev_r) || u_lbist.misr_r[CORE_A] == misr_a_r);
      a_misr_b : assert (!(busy || busy_prev_r) || u_lbist.misr_r[CORE_B] == misr_b_r);
    end
  end

  // INDUCTION INVARIANTS
  // The capture window's bound is proved by induction, because PDR steps through every count of
  // the window. These relations tie the observer to the unit's counters so that it holds.
  always_ff @(posedge clk) begin
    if (started_r && i_rst_n) begin
      a_run_size : assert (!busy || ((run_r.cores & ~CORES_ALLOWED) == '0 &&
                                     run_r.length <= LENGTH_MAX && run_r.patterns <= PATTERNS_MAX));
      a_cfg_held : assert (!busy || (cfg.cores == run_r.cores && cfg.window == run_r.window &&
                                     cfg.length == run_r.length &&
                                     cfg.patterns == run_r.patterns));
      a_idle_still : assert (busy || (!shift_en && capture_req == '0 && u_lbist.step_r == '0));
      a_loads_match : assert (shift_en ?
                              LBIST_LOADS_W'(load_index) == u_lbist.loads_r + 1'b1 :
                              LBIST_LOADS_W'(loads_r) == u_lbist.loads_r);
      a_last_load : assert (!busy ||
                            (u_lbist.loads_r <= LBIST_LOADS_W'(run_r.patterns) + 1'b1 &&
                             u_lbist.last_load_r ==
                             (u_lbist.loads_r == LBIST_LOADS_W'(run_r.patterns) + 1'b1)));
      a_step_in_load : assert (!shift_en || u_lbist.step_r <= run_r.length);
      a_step_is_wait : assert (!capturing || u_lbist.step_r == STEP_W'(wait_now));
    end
  end

  for (genvar n = 0; n < NUM_NODES; n++) begin : g_other
    if (n != CORE_A && n != CORE_B) begin : g_unused
      always_ff @(posedge clk) begin
        if (started_r && i_rst_n && (busy || busy_prev_r)) begin
          a_misr_still : assert (u_lbist.misr_r[n] == '0);
        end
      end
    end
  end

endmodule
