// PRESENT-128 encryption, one round per cycle, with the result compared in place.
module shk_auth_present
  import shk_pkg::*;
#(
  parameter int unsigned ROUNDS = AUTH_ROUNDS
) (
  input  logic clk,
  input  logic i_rst_n,
  input  logic i_start,                           // load the plaintext at the end of this cycle
  input  logic i_abort,
  input  logic [AUTH_BLOCK_W-1:0] i_plaintext,
  input  logic [AUTH_KEY_W-1:0] i_key,
  output logic o_done,                            // final key addition in this cycle
  input  logic [AUTH_BLOCK_W-1:0] i_response,
  output logic o_match                            // i_response equals the held state
);

  localparam int unsigned NIBBLES = AUTH_BLOCK_W / 4;
  localparam int unsigned ROUND_W = $clog2(ROUNDS + 2);
  localparam int unsigned COUNTER_W = 5;
  localparam int unsigned PLAYER_STEP = 16;
  localparam logic [ROUND_W-1:0] ROUND_FIRST = ROUND_W'(1);
  localparam logic [ROUND_W-1:0] ROUND_LAST = ROUND_W'(ROUNDS);
  localparam logic [ROUND_W-1:0] ROUND_FINAL = ROUND_W'(ROUNDS + 1);

  if (ROUNDS < 1 || ROUNDS > 31) begin : g_rounds_check
    $error("ROUNDS must be 1 to 31");
  end

  function automatic logic [3:0] sbox(input logic [3:0] x);
    case (x)
      4'h0: return 4'hC;
      4'h1: return 4'h5;
      4'h2: return 4'h6;
      4'h3: return 4'hB;
      4'h4: return 4'h9;
      4'h5: return 4'h0;
      4'h6: return 4'hA;
      4'h7: return 4'hD;
      4'h8: return 4'h3;
      4'h9: return 4'hE;
      4'hA: return 4'hF;
      4'hB: return 4'h8;
      4'hC: return 4'h4;
      4'hD: return 4'h7;
      4'hE: return 4'h1;
      default: return 4'h2;
    endcase
  endfunction

  // ROUND COUNTER
  // 0 is idle, 1 to ROUNDS are the rounds and ROUNDS + 1 is the final key addition.
  logic [ROUND_W-1:0] round_r;
  logic in_round;
  logic active;

  assign active = (round_r != '0);
  assign in_round = active && (round_r <= ROUND_LAST);
  assign o_done = (round_r == ROUND_FINAL);

  always_ff @(posedge clk) begin
    if (!i_rst_n || i_abort) begin
      round_r <= '0;
    end else if (i_start) begin
      round_r <= ROUND_FIRST;
    end else if (o_done) begin
      round_r <= '0;
    end else if (active) begin
      round_r <= round_r + ROUND_W'(1);
    end
  end

  // KEY SCHEDULE
  // The key register needs no hold, because it reloads the static key whenever no round runs.
  // Its round-key half loads the key only at start and is 0 otherwise, so the round XOR below
  // passes the state unchanged while idle and needs no mask. The one exception is the first
  // idle cycle after an abort, which XORs the last round key in once. A discard also clears
  // ready, so that state is never compared.
  logic [AUTH_KEY_W-1:0] key_r;
  logic [AUTH_KEY_W-1:0] key_load;
  logic [AUTH_KEY_W-1:0] key_rotated;
  logic [AUTH_KEY_W-1:0] key_nxt;
  logic [COUNTER_W-1:0] counter;

  assign counter = COUNTER_W'(round_r);

  always_comb begin
    key_rotated = {key_r[66:0], key_r[127:67]};
    key_nxt = key_rotated;
    key_nxt[127:124] = sbox(key_rotated[127:124]);
    key_nxt[123:120] = sbox(key_rotated[123:120]);
    key_nxt[66:62] = key_rotated[66:62] ^ counter;
  end

  assign key_load = {i_key[127:64] & {AUTH_BLOCK_W{i_start}}, i_key[63:0]};

  always_ff @(posedge clk) begin
    key_r <= in_round ? key_nxt : key_load;
  end

  // ROUND DATAPATH
  // The final key addition and the hold of the result share the keyed path.
  logic [AUTH_BLOCK_W-1:0] state_r;
  logic [AUTH_BLOCK_W-1:0] keyed;
  logic [AUTH_BLOCK_W-1:0] substituted;
  logic [AUTH_BLOCK_W-1:0] permuted;
  logic keep;

  assign keyed = state_r ^ key_r[127:64];
  assign keep = !in_round && !i_start;

  always_comb begin
    for (int n = 0; n < NIBBLES; n++) begin
      substituted[4*n+:4] = sbox(keyed[4*n+:4]);
    end
  end

  always_comb begin
    for (int i = 0; i < AUTH_BLOCK_W - 1; i++) begin
      permuted[(PLAYER_STEP*i)%(AUTH_BLOCK_W-1)] = substituted[i];
    end
    permuted[AUTH_BLOCK_W-1] = substituted[AUTH_BLOCK_W-1];
  end

  // One-hot selects, so that each bit is a single AND-OR.
  always_ff @(posedge clk) begin
    state_r <= ({AUTH_BLOCK_W{i_start}} & i_plaintext)
      | ({AUTH_BLOCK_W{in_round}} & permuted)
      | ({AUTH_BLOCK_W{keep}} & keyed);
  end

  // COMPARE
  // The match bit is the only signal that leaves the cipher state and the key.
  assign o_match = (i_response == state_r);

  // ASSERTIONS
  a_start_idle : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_start |-> !active);

  a_round_range : assert property (@(posedge clk) disable iff (!i_rst_n)
    round_r <= ROUND_FINAL);

  a_start_runs : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && i_start && !i_abort |=> round_r == ROUND_FIRST);

  a_round_steps : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && active && !o_done && !i_abort |=> round_r == $past(round_r) + ROUND_W'(1));

  a_idle_key_zero : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && !in_round && !i_start |=> key_r[127:64] == '0);

  a_done_after_last : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_done |-> $past(round_r) == ROUND_LAST && $past(i_rst_n) && !$past(i_abort));

  a_done_single : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && o_done |=> !o_done);

endmodule
