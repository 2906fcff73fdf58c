// Test-access lock: challenge, verify and lock state behind the AUTH instruction.
module shk_auth
  import shk_pkg::*;
#(
  parameter int unsigned ROUNDS = AUTH_ROUNDS  // cut down only in the proof
) (
  input  logic clk,
  input  logic i_rst_n,
  input  logic i_auth_enable,
  input  logic [AUTH_KEY_W-1:0] i_auth_key,
  input  logic [AUTH_BLOCK_W-1:0] i_auth_id,
  output logic o_nonce_req,
  input  logic i_nonce_valid,
  input  logic [AUTH_BLOCK_W-1:0] i_nonce,
  input  scan_strobe_t i_scan,
  output logic o_tdo,
  input  logic i_apb_relock,
  output logic o_open,
  output auth_status_t o_status
);

  localparam int unsigned HEAD_W = AUTH_DR_W - AUTH_BLOCK_W;
  localparam logic [1:0] FAILURES_MAX = 2'd3;

  // DATA REGISTER
  // Bits 7:0 hold the command and status, and bits 71:8 the field.
  logic [HEAD_W-1:0] head_r;
  logic [AUTH_BLOCK_W-1:0] field_r;
  logic identity_sel_r;
  logic ready_r;
  logic [1:0] failures_r;
  lock_state_e state_r;

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
    end else if (i_scan.capture) begin
      head_r <= {failures_r, state_r, ready_r, AUTH_CMD_W'(AUTH_NONE)};
    end else if (i_scan.shift) begin
      head_r <= {field_r[0], head_r[HEAD_W-1:1]};
    end
  end

  // The field needs no reset, because every Update-DR follows a Capture-DR. The challenge
  // register has no reset either, and captures as 0 until its first nonce.
  logic [AUTH_BLOCK_W-1:0] challenge_r;
  logic challenge_valid_r;
  logic capture_id;
  logic capture_challenge;
  logic field_load;
  logic [AUTH_BLOCK_W-1:0] field_nxt;

  assign capture_id = i_scan.capture && identity_sel_r;
  assign capture_challenge = i_scan.capture && !identity_sel_r && challenge_valid_r;
  assign field_load = i_scan.capture || i_scan.shift;

  // A plain enable, so that the field gets a clock gate.
  assign field_nxt = ({AUTH_BLOCK_W{capture_id}} & i_auth_id)
    | ({AUTH_BLOCK_W{capture_challenge}} & challenge_r)
    | ({AUTH_BLOCK_W{i_scan.shift}} & {i_scan.tdi, field_r[AUTH_BLOCK_W-1:1]});

  always_ff @(posedge clk) begin
    if (field_load) begin
      field_r <= field_nxt;
    end
  end

  assign o_tdo = head_r[0];

  // COMMANDS
  auth_cmd_e command;
  logic challenge_cmd;
  logic identity_cmd;
  logic verify_cmd;
  logic relock_cmd;
  logic relock;
  logic verify;

  assign command = auth_cmd_e'(head_r[AUTH_CMD_W-1:0]);
  assign challenge_cmd = i_scan.update && (command == AUTH_CHALLENGE);
  assign identity_cmd = i_scan.update && (command == AUTH_IDENTITY);
  assign verify_cmd = i_scan.update && (command == AUTH_VERIFY);
  assign relock_cmd = i_scan.update && (command == AUTH_RELOCK);

  // Verify and relock act only with the lock enabled, and verify only while not open.
  assign relock = i_auth_enable && (relock_cmd || i_apb_relock);
  assign verify = i_auth_enable && verify_cmd && (state_r != LOCK_OPEN);

  always_ff @(posedge clk) begin
    if (!i_rst_n || challenge_cmd || verify_cmd || relock_cmd) begin
      identity_sel_r <= 1'b0;
    end else if (identity_cmd) begin
      identity_sel_r <= 1'b1;
    end
  end

  // NONCE REQUEST
  // A new challenge in the same cycle as a relock is still requested, because the relock
  // only discards the challenge that was there before.
  logic nonce_req_r;
  logic take;
  logic discard;
  logic start;

  assign take = nonce_req_r && i_nonce_valid;
  assign discard = challenge_cmd || relock;
  assign start = take && !discard;

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      nonce_req_r <= 1'b0;
    end else if (challenge_cmd) begin
      nonce_req_r <= 1'b1;
    end else if (relock || take) begin
      nonce_req_r <= 1'b0;
    end
  end

  assign o_nonce_req = nonce_req_r;

  always_ff @(posedge clk) begin
    if (start) begin
      challenge_r <= i_nonce;
    end
  end

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      challenge_valid_r <= 1'b0;
    end else if (start) begin
      challenge_valid_r <= 1'b1;
    end
  end

  // CIPHER
  logic done;
  logic match;

  shk_auth_present #(
    .ROUNDS(ROUNDS)
  ) u_present (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_start(start),
    .i_abort(discard),
    .i_plaintext(i_nonce),
    .i_key(i_auth_key),
    .o_done(done),
    .i_response(field_r),
    .o_match(match)
  );

  // READY
  logic consume;

  assign consume = verify && ready_r;

  always_ff @(posedge clk) begin
    if (!i_rst_n || discard || consume) begin
      ready_r <= 1'b0;
    end else if (done) begin
      ready_r <= 1'b1;
    end
  end

  // LOCK STATE
  logic success;
  logic [1:0] failures_inc;

  assign success = verify && ready_r && match && (state_r == LOCK_LOCKED);
  assign failures_inc = (failures_r == FAILURES_MAX) ? FAILURES_MAX : failures_r + 2'd1;

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      state_r <= i_auth_enable ? LOCK_LOCKED : LOCK_OPEN;
      failures_r <= '0;
    end else if (relock) begin
      if (state_r == LOCK_OPEN) begin
        state_r <= LOCK_LOCKED;
      end
    end else if (success) begin
      state_r <= LOCK_OPEN;
      failures_r <= '0;
    end else if (verify) begin
      failures_r <= failures_inc;
      if (failures_inc == FAILURES_MAX) begin
        state_r <= LOCK_OUT;
      end
    end
  end

  assign o_open = (state_r == LOCK_OPEN);

  assign o_status.ready = ready_r;
  assign o_status.failures = failures_r;
  assign o_status.state = state_r;

  // ASSERTIONS
  a_req_held : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && nonce_req_r && !i_nonce_valid && !relock |=> nonce_req_r);

  a_req_after_challenge : assert property (@(posedge clk) disable iff (!i_rst_n)
    $rose(nonce_req_r) && $past(i_rst_n) |-> $past(challenge_cmd));

  a_req_drops_after_take : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && take && !challenge_cmd |=> !nonce_req_r);

  a_ready_after_rounds : assert property (@(posedge clk) disable iff (!i_rst_n)
    $rose(ready_r) && $past(i_rst_n) |-> $past(done) && !$past(discard));

  a_ready_on_time : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && start ##1 (!discard) [* ROUNDS + 1] |=> ready_r);

  a_open_after_match : assert property (@(posedge clk) disable iff (!i_rst_n)
    $rose(o_open) && $past(i_rst_n) |-> $past(success) && !$past(relock));

  a_match_opens : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && success && !relock |=> o_open && failures_r == '0);

  a_state_legal : assert property (@(posedge clk) disable iff (!i_rst_n)
    state_r inside {LOCK_OPEN, LOCK_LOCKED, LOCK_OUT});

  a_locked_out_at_three : assert property (@(posedge clk) disable iff (!i_rst_n)
    (failures_r == FAILURES_MAX) == (state_r == LOCK_OUT));

  a_locked_out_sticky : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && state_r == LOCK_OUT |=> state_r == LOCK_OUT);

  a_relock_wins : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && relock |=> !o_open && !ready_r && failures_r == $past(failures_r)
    && (state_r == LOCK_LOCKED || $past(state_r) == LOCK_OUT));

  a_verify_consumes : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && verify && ready_r |=> !ready_r);

  a_verify_fails : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && verify && !success && !relock
    |=> failures_r == ($past(failures_r) == FAILURES_MAX ? FAILURES_MAX : $past(failures_r) + 2'd1));

  a_open_verify_ignored : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && o_open && verify_cmd && !relock |=> o_open && ready_r == $past(ready_r || done));

  a_disabled_open : assert property (@(posedge clk) disable iff (!i_rst_n)
    !i_auth_enable && $past(i_rst_n) == 1'b0 |-> o_open);

  a_disabled_stays_open : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && !i_auth_enable && o_open |=> o_open && failures_r == '0);

endmodule
