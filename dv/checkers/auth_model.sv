// Reference states of the test-access lock, shared by its checker and its proof harness.
`timescale 1ns / 1ps

module auth_model
  import shk_pkg::*;
#(
  parameter int unsigned ROUNDS = AUTH_ROUNDS,
  parameter int unsigned AGE_W = 6,  // must hold ROUNDS + 2
  localparam logic [AGE_W-1:0] AGE_READY = AGE_W'(ROUNDS + 2)
) (
  input  logic clk,
  input  logic i_rst_n,
  input  logic i_auth_enable,
  input  logic i_update,  // Update-DR of the lock's data register
  input  auth_cmd_e i_command,
  input  logic [AUTH_BLOCK_W-1:0] i_field,
  input  logic i_apb_relock,
  input  logic i_nonce_req,
  input  logic i_nonce_valid,
  input  logic [AUTH_BLOCK_W-1:0] i_nonce,
  input  logic [AUTH_BLOCK_W-1:0] i_expected,  // encryption of o_challenge
  output lock_state_e o_state,
  output logic [1:0] o_failures,
  output logic o_fresh,  // a nonce was taken and is neither used nor discarded
  output logic [AGE_W-1:0] o_age,  // cycles since the nonce was taken, saturating
  output logic o_ready,
  output logic o_load,  // the nonce is taken as the new challenge in this cycle
  output logic [AUTH_BLOCK_W-1:0] o_challenge,
  output logic o_challenged,  // a new-challenge command in the last cycle
  output logic o_matched  // a verify in the last cycle matched and was not overridden
);

  lock_state_e state_r;
  logic [1:0] failures_r;
  logic fresh_r;
  logic [AGE_W-1:0] age_r;
  logic [AUTH_BLOCK_W-1:0] challenge_r;
  logic challenged_r;
  logic matched_r;

  // EVENTS
  logic ready;
  logic load;
  logic relock;
  logic challenge;
  logic verify;
  logic good;
  logic take;
  logic discard;

  assign relock = i_auth_enable && ((i_update && i_command == AUTH_RELOCK) || i_apb_relock);
  assign challenge = i_update && i_command == AUTH_CHALLENGE;
  assign verify = i_auth_enable && i_update && i_command == AUTH_VERIFY && state_r != LOCK_OPEN;
  assign ready = fresh_r && age_r >= AGE_READY;
  assign good = verify && ready && state_r == LOCK_LOCKED && i_field == i_expected;
  assign take = i_nonce_req && i_nonce_valid;
  assign discard = challenge || relock;
  assign load = take && !discard;

  // STATES
  always_ff @(posedge clk) begin
    challenged_r <= i_rst_n && challenge;
    matched_r <= i_rst_n && good && !relock;
    if (!i_rst_n) begin
      state_r <= i_auth_enable ? LOCK_LOCKED : LOCK_OPEN;
      failures_r <= '0;
      fresh_r <= 1'b0;
      age_r <= '0;
    end else begin
      if (relock) begin
        if (state_r == LOCK_OPEN) state_r <= LOCK_LOCKED;
      end else if (good) begin
        state_r <= LOCK_OPEN;
        failures_r <= '0;
      end else if (verify) begin
        if (failures_r != 2'd3) failures_r <= failures_r + 2'd1;
        if (failures_r >= 2'd2) state_r <= LOCK_OUT;
      end

      if (load) begin
        fresh_r <= 1'b1;
        age_r <= AGE_W'(1);
      end else if (discard || (verify && ready)) begin
        fresh_r <= 1'b0;
      end else if (age_r != '1) begin
        age_r <= age_r + 1'b1;
      end
    end
    if (load) challenge_r <= i_nonce;
  end

  // OUTPUTS
  assign o_state = state_r;
  assign o_failures = failures_r;
  assign o_fresh = fresh_r;
  assign o_age = age_r;
  assign o_ready = ready;
  assign o_load = load;
  assign o_challenge = challenge_r;
  assign o_challenged = challenged_r;
  assign o_matched = matched_r;

endmodule
