// Test-access lock against a model of its states, with its own PRESENT-128, and the TAP's gating.
`timescale 1ns / 1ps

module auth_check
  import shk_pkg::*;
#(
  parameter bit AUTH_EN = 1'b1
) (
  input logic clk,
  input logic i_rst_n,
  input logic i_auth_enable,
  input logic [AUTH_KEY_W-1:0] i_auth_key,
  input logic o_auth_nonce_req,
  input logic i_auth_nonce_valid,
  input logic [AUTH_BLOCK_W-1:0] i_auth_nonce,
  input scan_strobe_t auth_scan,
  input logic auth_relock,
  input logic auth_open,
  input auth_status_t auth_status,
  input scan_strobe_t tap_scan,
  input logic tap_owner,
  input logic pinbus_en
);

  localparam int unsigned AGE_W = 6;

  localparam logic [15:0][3:0] SBOX = {
    4'h2, 4'h1, 4'h7, 4'h4, 4'h8, 4'hF, 4'hE, 4'h3,
    4'hD, 4'hA, 4'h0, 4'h9, 4'hB, 4'h6, 4'h5, 4'hC
  };

  // PRESENT-128
  function automatic logic [AUTH_BLOCK_W-1:0] encrypt(input logic [AUTH_BLOCK_W-1:0] plaintext,
                                                      input logic [AUTH_KEY_W-1:0] key);
    logic [AUTH_BLOCK_W-1:0] state;
    logic [AUTH_BLOCK_W-1:0] substituted;
    state = plaintext;
    for (int round = 1; round <= AUTH_ROUNDS + 1; round++) begin
      state ^= key[AUTH_KEY_W-1:AUTH_KEY_W-AUTH_BLOCK_W];
      if (round > AUTH_ROUNDS) break;
      for (int n = 0; n < AUTH_BLOCK_W / 4; n++) substituted[4*n+:4] = SBOX[state[4*n+:4]];
      for (int j = 0; j < AUTH_BLOCK_W; j++) begin
        state[(j == AUTH_BLOCK_W - 1) ? j : (16 * j) % (AUTH_BLOCK_W - 1)] = substituted[j];
      end
      key = {key[66:0], key[127:67]};
      key[127:124] = SBOX[key[127:124]];
      key[123:120] = SBOX[key[123:120]];
      key[66:62] ^= 5'(round);
    end
    return state;
  endfunction

  // STATIC PINS
  // A change of i_auth_enable out of reset is a testbench fault, so it is named here. The
  // check samples i_rst_n instead of using disable iff, because a reset that is asserted in
  // the same step as the edge would otherwise hide a change made one cycle earlier.
  logic enable_at_reset_r;

  always_ff @(posedge clk) begin
    if (!i_rst_n) enable_at_reset_r <= i_auth_enable;
  end

  a_enable_static : assert property (@(posedge clk)
    i_rst_n |-> i_auth_enable == enable_at_reset_r)
  else $error("lock: i_auth_enable changed while i_rst_n was high");

  // TAP GATING
  logic closed_prev_r;  // out of reset and not open in the last cycle

  always_ff @(posedge clk) begin
    closed_prev_r <= i_rst_n && !auth_open;
  end

  a_locked_no_owner : assert property (@(posedge clk) disable iff (!i_rst_n)
    !auth_open |-> !tap_owner && !pinbus_en)
  else $error("lock: the TAP owns the network (%0b) or the pins (%0b) while not open",
              $sampled(tap_owner), $sampled(pinbus_en));

  a_locked_no_strobes : assert property (@(posedge clk) disable iff (!i_rst_n)
    !auth_open |-> tap_scan == '0)
  else $error("lock: setup network strobes %b while not open", $sampled(tap_scan));

  a_reopened_no_pinbus : assert property (@(posedge clk) disable iff (!i_rst_n)
    auth_open && closed_prev_r |-> !pinbus_en)
  else $error("lock: the pin-bus enable survived the locked state");

  if (!AUTH_EN) begin : g_open
    a_always_open : assert property (@(posedge clk) disable iff (!i_rst_n)
      auth_open && !o_auth_nonce_req && auth_status == '0)
    else $error("lock: built without the lock, yet closed or requesting a nonce");
  end else begin : g_model
    // The command and the response are read from the data register as it stands at Update-DR.
    auth_cmd_e command;
    logic [AUTH_BLOCK_W-1:0] field;

    assign command = auth_cmd_e'(g_auth.u_auth.head_r[AUTH_CMD_W-1:0]);
    assign field = g_auth.u_auth.field_r;

    // LOCK MODEL
    lock_state_e model_state;
    logic [1:0] model_failures;
    logic ready;
    logic load;
    logic [AUTH_BLOCK_W-1:0] expected_r;
    logic out_prev_r;
    logic request_prev_r;
    logic challenged;
    logic matched;

    /* verilator lint_off PINCONNECTEMPTY */
    auth_model #(
      .ROUNDS(AUTH_ROUNDS),
      .AGE_W(AGE_W)
    ) u_model (
      .clk(clk),
      .i_rst_n(i_rst_n),
      .i_auth_enable(i_auth_enable),
      .i_update(auth_scan.update),
      .i_command(command),
      .i_field(field),
      .i_apb_relock(auth_relock),
      .i_nonce_req(o_auth_nonce_req),
      .i_nonce_valid(i_auth_nonce_valid),
      .i_nonce(i_auth_nonce),
      .i_expected(expected_r),
      .o_state(model_state),
      .o_failures(model_failures),
      .o_fresh(),
      .o_age(),
      .o_ready(ready),
      .o_load(load),
      .o_challenge(),
      .o_challenged(challenged),
      .o_matched(matched)
    );
    /* verilator lint_on PINCONNECTEMPTY */

    always_ff @(posedge clk) begin
      out_prev_r <= i_rst_n && auth_status.state == LOCK_OUT;
      request_prev_r <= i_rst_n && o_auth_nonce_req;
      if (load) expected_r <= encrypt(i_auth_nonce, i_auth_key);
    end

    a_state : assert property (@(posedge clk) disable iff (!i_rst_n)
      auth_status.state == model_state)
    else $error("lock: state %0d, expected %0d", $sampled(auth_status.state),
                $sampled(model_state));

    a_failures : assert property (@(posedge clk) disable iff (!i_rst_n)
      auth_status.failures == model_failures)
    else $error("lock: failures %0d, expected %0d", $sampled(auth_status.failures),
                $sampled(model_failures));

    a_ready : assert property (@(posedge clk) disable iff (!i_rst_n) auth_status.ready == ready)
    else $error("lock: ready %0b, expected %0b", $sampled(auth_status.ready), $sampled(ready));

    a_open : assert property (@(posedge clk) disable iff (!i_rst_n)
      auth_open == (auth_status.state == LOCK_OPEN))
    else $error("lock: open %0b in state %0d", $sampled(auth_open), $sampled(auth_status.state));

    a_disabled_open : assert property (@(posedge clk) disable iff (!i_rst_n)
      !i_auth_enable |-> auth_open)
    else $error("lock: closed with the lock disabled");

    a_opened_by_match : assert property (@(posedge clk) disable iff (!i_rst_n)
      auth_open && closed_prev_r |-> matched)
    else $error("lock: opened without a matching response to a fresh challenge");

    a_match_opens : assert property (@(posedge clk) disable iff (!i_rst_n) matched |-> auth_open)
    else $error("lock: a matching response did not open the lock");

    a_out_at_three : assert property (@(posedge clk) disable iff (!i_rst_n)
      (auth_status.state == LOCK_OUT) == (auth_status.failures == 2'd3))
    else $error("lock: state %0d with %0d failures", $sampled(auth_status.state),
                $sampled(auth_status.failures));

    a_out_sticky : assert property (@(posedge clk) disable iff (!i_rst_n)
      out_prev_r |-> auth_status.state == LOCK_OUT)
    else $error("lock: left the locked-out state without a reset");

    a_request_rise : assert property (@(posedge clk) disable iff (!i_rst_n)
      o_auth_nonce_req && !request_prev_r |-> challenged)
    else $error("lock: nonce requested without a new-challenge command");

    c_opened : cover property (@(posedge clk) disable iff (!i_rst_n) auth_open && closed_prev_r);
    c_locked_out : cover property (@(posedge clk) disable iff (!i_rst_n)
      auth_status.state == LOCK_OUT);
  end

endmodule

bind shk_top auth_check #(
  .AUTH_EN(AUTH_EN)
) u_auth_check (
  .clk(clk),
  .i_rst_n(i_rst_n),
  .i_auth_enable(i_auth_enable),
  .i_auth_key(i_auth_key),
  .o_auth_nonce_req(o_auth_nonce_req),
  .i_auth_nonce_valid(i_auth_nonce_valid),
  .i_auth_nonce(i_auth_nonce),
  .auth_scan(auth_scan),
  .auth_relock(auth_relock),
  .auth_open(auth_open),
  .auth_status(auth_status),
  .tap_scan(tap_scan),
  .tap_owner(tap_owner),
  .pinbus_en(pinbus_en)
);
