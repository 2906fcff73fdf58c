// Logic BIST with one pattern generator for every core and one signature register per core.
module shk_lbist
  import shk_pkg::*;
(
  input  logic clk,
  input  logic i_rst_n,
  input  scan_ctl_t i_scan_ctl,
  input  logic i_cfg_sel,
  input  logic i_cfg_si,
  output logic o_cfg_so,
  input  logic i_status_sel,
  input  logic i_status_si,
  output logic o_status_so,
  input  logic i_sig_sel,
  input  logic i_sig_si,
  output logic o_sig_so,
  output logic o_sig_lock,
  input  logic [NUM_NODES-1:0] i_node_blocked,
  output logic [NUM_NODES-1:0] o_own,
  output logic [CHANNELS-1:0] o_scan_in,
  output logic o_scan_en,
  output logic o_shift_en,
  output logic [NUM_NODES-1:0] o_capture_req,
  input  logic [NUM_NODES-1:0][CHANNELS-1:0] i_scan_out,
  input  logic [NUM_NODES-1:0] i_capture_ack,
  output lbist_status_t o_status,
  output logic o_done_set,

  // power-budgeted scheduler
  input  logic i_sched_enable,
  output logic [NUM_NODES-1:0] o_sched_cores,
  input  logic i_sched_over,  // the selected cores weigh more than the budget
  output logic o_sched_start,  // a start that is not ignored
  output logic o_sched_refuse,  // refused for its weight
  output logic o_sched_request,
  input  logic i_sched_grant,
  output logic o_sched_release,
  input  logic i_sched_cancel  // withdraws the request, never in the cycle of a grant
);

  localparam int unsigned STEP_W = 16;  // shifts of a load, or cycles of a capture
  localparam logic [LBIST_STATUS_W-1:0] STATUS_COMMANDS = LBIST_STATUS_W'(1);
  localparam logic [STEP_W-1:0] REQUEST_STEP = STEP_W'(SCHED_CHECK_CYCLES + 1);

  // Galois step of the pattern generator and of the signature registers
  function automatic logic [PRPG_W-1:0] lfsr_step(input logic [PRPG_W-1:0] value,
                                                  input logic [PRPG_W-1:0] poly);
    return {value[PRPG_W-2:0], 1'b0} ^ (value[PRPG_W-1] ? poly : '0);
  endfunction

  // RUN STATE
  logic [NUM_NODES-1:0] own_r;
  logic shift_en_r;
  logic [NUM_NODES-1:0] request_r;
  logic [NUM_NODES-1:0] low_seen_r;  // acknowledge seen low since the end of the load
  logic [STEP_W-1:0] step_r;
  logic [LBIST_LOADS_W-1:0] loads_r;
  logic last_load_r;  // the load in progress, or the next one, is load N + 1
  logic done_r;
  logic refused_r;
  logic [NUM_NODES-1:0] overrun_r;
  logic [PRPG_W-1:0] prpg_r;
  logic [CHANNELS-1:0] scan_in_r;
  logic [NUM_NODES-1:0][MISR_W-1:0] misr_r;

  // CONFIGURATION SEGMENT
  logic [LBIST_CFG_W-1:0] cfg_value;
  lbist_cfg_t cfg;

  shk_cfg_seg #(
    .WIDTH(LBIST_CFG_W),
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

  assign cfg = lbist_cfg_t'(cfg_value);

  // STATUS SEGMENT
  lbist_status_t status;
  // verilator lint_off UNUSEDSIGNAL
  logic [LBIST_STATUS_W-1:0] command;  // only start is a command
  // verilator lint_on UNUSEDSIGNAL
  logic start;
  logic busy;

  assign busy = |own_r;

  assign status = '{
      loads: loads_r,
      overrun: overrun_r,
      refused: refused_r,
      done: done_r,
      busy: busy
  };

  shk_cfg_status #(
    .WIDTH(LBIST_STATUS_W),
    .CMD_MASK(STATUS_COMMANDS)
  ) u_status_seg (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_scan_ctl(i_scan_ctl),
    .i_sel(i_status_sel),
    .i_si(i_status_si),
    .o_so(o_status_so),
    .i_value({status, 1'b0}),
    // verilator lint_off PINCONNECTEMPTY
    .o_captured(),
    // verilator lint_on PINCONNECTEMPTY
    .o_command(command)
  );

  assign start = command[0];

  // START AND REFUSAL
  logic start_blocked;
  logic start_accept;
  logic start_refuse;

  assign start_blocked = (cfg.cores == '0) || (cfg.seed == '0) || |(cfg.cores & i_node_blocked) ||
      i_sched_over;
  assign start_accept = start && !busy && !start_blocked;
  assign start_refuse = start && !busy && start_blocked;

  // RUN PHASES
  // The phase follows from the outputs and the load count: the cycle after the
  // start has no load completed, and a capture has at least one.
  logic loads_zero;
  logic phase_first;
  logic phase_capture;
  logic phase_request;
  logic phase_wait;

  assign loads_zero = loads_r == '0;
  assign phase_first = busy && !shift_en_r && loads_zero;
  assign phase_capture = busy && !shift_en_r && !loads_zero;
  assign phase_request = |request_r;
  assign phase_wait = phase_capture && !phase_request;

  // SCHEDULER REQUEST
  // With the scheduler on, the request waits as long as a controller's start check, so that the
  // starts of one Update-DR request in one cycle. The step counter counts the wait.
  logic request_due;
  logic go;
  logic cancel_end;

  assign request_due = !i_sched_enable || (step_r == REQUEST_STEP);
  assign go = phase_first && request_due && i_sched_grant;
  assign cancel_end = phase_first && i_sched_cancel;

  // LOAD
  logic last_shift;
  logic run_complete;

  assign last_shift = shift_en_r && (step_r == cfg.length);
  assign run_complete = last_shift && last_load_r;

  // CAPTURE HANDSHAKE
  logic [NUM_NODES-1:0] low_seen;  // this cycle included
  logic all_low;
  logic all_acked;
  logic timeout;
  logic request_raise;
  logic load_next;
  logic overrun_end;
  logic run_end;
  logic [NUM_NODES-1:0] overrun_hit;

  assign low_seen = low_seen_r | ~i_capture_ack;
  assign all_low = &(low_seen | ~own_r);
  assign all_acked = &(~request_r | i_capture_ack);

  // The step counter restarts at the end of each load and also counts the
  // window. It never passes the window in a capture, so its low bits suffice.
  assign timeout = phase_capture && (step_r[WINDOW_W-1:0] == cfg.window);
  assign load_next = phase_request && all_acked;
  assign overrun_end = timeout && !load_next;
  assign request_raise = phase_wait && all_low && !timeout;
  assign run_end = run_complete || overrun_end;

  always_comb begin
    overrun_hit = '0;
    if (overrun_end) begin
      if (phase_request) begin
        overrun_hit = request_r & ~i_capture_ack;
      end else if (all_low) begin
        overrun_hit = own_r;
      end else begin
        overrun_hit = own_r & ~low_seen;
      end
    end
  end

  // NEXT STATE
  logic [NUM_NODES-1:0] own_nxt;
  logic shift_en_nxt;
  logic [NUM_NODES-1:0] request_nxt;
  logic [NUM_NODES-1:0] low_seen_nxt;
  logic [STEP_W-1:0] step_nxt;
  logic [LBIST_LOADS_W-1:0] loads_nxt;
  logic last_load_nxt;

  always_comb begin
    own_nxt = own_r;
    if (start_accept) begin
      own_nxt = cfg.cores;
    end else if (run_end || cancel_end) begin
      own_nxt = '0;
    end

    shift_en_nxt = go || load_next || (shift_en_r && !last_shift);

    if (request_raise) begin
      request_nxt = own_r;
    end else if (overrun_end) begin
      request_nxt = '0;
    end else begin
      request_nxt = request_r & ~i_capture_ack;
    end

    low_seen_nxt = phase_wait ? low_seen : '0;

    if ((shift_en_r && !last_shift) || (phase_capture && !load_next && !timeout)) begin
      step_nxt = step_r + 1'b1;
    end else if (phase_first && !go && !cancel_end) begin
      step_nxt = request_due ? step_r : step_r + 1'b1;
    end else begin
      step_nxt = '0;
    end

    loads_nxt = loads_r;
    last_load_nxt = last_load_r;
    if (start_accept) begin
      loads_nxt = '0;
      last_load_nxt = 1'b0;
    end else if (last_shift) begin
      loads_nxt = loads_r + 1'b1;
      last_load_nxt = loads_r == LBIST_LOADS_W'(cfg.patterns);
    end
  end

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      own_r <= '0;
      shift_en_r <= 1'b0;
      request_r <= '0;
      low_seen_r <= '0;
      step_r <= '0;
      loads_r <= '0;
      last_load_r <= 1'b0;
    end else begin
      own_r <= own_nxt;
      shift_en_r <= shift_en_nxt;
      request_r <= request_nxt;
      low_seen_r <= low_seen_nxt;
      step_r <= step_nxt;
      loads_r <= loads_nxt;
      last_load_r <= last_load_nxt;
    end
  end

  // STATUS
  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
      refused_r <= 1'b0;
      overrun_r <= '0;
    end else begin
      if (start_accept) begin
        done_r <= 1'b0;
        refused_r <= 1'b0;
        overrun_r <= '0;
      end else begin
        if (run_end) begin
          done_r <= 1'b1;
        end
        if (start_refuse || cancel_end) begin
          refused_r <= 1'b1;
        end
        overrun_r <= overrun_r | overrun_hit;
      end
    end
  end

  // PATTERN GENERATOR
  // The generator runs one step ahead of the scan-in register, so it holds the
  // state of the next shift across a capture. Every accepted start loads it, so
  // it has no reset.
  logic [CHANNELS-1:0] phase_out;

  always_comb begin
    for (int i = 0; i < CHANNELS; i++) begin
      phase_out[i] = prpg_r[i] ^ prpg_r[i+PHASE_TAP_1] ^ prpg_r[i+PHASE_TAP_2];
    end
  end

  always_ff @(posedge clk) begin
    if (start_accept) begin
      prpg_r <= cfg.seed;
    end else if (shift_en_nxt) begin
      prpg_r <= lfsr_step(prpg_r, PRPG_POLY);
    end
  end

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      scan_in_r <= '0;
    end else begin
      scan_in_r <= shift_en_nxt ? phase_out : '0;
    end
  end

  // SIGNATURES
  // The eight registers are also the signature segment, shifted in place with
  // core 0's bit 0 nearest TDO.
  logic compact;
  logic signature_shift;
  logic [NUM_NODES-1:0][MISR_W-1:0] misr_nxt;

  assign compact = shift_en_r && !loads_zero;
  assign signature_shift = i_sig_sel && i_scan_ctl.shift;

  always_comb begin
    misr_nxt = misr_r;
    if (signature_shift) begin
      misr_nxt = LBIST_SIG_W'({i_sig_si, misr_r} >> 1);
    end else if (start_accept) begin
      misr_nxt = '0;
    end else if (compact) begin
      for (int n = 0; n < NUM_NODES; n++) begin
        if (own_r[n]) begin
          misr_nxt[n] = lfsr_step(misr_r[n], MISR_POLY) ^ MISR_W'(i_scan_out[n]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      misr_r <= '0;
    end else begin
      misr_r <= misr_nxt;
    end
  end

  // OUTPUTS
  assign o_sig_so = misr_r[0][0];
  assign o_sig_lock = busy || start;
  assign o_own = own_r;
  assign o_scan_in = scan_in_r;
  assign o_scan_en = shift_en_r;
  assign o_shift_en = shift_en_r;
  assign o_capture_req = request_r;
  assign o_status = status;
  assign o_done_set = run_end || start_refuse || cancel_end;
  assign o_sched_cores = cfg.cores;
  assign o_sched_start = start && !busy;
  assign o_sched_refuse = start && !busy && i_sched_over;
  assign o_sched_request = phase_first && request_due;
  assign o_sched_release = run_end;

  // ASSERTIONS
  a_sched_request_held : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && o_sched_request && !i_sched_grant && !i_sched_cancel |=> o_sched_request);

  a_shift_only_owned : assert property (@(posedge clk) disable iff (!i_rst_n)
    shift_en_r |-> busy);

  a_no_request_in_shift : assert property (@(posedge clk) disable iff (!i_rst_n)
    !(shift_en_r && phase_request));

  a_request_only_owned : assert property (@(posedge clk) disable iff (!i_rst_n)
    (request_r & ~own_r) == '0);

  a_request_after_low : assert property (@(posedge clk) disable iff (!i_rst_n)
    $past(i_rst_n) && phase_request && !$past(phase_request)
    |-> $past(&(low_seen_r | ~i_capture_ack | ~own_r)));

  a_own_switch_quiet : assert property (@(posedge clk) disable iff (!i_rst_n)
    $past(i_rst_n) && (own_r != $past(own_r)) |-> !shift_en_r && (request_r == '0));

  a_own_from_idle : assert property (@(posedge clk) disable iff (!i_rst_n)
    $past(i_rst_n) && (own_r != $past(own_r)) |-> (own_r == '0) || ($past(own_r) == '0));

  a_start_accepted : assert property (@(posedge clk) disable iff (!i_rst_n)
    $past(i_rst_n) && busy && !$past(busy) |-> $past(start && (cfg.cores != '0) && (cfg.seed != '0)
                                   && ((cfg.cores & i_node_blocked) == '0)));

  a_start_refused : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && start && !busy && ((cfg.cores == '0) || (cfg.seed == '0)
                       || ((cfg.cores & i_node_blocked) != '0))
    |-> o_done_set ##1 refused_r && !busy);

  a_start_ignored_busy : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && start && busy |=> (refused_r == $past(refused_r)));

  a_first_cycle_quiet : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && start_accept |=> busy && !shift_en_r && (request_r == '0) && (scan_in_r == '0));

  a_overrun_at_timeout : assert property (@(posedge clk) disable iff (!i_rst_n)
    $past(i_rst_n) && (overrun_r & ~$past(overrun_r)) != '0 |-> $past(overrun_end));

  a_shift_after_grant : assert property (@(posedge clk) disable iff (!i_rst_n)
    $past(i_rst_n) && shift_en_r && loads_zero && !$past(shift_en_r) |-> $past(go));

  a_cancel_not_granted : assert property (@(posedge clk) disable iff (!i_rst_n)
    !(i_sched_cancel && i_sched_grant));

  a_scan_in_only_when_shifting : assert property (@(posedge clk) disable iff (!i_rst_n)
    !shift_en_r |-> scan_in_r == '0);

  a_signatures_still_in_run : assert property (@(posedge clk) disable iff (!i_rst_n)
    busy |-> !signature_shift);

  for (genvar n = 0; n < NUM_NODES; n++) begin : g_core_assert
    a_request_held : assert property (@(posedge clk) disable iff (!i_rst_n)
      i_rst_n && request_r[n] && !i_capture_ack[n] && !overrun_end |=> request_r[n]);

    a_request_drops_after_ack : assert property (@(posedge clk) disable iff (!i_rst_n)
      i_rst_n && request_r[n] && i_capture_ack[n] |=> !request_r[n]);

    a_unselected_signature_still : assert property (@(posedge clk) disable iff (!i_rst_n)
      i_rst_n && !own_r[n] && !signature_shift && !start_accept |=> misr_r[n] == $past(misr_r[n]));
  end

endmodule
