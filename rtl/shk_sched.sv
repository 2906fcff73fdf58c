// Power-budgeted scheduler that grants March groups and logic BIST runs in arrival order.
module shk_sched
  import shk_pkg::*;
(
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
  input  logic i_apb_cancel,

  // what each requester would start
  input  logic [NUM_CTRLS-1:0][MEMS_PER_CTRL-1:0] i_ctrl_members,
  input  logic [NUM_NODES-1:0] i_lbist_cores,
  output logic o_enable,
  output logic [NUM_REQUESTERS-1:0] o_over,  // weighs more than the budget, 0 while disabled

  // requesters, controllers 0 to 2 then the logic BIST
  input  logic [NUM_REQUESTERS-1:0] i_start,  // a start that is not ignored
  input  logic [NUM_REQUESTERS-1:0] i_refuse,  // a start refused for its weight
  input  logic [NUM_REQUESTERS-1:0] i_request,  // held until granted
  output logic [NUM_REQUESTERS-1:0] o_grant,
  input  logic [NUM_REQUESTERS-1:0] i_release,
  output logic o_cancel,  // the waiting logic BIST run ends
  output sched_status_t o_status
);

  localparam sched_status_t STATUS_COMMANDS = '{cancel: 1'b1, default: '0};

  // Balanced sum of the weights of the members, 0 to 120.
  function automatic logic [RUN_WEIGHT_W-1:0] weight_sum(
      input logic [SCHED_MEMBERS-1:0] members,
      input logic [SCHED_MEMBERS-1:0][WEIGHT_W-1:0] weights);
    logic [3:0][WEIGHT_W:0] pairs;
    logic [1:0][WEIGHT_W+1:0] quads;
    for (int p = 0; p < 4; p++) begin
      pairs[p] = (members[2*p] ? (WEIGHT_W + 1)'(weights[2*p]) : '0) +
          (members[2*p+1] ? (WEIGHT_W + 1)'(weights[2*p+1]) : '0);
    end
    for (int q = 0; q < 2; q++) begin
      quads[q] = (WEIGHT_W + 2)'(pairs[2*q]) + (WEIGHT_W + 2)'(pairs[2*q+1]);
    end
    return RUN_WEIGHT_W'(quads[0]) + RUN_WEIGHT_W'(quads[1]);
  endfunction

  // CONFIGURATION SEGMENT
  logic [SCHED_CFG_W-1:0] cfg_value;
  sched_cfg_t cfg;

  shk_cfg_seg #(
    .WIDTH(SCHED_CFG_W),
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
    // verilator lint_off PINCONNECTEMPTY
    .o_written()
    // verilator lint_on PINCONNECTEMPTY
  );

  assign cfg = sched_cfg_t'(cfg_value);

  // SCHEDULER STATE
  logic [NUM_REQUESTERS-1:0] waiting_r;
  logic [NUM_REQUESTERS-1:0] running_r;
  logic [NUM_REQUESTERS-1:0] refused_r;
  logic [NUM_REQUESTERS-1:0][RUN_WEIGHT_W-1:0] granted_r;  // weight stored at the grant

  // STATUS SEGMENT
  sched_status_t status;
  // verilator lint_off UNUSEDSIGNAL
  logic [SCHED_STATUS_W-1:0] command;  // only cancel is a command
  // verilator lint_on UNUSEDSIGNAL
  logic [BUDGET_W-1:0] total;

  assign status = '{
      refused: refused_r,
      running: running_r,
      waiting: waiting_r,
      total: total,
      cancel: 1'b0
  };

  shk_cfg_status #(
    .WIDTH(SCHED_STATUS_W),
    .CMD_MASK(STATUS_COMMANDS)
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
    // verilator lint_on PINCONNECTEMPTY
    .o_command(command)
  );

  // WEIGHTS
  logic [NUM_REQUESTERS-1:0][RUN_WEIGHT_W-1:0] weight;

  for (genvar c = 0; c < NUM_CTRLS; c++) begin : g_ctrl_weight
    assign weight[c] = weight_sum(i_ctrl_members[c],
                                  cfg.collar_weight[c*MEMS_PER_CTRL+:MEMS_PER_CTRL]);
  end

  assign weight[REQ_LBIST] = weight_sum(i_lbist_cores, cfg.core_weight);

  always_comb begin
    for (int r = 0; r < NUM_REQUESTERS; r++) begin
      o_over[r] = cfg.enable && (BUDGET_W'(weight[r]) > cfg.budget);
    end
  end

  // RUNNING TOTAL
  always_comb begin
    total = '0;
    for (int r = 0; r < NUM_REQUESTERS; r++) begin
      total = total + (running_r[r] ? BUDGET_W'(granted_r[r]) : '0);
    end
  end

  // ARRIVAL ORDER
  // ahead[i][j] says that request i was made before request j, which matters only while both
  // wait. One flop per pair holds it, and requests made in one cycle go lowest index first.
  logic [NUM_REQUESTERS-1:0] arrive;
  logic [NUM_REQUESTERS-1:0][NUM_REQUESTERS-1:0] ahead;

  assign arrive = i_request & ~waiting_r;

  for (genvar i = 0; i < NUM_REQUESTERS; i++) begin : g_order_row
    assign ahead[i][i] = 1'b0;

    for (genvar j = i + 1; j < NUM_REQUESTERS; j++) begin : g_order_pair
      logic first_r;

      always_ff @(posedge clk) begin
        if (!i_rst_n) begin
          first_r <= 1'b0;
        end else if (arrive[j]) begin
          first_r <= 1'b1;
        end else if (arrive[i]) begin
          first_r <= 1'b0;
        end
      end

      assign ahead[i][j] = first_r;
      assign ahead[j][i] = !first_r;
    end
  end

  // GRANT
  logic [NUM_REQUESTERS-1:0] head;
  logic [RUN_WEIGHT_W-1:0] head_weight;
  logic fits;
  logic [NUM_REQUESTERS-1:0] grant;
  logic cancel;
  logic cancel_hit;

  always_comb begin
    head_weight = '0;
    for (int r = 0; r < NUM_REQUESTERS; r++) begin
      head[r] = waiting_r[r];
      for (int k = 0; k < NUM_REQUESTERS; k++) begin
        if (waiting_r[k] && ahead[k][r]) begin
          head[r] = 1'b0;
        end
      end
      if (head[r]) begin
        head_weight = head_weight | weight[r];
      end
    end
  end

  assign fits = ({1'b0, total} + (BUDGET_W + 1)'(head_weight)) <=
      (BUDGET_W + 1)'(cfg.budget);
  assign grant = cfg.enable ? (head & {NUM_REQUESTERS{fits}}) : i_request;

  // The grant of the logic BIST wins over a cancel in the same cycle.
  assign cancel = command[0] | i_apb_cancel;
  assign cancel_hit = cancel & ~grant[REQ_LBIST];

  // STATE UPDATE
  logic [NUM_REQUESTERS-1:0] cancelled;

  assign cancelled = NUM_REQUESTERS'(cancel_hit) << REQ_LBIST;

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      waiting_r <= '0;
      running_r <= '0;
      refused_r <= '0;
    end else begin
      waiting_r <= ((waiting_r & ~grant) | (arrive & {NUM_REQUESTERS{cfg.enable}})) & ~cancelled;
      running_r <= grant | (running_r & ~i_release);
      refused_r <= i_refuse | (refused_r & ~i_start);
    end
  end

  // Each stored weight is read only while its requester runs, so it needs no reset.
  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_REQUESTERS; r++) begin
      if (grant[r]) begin
        granted_r[r] <= weight[r];
      end
    end
  end

  // OUTPUTS
  assign o_enable = cfg.enable;
  assign o_grant = grant;
  assign o_cancel = cancel_hit;
  assign o_status = status;

  // ASSERTIONS
  // The budget bounds the total only while the configuration stays as it was at the grants,
  // so a configuration shifted while anything waits or runs turns that check off until idle.
  logic cfg_moved_r;

  always_ff @(posedge clk) begin
    if (!i_rst_n || ((waiting_r == '0) && (running_r == '0) && (i_request == '0))) begin
      cfg_moved_r <= 1'b0;
    end else if (i_cfg_sel && (i_scan_ctl.shift || i_scan_ctl.capture)) begin
      cfg_moved_r <= 1'b1;
    end
  end

  a_total_within_budget : assert property (@(posedge clk) disable iff (!i_rst_n)
    !cfg.enable || cfg_moved_r || (total <= cfg.budget));

  a_one_grant : assert property (@(posedge clk) disable iff (!i_rst_n)
    !cfg.enable || $onehot0(grant));

  a_grant_requested : assert property (@(posedge clk) disable iff (!i_rst_n)
    (grant & ~i_request) == '0);

  a_grant_not_running : assert property (@(posedge clk) disable iff (!i_rst_n)
    (grant & running_r & ~i_release) == '0);

  a_release_running : assert property (@(posedge clk) disable iff (!i_rst_n)
    (i_release & ~running_r) == '0);

  a_head_granted_when_idle : assert property (@(posedge clk) disable iff (!i_rst_n)
    !cfg.enable || cfg_moved_r || (running_r != '0) || (waiting_r == '0) || (grant != '0));

  for (genvar r = 0; r < NUM_REQUESTERS; r++) begin : g_order_assert
    for (genvar k = 0; k < NUM_REQUESTERS; k++) begin : g_other
      if (k != r) begin : g_pair
        a_grant_in_order : assert property (@(posedge clk) disable iff (!i_rst_n)
          !(cfg.enable && grant[r] && waiting_r[k] && ahead[k][r]));
      end
    end
  end

endmodule
