// Logic BIST runs against the loads, captures, window and signatures that the configuration gives.
`timescale 1ns / 1ps

module lbist_check
  import shk_pkg::*;
  import lbist_formal_pkg::*;
(
  input logic clk,
  input logic i_rst_n,
  input lbist_cfg_t cfg,
  input logic start_cmd,
  input logic [NUM_NODES-1:0] i_node_blocked,
  input logic [NUM_NODES-1:0] o_own,
  input logic [CHANNELS-1:0] o_scan_in,
  input logic o_scan_en,
  input logic o_shift_en,
  input logic [NUM_NODES-1:0] o_capture_req,
  input logic [NUM_NODES-1:0][CHANNELS-1:0] i_scan_out,
  input logic [NUM_NODES-1:0] i_capture_ack,
  input lbist_status_t o_status,
  input logic [NUM_NODES-1:0][MISR_W-1:0] misr,
  input logic i_sched_enable,
  input logic i_sched_over,
  input logic o_sched_request,
  input logic i_sched_grant,
  input logic i_sched_cancel
);

  localparam int unsigned COUNT_W = 18;  // loads to N + 1 and shifts to L, with room to overshoot
  localparam int unsigned WAIT_W = WINDOW_W + 1;
  localparam int unsigned SINCE_W = 4;
  // With the scheduler on, the request comes in cycle u + 10 of a start in cycle u.
  localparam logic [SINCE_W-1:0] REQUEST_DELAY_ON = SINCE_W'(10);

  // RUN OBSERVER
  logic busy;
  logic accept;
  logic accept_r;
  logic accept_late_r;
  lbist_cfg_t run_r;
  logic busy_prev_r;
  logic shift_prev_r;
  logic [NUM_NODES-1:0] own_prev_r;
  logic [NUM_NODES-1:0] request_prev_r;
  logic [NUM_NODES-1:0] ack_prev_r;
  logic [COUNT_W-1:0] loads_r;  // loads begun in this run
  logic [COUNT_W-1:0] shifts_r;  // shifts of the current or last load
  logic [WAIT_W-1:0] wait_r;
  logic [NUM_NODES-1:0] low_seen_r;
  logic [NUM_NODES-1:0] risen_r;
  logic [NUM_NODES-1:0] risen_twice_r;
  logic [NUM_NODES-1:0] finished_r;
  logic [PRPG_W-1:0] prpg_r;
  logic [NUM_NODES-1:0][MISR_W-1:0] misr_r;

  logic load_first;
  logic [COUNT_W-1:0] load_index;
  logic [COUNT_W-1:0] shifts;
  logic [COUNT_W-1:0] length;  // L
  logic [COUNT_W-1:0] patterns;  // N
  logic [WAIT_W-1:0] wait_now;
  logic [WAIT_W-1:0] window;
  logic capturing;
  logic [NUM_NODES-1:0] rise;
  logic [NUM_NODES-1:0] fall;
  logic [NUM_NODES-1:0] low_seen;
  logic [NUM_NODES-1:0] unfinished;
  logic [NUM_NODES-1:0] overrun_due;
  logic all_low_seen;
  logic end_normal;
  logic end_early;
  logic compact;
  logic [NUM_NODES-1:0] switched;
  logic misr_due;
  logic [NUM_NODES-1:0] misr_wrong;
  int unsigned misr_core;  // first core whose MISR differs
  logic granted_r;  // the run's first grant came in the cycle before
  logic grant_seen_r;
  logic cancel_end_r;
  logic sched_request_prev_r;
  logic [SINCE_W-1:0] since_r;  // cycles since the accepted start, saturating

  assign busy = o_status.busy;
  assign accept = start_cmd && !busy && cfg.cores != '0 && cfg.seed != '0 &&
      (cfg.cores & i_node_blocked) == '0 && !i_sched_over;
  assign length = COUNT_W'(run_r.length) + 1'b1;
  assign patterns = COUNT_W'(run_r.patterns) + 1'b1;
  assign window = WAIT_W'(run_r.window);
  assign load_first = o_shift_en && !shift_prev_r;
  assign load_index = load_first ? loads_r + 1'b1 : loads_r;
  assign shifts = !o_shift_en ? shifts_r : load_first ? COUNT_W'(1) : shifts_r + 1'b1;
  assign wait_now = shift_prev_r ? '0 : wait_r;
  assign capturing = busy && !o_shift_en && loads_r != '0;
  assign rise = o_capture_req & ~request_prev_r;
  assign fall = ~o_capture_req & request_prev_r;
  assign low_seen = low_seen_r | ~i_capture_ack;
  assign all_low_seen = (low_seen_r | ~run_r.cores) == '1;
  assign unfinished = run_r.cores & ~finished_r;
  assign end_normal = busy_prev_r && !busy && shift_prev_r;
  assign end_early = busy_prev_r && !busy && !shift_prev_r && !cancel_end_r;
  assign compact = o_shift_en && load_index >= COUNT_W'(2);
  assign switched = o_own ^ own_prev_r;
  assign misr_due = busy || busy_prev_r;

  always_comb begin
    misr_core = 0;
    for (int n = NUM_NODES - 1; n >= 0; n--) begin
      misr_wrong[n] = misr[n] != misr_r[n];
      if (misr_wrong[n]) misr_core = n;
    end
  end

  assign overrun_due = (risen_r != '0) ? unfinished :
      all_low_seen ? run_r.cores : run_r.cores & ~low_seen_r;

  // SCHEDULER
  // The first load starts in the cycle after the grant, and a cancel before it ends the run.
  always_ff @(posedge clk) begin
    granted_r <= i_rst_n && o_sched_request && i_sched_grant && !grant_seen_r;
    grant_seen_r <= i_rst_n && !accept && (grant_seen_r || (o_sched_request && i_sched_grant));
    cancel_end_r <= i_rst_n && i_sched_cancel && busy && !o_shift_en && loads_r == '0;
    sched_request_prev_r <= i_rst_n && o_sched_request;
    if (accept) begin
      since_r <= '0;
    end else if (since_r != '1) begin
      since_r <= since_r + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    busy_prev_r <= i_rst_n && busy;
    shift_prev_r <= i_rst_n && o_shift_en;
    own_prev_r <= i_rst_n ? o_own : '0;
    request_prev_r <= i_rst_n ? o_capture_req : '0;
    ack_prev_r <= i_capture_ack;
    accept_r <= i_rst_n && accept;
    accept_late_r <= i_rst_n && accept_r;
    if (!i_rst_n || accept) begin
      if (accept) run_r <= cfg;
      loads_r <= '0;
      shifts_r <= '0;
      wait_r <= '0;
      low_seen_r <= '0;
      risen_r <= '0;
      risen_twice_r <= '0;
      finished_r <= '0;
    end else if (o_shift_en) begin
      if (load_first) loads_r <= loads_r + 1'b1;
      shifts_r <= shifts;
      wait_r <= '0;
      low_seen_r <= '0;
      risen_r <= '0;
      risen_twice_r <= '0;
      finished_r <= '0;
    end else begin
      if (capturing && wait_now <= window) wait_r <= wait_now + 1'b1;
      if (risen_r == '0) low_seen_r <= low_seen;
      risen_r <= risen_r | rise;
      risen_twice_r <= risen_twice_r | (risen_r & rise);
      finished_r <= finished_r | (o_capture_req & i_capture_ack);
    end
  end

  // REFERENCE GENERATOR AND SIGNATURES
  always_ff @(posedge clk) begin
    if (accept) begin
      prpg_r <= cfg.seed;
    end else if (o_shift_en) begin
      prpg_r <= galois_step(prpg_r);
    end
    if (!i_rst_n || accept) begin
      misr_r <= '0;
    end else if (compact) begin
      for (int n = 0; n < NUM_NODES; n++) begin
        if (run_r.cores[n]) misr_r[n] <= galois_step(misr_r[n]) ^ MISR_W'(i_scan_out[n]);
      end
    end
  end

  // START AND OWNERSHIP
  a_busy_rise : assert property (@(posedge clk) disable iff (!i_rst_n)
    busy && !busy_prev_r |-> accept_r)
  else $error("logic BIST: busy rose without an accepted start");

  a_accepted_runs : assert property (@(posedge clk) disable iff (!i_rst_n)
    accept_r |-> busy)
  else $error("logic BIST: start with cores %b accepted but not run", $sampled(run_r.cores));

  a_first_load : assert property (@(posedge clk) disable iff (!i_rst_n)
    granted_r |-> o_shift_en && loads_r == '0)
  else $error("logic BIST: the first load did not start in the cycle after the grant");

  a_first_load_granted : assert property (@(posedge clk) disable iff (!i_rst_n)
    load_first && loads_r == '0 |-> granted_r)
  else $error("logic BIST: the first load started without a grant");

  a_start_unscheduled : assert property (@(posedge clk) disable iff (!i_rst_n)
    accept_late_r && !i_sched_enable |-> o_shift_en)
  else $error("logic BIST: with the scheduler off the first load did not start two cycles after the start");

  a_request_time : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_sched_request && !sched_request_prev_r
    |-> since_r == (i_sched_enable ? REQUEST_DELAY_ON : SINCE_W'(1)) - 1'b1)
  else $error("logic BIST: request %0d cycles after the start", $sampled(since_r) + 1);

  a_cancel_end : assert property (@(posedge clk) disable iff (!i_rst_n)
    cancel_end_r |-> !busy && o_status.refused && !o_status.done && o_status.overrun == '0)
  else $error("logic BIST: a cancelled run left busy %0b refused %0b done %0b overrun %b",
              $sampled(busy), $sampled(o_status.refused), $sampled(o_status.done),
              $sampled(o_status.overrun));

  a_own : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_own == (busy ? run_r.cores : '0))
  else $error("logic BIST: owns cores %b, busy %0b with cores %b", $sampled(o_own), $sampled(busy),
              $sampled(run_r.cores));

  a_switch_quiet : assert property (@(posedge clk) disable iff (!i_rst_n)
    switched != '0 |-> !o_scan_en && !o_shift_en && (o_capture_req & switched) == '0)
  else $error("logic BIST: a control output is high while cores %b change hands",
              $sampled(switched));

  a_scan_en : assert property (@(posedge clk) disable iff (!i_rst_n) o_scan_en == o_shift_en)
  else $error("logic BIST: scan enable differs from shift enable");

  a_shift_owned : assert property (@(posedge clk) disable iff (!i_rst_n) o_shift_en |-> busy)
  else $error("logic BIST: shift outside a run");

  // SHIFTS
  a_no_shift_in_request : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_shift_en |-> o_capture_req == '0)
  else $error("logic BIST: shift while requests %b are high", $sampled(o_capture_req));

  a_shifts_per_load : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_shift_en |-> shifts <= length)
  else $error("logic BIST: load %0d has more than %0d shifts", $sampled(loads_r), $sampled(length));

  a_load_complete : assert property (@(posedge clk) disable iff (!i_rst_n)
    shift_prev_r && !o_shift_en |-> shifts_r == length)
  else $error("logic BIST: load %0d ended after %0d of %0d shifts", $sampled(loads_r),
              $sampled(shifts_r), $sampled(length));

  a_loads_per_run : assert property (@(posedge clk) disable iff (!i_rst_n)
    load_first |-> loads_r <= patterns)
  else $error("logic BIST: more than %0d loads", $sampled(patterns + 1));

  a_scan_in : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_shift_en |-> o_scan_in == phase_shift(prpg_r))
  else $error("logic BIST: scan-in %h, the generator gives %h", $sampled(o_scan_in),
              $sampled(phase_shift(prpg_r)));

  // ONE CAPTURE BETWEEN LOADS
  a_request_owned : assert property (@(posedge clk) disable iff (!i_rst_n)
    (o_capture_req & ~o_own) == '0)
  else $error("logic BIST: request on cores %b it does not own", $sampled(o_capture_req & ~o_own));

  a_request_in_capture : assert property (@(posedge clk) disable iff (!i_rst_n)
    rise != '0 |-> capturing && loads_r <= patterns)
  else $error("logic BIST: requests %b rose outside a capture", $sampled(rise));

  a_requests_together : assert property (@(posedge clk) disable iff (!i_rst_n)
    rise != '0 |-> rise == run_r.cores)
  else $error("logic BIST: requests %b rose, cores %b selected", $sampled(rise),
              $sampled(run_r.cores));

  a_request_after_low : assert property (@(posedge clk) disable iff (!i_rst_n)
    rise != '0 |-> all_low_seen)
  else $error("logic BIST: requests rose before acknowledges %b were seen low",
              $sampled(run_r.cores & ~low_seen_r));

  a_request_on_time : assert property (@(posedge clk) disable iff (!i_rst_n)
    capturing && risen_r == '0 && wait_now != '0 && wait_now <= window && all_low_seen
    |-> rise != '0)
  else $error("logic BIST: requests late, %0d cycles after the load", $sampled(wait_now));

  a_request_held : assert property (@(posedge clk) disable iff (!i_rst_n)
    busy |-> (fall & ~ack_prev_r) == '0)
  else $error("logic BIST: requests %b fell without an acknowledge", $sampled(fall & ~ack_prev_r));

  a_request_drops : assert property (@(posedge clk) disable iff (!i_rst_n)
    (request_prev_r & ack_prev_r & o_capture_req) == '0)
  else $error("logic BIST: requests %b held after their acknowledge",
              $sampled(request_prev_r & ack_prev_r & o_capture_req));

  a_one_capture : assert property (@(posedge clk) disable iff (!i_rst_n)
    load_first && loads_r != '0
    |-> risen_r == run_r.cores && risen_twice_r == '0 && finished_r == run_r.cores)
  else $error("logic BIST: load %0d starts after captures %b, twice %b, acknowledged %b",
              $sampled(loads_r + 1), $sampled(risen_r), $sampled(risen_twice_r),
              $sampled(finished_r));

  a_no_capture_first : assert property (@(posedge clk) disable iff (!i_rst_n)
    load_first && loads_r == '0 |-> risen_r == '0)
  else $error("logic BIST: capture before the first load");

  a_load_on_time : assert property (@(posedge clk) disable iff (!i_rst_n)
    capturing |-> !(risen_r != '0 && unfinished == '0))
  else $error("logic BIST: every core acknowledged but load %0d did not start",
              $sampled(loads_r + 1));

  // BOUND AND OVERRUN
  a_capture_bound : assert property (@(posedge clk) disable iff (!i_rst_n)
    capturing |-> wait_now <= window)
  else $error("logic BIST: capture %0d still open %0d cycles after its load", $sampled(loads_r),
              $sampled(wait_now));

  a_end_normal : assert property (@(posedge clk) disable iff (!i_rst_n)
    end_normal |-> loads_r == patterns + 1'b1 && risen_r == '0 && o_status.overrun == '0)
  else $error("logic BIST: run ended after %0d of %0d loads", $sampled(loads_r),
              $sampled(patterns + 1));

  a_end_early_time : assert property (@(posedge clk) disable iff (!i_rst_n)
    end_early |-> loads_r != '0 && wait_now == window + 1'b1)
  else $error("logic BIST: run ended %0d cycles after load %0d, window %0d", $sampled(wait_now),
              $sampled(loads_r), $sampled(window));

  a_end_early_cause : assert property (@(posedge clk) disable iff (!i_rst_n)
    end_early |-> unfinished != '0)
  else $error("logic BIST: run ended with overrun though every core acknowledged");

  a_end_early_flagged : assert property (@(posedge clk) disable iff (!i_rst_n)
    end_early |-> o_status.overrun != '0)
  else $error("logic BIST: run ended early with no overrun bit set");

  a_overrun_cores : assert property (@(posedge clk) disable iff (!i_rst_n)
    end_early |-> o_status.overrun == overrun_due)
  else $error("logic BIST: overrun %b, expected %b", $sampled(o_status.overrun),
              $sampled(overrun_due));

  a_end_requests_low : assert property (@(posedge clk) disable iff (!i_rst_n)
    end_early |-> o_capture_req == '0)
  else $error("logic BIST: requests %b high after an overrun", $sampled(o_capture_req));

  a_overrun_held : assert property (@(posedge clk) disable iff (!i_rst_n)
    busy |-> o_status.overrun == '0)
  else $error("logic BIST: overrun %b during a run", $sampled(o_status.overrun));

  // SIGNATURES
  a_misr : assert property (@(posedge clk) disable iff (!i_rst_n) misr_due |-> misr_wrong == '0)
  else $error("logic BIST: MISRs of cores %b differ, core %0d holds %h, expected %h",
              $sampled(misr_wrong), $sampled(misr_core), $sampled(misr[misr_core]),
              $sampled(misr_r[misr_core]));

  c_overrun : cover property (@(posedge clk) disable iff (!i_rst_n) end_early);
  c_two_captures : cover property (@(posedge clk) disable iff (!i_rst_n)
    load_first && loads_r == COUNT_W'(2));

endmodule

bind shk_lbist lbist_check u_lbist_check (
  .clk(clk),
  .i_rst_n(i_rst_n),
  .cfg(cfg),
  .start_cmd(start),
  .i_node_blocked(i_node_blocked),
  .o_own(o_own),
  .o_scan_in(o_scan_in),
  .o_scan_en(o_scan_en),
  .o_shift_en(o_shift_en),
  .o_capture_req(o_capture_req),
  .i_scan_out(i_scan_out),
  .i_capture_ack(i_capture_ack),
  .o_status(o_status),
  .misr(misr_r),
  .i_sched_enable(i_sched_enable),
  .i_sched_over(i_sched_over),
  .o_sched_request(o_sched_request),
  .i_sched_grant(i_sched_grant),
  .i_sched_cancel(i_sched_cancel)
);
