// Scheduler against four requesters that keep the request protocol and release within a bound.
module sched_harness
  import shk_pkg::*;
(
  input logic clk,
  input logic i_rst_n,
  input scan_ctl_t i_scan_ctl,
  input logic i_cfg_sel,
  input logic i_cfg_si,
  input logic i_status_sel,
  input logic i_status_si,
  input logic i_apb_cancel,
  input logic [NUM_CTRLS-1:0][MEMS_PER_CTRL-1:0] i_ctrl_members,
  input logic [NUM_NODES-1:0] i_lbist_cores,
  input logic [NUM_REQUESTERS-1:0] i_start,
  input logic [NUM_REQUESTERS-1:0] i_refuse,
  input logic [NUM_REQUESTERS-1:0] i_request,
  input logic [NUM_REQUESTERS-1:0] i_release
);

  // SIZE AND BOUNDS
  // Two members of each requester take part, which keeps the adders small. Every grant is
  // released within HOLD_MAX cycles, so a request waits for at most three such tests and is
  // granted within WAIT_MAX cycles of being made.
  localparam logic [MEMS_PER_CTRL-1:0] MEMBERS_USED = 8'b1000_0001;
  localparam int unsigned HOLD_MAX = 3;
  localparam int unsigned WAIT_MAX = 3 * HOLD_MAX + 1;
  localparam int unsigned AGE_W = 4;

  // DESIGN
  logic [NUM_REQUESTERS-1:0] over;
  logic [NUM_REQUESTERS-1:0] grant;
  logic cancel;
  sched_status_t status;
  logic started_r;

  initial started_r = 1'b0;

  always_ff @(posedge clk) begin
    started_r <= 1'b1;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  shk_sched u_sched (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_scan_ctl(i_scan_ctl),
    .i_cfg_sel(i_cfg_sel),
    .i_cfg_si(i_cfg_si),
    .o_cfg_so(),
    .i_status_sel(i_status_sel),
    .i_status_si(i_status_si),
    .o_status_so(),
    .i_apb_cancel(i_apb_cancel),
    .i_ctrl_members(i_ctrl_members),
    .i_lbist_cores(i_lbist_cores),
    .o_enable(),
    .o_over(over),
    .i_start(i_start),
    .i_refuse(i_refuse),
    .i_request(i_request),
    .o_grant(grant),
    .i_release(i_release),
    .o_cancel(cancel),
    .o_status(status)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  sched_cfg_t cfg;
  logic [NUM_REQUESTERS-1:0][RUN_WEIGHT_W-1:0] weight;

  assign cfg = sched_cfg_t'(u_sched.u_cfg_seg.o_value);
  assign weight = u_sched.weight;

  // REQUESTER MODEL
  // What the specification says each requester's state is: a request waits from the cycle after
  // it is made until its grant, and a grant runs until its release. before_r[k][r] records that
  // k was waiting when r asked, or asked in the same cycle with a lower number.
  logic [NUM_REQUESTERS-1:0] waiting_r;
  logic [NUM_REQUESTERS-1:0] running_r;
  logic [NUM_REQUESTERS-1:0][NUM_REQUESTERS-1:0] before_r;
  logic [NUM_REQUESTERS-1:0][AGE_W-1:0] age_r;  // cycles waited or held
  logic [NUM_REQUESTERS-1:0][RUN_WEIGHT_W-1:0] held_weight_r;
  logic [NUM_REQUESTERS-1:0] request_r;
  logic [NUM_REQUESTERS-1:0] grant_r;
  logic cancel_r;
  logic [NUM_REQUESTERS-1:0][MEMS_PER_CTRL-1:0] members;
  logic [NUM_REQUESTERS-1:0][MEMS_PER_CTRL-1:0] members_r;
  logic [NUM_REQUESTERS-1:0] arrive;
  logic [NUM_REQUESTERS-1:0] withdrawn;
  logic [NUM_REQUESTERS-1:0] stays;  // still waiting at the end of the cycle
  logic [BUDGET_W-1:0] held_total;
  logic active;

  assign members = {i_lbist_cores, i_ctrl_members};
  assign arrive = i_request & ~waiting_r & ~grant;
  assign withdrawn = NUM_REQUESTERS'(cancel) << REQ_LBIST;
  assign stays = waiting_r & ~grant & ~withdrawn;
  assign active = (waiting_r != '0) || (running_r != '0) || (i_request != '0);

  always_comb begin
    held_total = '0;
    for (int r = 0; r < NUM_REQUESTERS; r++) begin
      held_total = held_total + (running_r[r] ? BUDGET_W'(held_weight_r[r]) : '0);
    end
  end

  always_ff @(posedge clk) begin
    request_r <= i_rst_n ? i_request : '0;
    grant_r <= i_rst_n ? grant : '0;
    cancel_r <= i_rst_n && cancel;
    members_r <= members;
    if (!i_rst_n) begin
      waiting_r <= '0;
      running_r <= '0;
      age_r <= '0;
    end else begin
      waiting_r <= stays | (arrive & ~withdrawn);
      running_r <= grant | (running_r & ~i_release);
      for (int r = 0; r < NUM_REQUESTERS; r++) begin
        if (grant[r]) begin
          held_weight_r[r] <= weight[r];
          age_r[r] <= AGE_W'(1);
        end else if (arrive[r]) begin
          age_r[r] <= AGE_W'(1);
        end else if ((stays[r] || (running_r[r] && !i_release[r])) && age_r[r] != '1) begin
          age_r[r] <= age_r[r] + 1'b1;
        end
        for (int k = 0; k < NUM_REQUESTERS; k++) begin
          if (arrive[r]) begin
            before_r[k][r] <= stays[k] || (arrive[k] && k < r);
          end else if (arrive[k]) begin
            before_r[k][r] <= 1'b0;
          end
        end
      end
    end
  end

  // ENVIRONMENT
  // One strobe at a time, and the configuration written only while nothing waits or runs. A
  // request stays until its grant, or until a cancel for the logic BIST. A controller may ask in
  // the cycle of its release, and the logic BIST asks once per run. The members stay while a
  // request waits, and every start check has passed, so each request fits alone. Each grant is
  // released within HOLD_MAX cycles.
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    assume (int'(i_scan_ctl.capture) + int'(i_scan_ctl.shift) + int'(i_scan_ctl.update) <= 1);
    if (active || grant_r != '0) assume (!i_cfg_sel);
    for (int r = 0; r < NUM_REQUESTERS; r++) begin
      assume ((members[r] & ~MEMBERS_USED) == '0);
      if (request_r[r] && !grant_r[r] && !(r == REQ_LBIST && cancel_r)) assume (i_request[r]);
      if (request_r[r] && !grant_r[r]) assume (members[r] == members_r[r]);
      if (grant_r[r]) assume (!i_request[r]);
      if (running_r[r] && (!i_release[r] || r == REQ_LBIST)) assume (!i_request[r]);
      if (!running_r[r]) assume (!i_release[r]);
      if (i_request[r]) assume (!over[r]);
      if (running_r[r] && age_r[r] >= AGE_W'(HOLD_MAX - 1)) assume (i_release[r]);
    end
  end

  // PROPERTIES
  always_comb begin
    if (started_r && i_rst_n) begin
      a_total_within_budget : assert (!cfg.enable || status.total <= cfg.budget);
      a_total_released_once : assert (status.total == held_total);
      a_running_matches : assert (status.running == running_r);
      a_waiting_matches : assert (status.waiting == waiting_r);
      a_one_grant : assert (!cfg.enable || ((grant & (grant - 1'b1)) == '0));
      a_grant_waiting : assert (!cfg.enable || ((grant & ~waiting_r) == '0));
    end
  end

  for (genvar r = 0; r < NUM_REQUESTERS; r++) begin : g_requester
    always_comb begin
      if (started_r && i_rst_n) begin
        a_weight_stored : assert (!running_r[r] || (u_sched.granted_r[r] == held_weight_r[r]));
        a_waiting_asked : assert (!waiting_r[r] || (cfg.enable && request_r[r] && !grant_r[r]));
      end
    end

    begin : g_bound
      // What is still ahead of a waiting request: the rest of each running test, and a whole
      // test for each request before it. It shrinks by one each cycle in which it waits.
      logic [AGE_W+2:0] debt;

      always_comb begin
        debt = (AGE_W + 3)'(age_r[r]);
        for (int k = 0; k < NUM_REQUESTERS; k++) begin
          if (k != r && running_r[k]) begin
            debt = debt + (AGE_W + 3)'(HOLD_MAX) - (AGE_W + 3)'(age_r[k]);
          end else if (k != r && waiting_r[k] && before_r[k][r]) begin
            debt = debt + (AGE_W + 3)'(HOLD_MAX);
          end
        end
      end

      always_comb begin
        if (started_r && i_rst_n) begin
          a_wait_bounded : assert (!waiting_r[r] || age_r[r] <= AGE_W'(WAIT_MAX));
          a_debt_bounded : assert (!waiting_r[r] || debt <= (AGE_W + 3)'(WAIT_MAX));
          a_hold_age : assert (!running_r[r] ||
                               (age_r[r] >= AGE_W'(1) && age_r[r] <= AGE_W'(HOLD_MAX - 1)));
        end
      end
    end

    for (genvar k = 0; k < NUM_REQUESTERS; k++) begin : g_other
      if (k != r) begin : g_pair
        always_comb begin
          if (started_r && i_rst_n) begin
            a_grant_in_order : assert (!(cfg.enable && grant[r] && waiting_r[k] &&
                                         before_r[k][r]));
            a_order_recorded : assert (!(waiting_r[k] && waiting_r[r]) ||
                                       (before_r[k][r] == u_sched.ahead[k][r]));
            a_order_total : assert (!(waiting_r[k] && waiting_r[r]) ||
                                    (before_r[k][r] != before_r[r][k]));
          end
        end

        for (genvar m = 0; m < NUM_REQUESTERS; m++) begin : g_third
          if (m != r && m != k) begin : g_triple
            always_comb begin
              if (started_r && i_rst_n) begin
                a_order_transitive : assert (!(waiting_r[k] && waiting_r[m] && waiting_r[r] &&
                                               before_r[k][m] && before_r[m][r]) ||
                                             before_r[k][r]);
              end
            end
          end
        end
      end
    end
  end

endmodule
