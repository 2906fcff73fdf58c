// Test-access lock with a three-round cipher behind the TAP, driven from free pins.
module auth_harness
  import shk_pkg::*;
  import auth_formal_pkg::*;
(
  input logic clk,
  input logic i_rst_n,
  input logic i_trst_n,
  input logic i_tck,
  input logic i_tms,
  input logic i_tdi,
  input logic i_auth_enable,
  input logic [AUTH_KEY_W-1:0] i_auth_key,
  input logic [AUTH_BLOCK_W-1:0] i_auth_id,
  input logic i_nonce_valid,
  input logic [AUTH_BLOCK_W-1:0] i_nonce,
  input logic i_apb_relock,
  input logic i_setup_tdo
);

  // SIZE
  localparam int unsigned ROUNDS = 3;
  localparam int unsigned AGE_W = 3;
  localparam logic [AGE_W-1:0] AGE_READY = AGE_W'(ROUNDS + 2);

  // The reference is checked at full length against the published vectors when it is elaborated.
  localparam logic [AUTH_BLOCK_W-1:0] BLOCK_ONES = '1;
  localparam logic [AUTH_KEY_W-1:0] KEY_ONES = '1;

  if (encrypt(64'h0, 128'h0, AUTH_ROUNDS) != 64'h96db702a2e6900af ||
      encrypt(64'h0, KEY_ONES, AUTH_ROUNDS) != 64'h13238c710272a5d8 ||
      encrypt(BLOCK_ONES, 128'h0, AUTH_ROUNDS) != 64'h3c6019e5e5edd563 ||
      encrypt(BLOCK_ONES, KEY_ONES, AUTH_ROUNDS) != 64'h628d9fbd4218e5b4) begin : g_vectors
    $error("the reference cipher fails a published vector");
  end

  // DESIGN
  logic started_r;
  scan_strobe_t setup_scan;
  scan_strobe_t auth_scan;
  logic tap_owner;
  logic pinbus_en;
  logic auth_tdo;
  logic nonce_req;
  logic open;
  auth_status_t status;

  initial started_r = 1'b0;

  always_ff @(posedge clk) begin
    started_r <= 1'b1;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  shk_tap #(
    .AUTH_EN(1'b1)
  ) u_tap (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_trst_n(i_trst_n),
    .i_tck(i_tck),
    .i_tms(i_tms),
    .i_tdi(i_tdi),
    .o_tdo(),
    .o_tdo_en(),
    .o_scan(setup_scan),
    .i_scan_tdo(i_setup_tdo),
    .o_owner(tap_owner),
    .o_pinbus_en(pinbus_en),
    .i_auth_open(open),
    .o_auth_scan(auth_scan),
    .i_auth_tdo(auth_tdo)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  shk_auth #(
    .ROUNDS(ROUNDS)
  ) u_auth (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_auth_enable(i_auth_enable),
    .i_auth_key(i_auth_key),
    .i_auth_id(i_auth_id),
    .o_nonce_req(nonce_req),
    .i_nonce_valid(i_nonce_valid),
    .i_nonce(i_nonce),
    .i_scan(auth_scan),
    .o_tdo(auth_tdo),
    .i_apb_relock(i_apb_relock),
    .o_open(open),
    .o_status(status)
  );

  // The command and the response are read from the data register as it stands at Update-DR.
  auth_cmd_e command;
  logic [AUTH_BLOCK_W-1:0] field;

  assign command = auth_cmd_e'(u_auth.head_r[AUTH_CMD_W-1:0]);
  assign field = u_auth.field_r;

  // ENVIRONMENT
  // The key and the enable are static pins.
  logic [AUTH_KEY_W-1:0] key_r;
  logic enable_r;

  always_ff @(posedge clk) begin
    key_r <= i_auth_key;
    enable_r <= i_auth_enable;
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (started_r) begin
      assume (i_auth_key == key_r);
      assume (i_auth_enable == enable_r);
    end
  end

  // LOCK MODEL
  lock_state_e model_state;
  logic [1:0] model_failures;
  logic fresh;
  logic [AGE_W-1:0] age;
  logic ready;
  logic [AUTH_BLOCK_W-1:0] challenge;
  logic [AUTH_BLOCK_W-1:0] expected;
  logic challenged;
  logic matched;
  logic closed_prev_r;  // out of reset and not open in the last cycle
  logic out_prev_r;
  logic request_prev_r;

  /* verilator lint_off PINCONNECTEMPTY */
  auth_model #(
    .ROUNDS(ROUNDS),
    .AGE_W(AGE_W)
  ) u_model (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_auth_enable(i_auth_enable),
    .i_update(auth_scan.update),
    .i_command(command),
    .i_field(field),
    .i_apb_relock(i_apb_relock),
    .i_nonce_req(nonce_req),
    .i_nonce_valid(i_nonce_valid),
    .i_nonce(i_nonce),
    .i_expected(expected),
    .o_state(model_state),
    .o_failures(model_failures),
    .o_fresh(fresh),
    .o_age(age),
    .o_ready(ready),
    .o_load(),
    .o_challenge(challenge),
    .o_challenged(challenged),
    .o_matched(matched)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk) begin
    closed_prev_r <= i_rst_n && !open;
    out_prev_r <= i_rst_n && status.state == LOCK_OUT;
    request_prev_r <= i_rst_n && nonce_req;
  end

  // REFERENCE CIPHER
  // State after i rounds of the challenge, and the round key of round i + 1.
  logic [ROUNDS:0][AUTH_BLOCK_W-1:0] reference_state;
  logic [ROUNDS:0][AUTH_KEY_W-1:0] reference_key;

  assign reference_state[0] = challenge;
  assign reference_key[0] = i_auth_key;

  for (genvar i = 0; i < ROUNDS; i++) begin : g_round
    assign reference_state[i+1] = round_step(reference_state[i], reference_key[i]);
    assign reference_key[i+1] = next_key(reference_key[i], 5'(i + 1));
  end

  assign expected = reference_state[ROUNDS] ^
      reference_key[ROUNDS][AUTH_KEY_W-1:AUTH_KEY_W-AUTH_BLOCK_W];

  // CIPHER INVARIANTS
  // Induction needs the cipher's registers tied to the model: the round counter follows the
  // age of the challenge, and the state and key registers hold the reference's partial results.
  logic running;
  logic [AGE_W-1:0] round;
  logic [AUTH_BLOCK_W-1:0] cipher_state;
  logic [AUTH_KEY_W-1:0] cipher_key;

  assign running = fresh && age < AGE_READY;
  assign round = AGE_W'(u_auth.u_present.round_r);
  assign cipher_state = u_auth.u_present.state_r;
  assign cipher_key = u_auth.u_present.key_r;

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (started_r && i_rst_n) begin
      // lock state against the model
      a_state : assert (status.state == model_state);
      a_failures : assert (status.failures == model_failures);
      a_ready : assert (status.ready == ready);
      a_open : assert (open == (status.state == LOCK_OPEN));
      a_disabled_open : assert (i_auth_enable || open);

      // the lock opens only on a good response to a fresh challenge
      a_opened_by_match : assert (!(open && closed_prev_r) || matched);
      a_match_opens : assert (!matched || open);

      // three failures lock out for good
      a_out_at_three : assert ((status.state == LOCK_OUT) == (status.failures == 2'd3));
      a_out_sticky : assert (!out_prev_r || status.state == LOCK_OUT);

      // nothing reaches the setup network or the pins while not open
      a_locked_no_owner : assert (open || (!tap_owner && !pinbus_en));
      a_locked_no_strobes : assert (open || setup_scan == '0);
      a_reopened_no_pinbus : assert (!(open && closed_prev_r) || !pinbus_en);

      // nonce request only after a new-challenge command
      a_request_rise : assert (!nonce_req || request_prev_r || challenged);

      // cipher invariants
      h_request : assert (!(nonce_req && fresh));
      h_round : assert (round == (running ? age : '0));
      if (running) begin
        h_state : assert (cipher_state == reference_state[age-1'b1]);
        h_key : assert (cipher_key == reference_key[age-1'b1]);
      end
      if (ready) begin
        h_result : assert (cipher_state == expected);
        h_key_idle : assert (cipher_key[AUTH_KEY_W-1:AUTH_BLOCK_W] == '0);
      end
    end
  end

endmodule
