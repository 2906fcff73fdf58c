// Reference PRESENT-128 for the lock proof, with the round count as an argument.
package auth_formal_pkg;

  localparam int unsigned BLOCK_W = 64;
  localparam int unsigned KEY_W = 128;

  localparam logic [15:0][3:0] SBOX = {
    4'h2, 4'h1, 4'h7, 4'h4, 4'h8, 4'hF, 4'hE, 4'h3,
    4'hD, 4'hA, 4'h0, 4'h9, 4'hB, 4'h6, 4'h5, 4'hC
  };

  function automatic logic [BLOCK_W-1:0] substitute(input logic [BLOCK_W-1:0] value);
    logic [BLOCK_W-1:0] result;
    for (int n = 0; n < BLOCK_W / 4; n++) result[4*n+:4] = SBOX[value[4*n+:4]];
    return result;
  endfunction

  // Bit j moves to position 16j mod 63, and bit 63 stays.
  function automatic logic [BLOCK_W-1:0] permute(input logic [BLOCK_W-1:0] value);
    logic [BLOCK_W-1:0] result;
    for (int j = 0; j < BLOCK_W; j++) begin
      result[(j == BLOCK_W - 1) ? j : (16 * j) % (BLOCK_W - 1)] = value[j];
    end
    return result;
  endfunction

  // Round key i + 1 from round key i.
  function automatic logic [KEY_W-1:0] next_key(input logic [KEY_W-1:0] key,
                                                input logic [4:0] round);
    logic [KEY_W-1:0] rotated;
    rotated = {key[KEY_W-62:0], key[KEY_W-1:KEY_W-61]};
    rotated[127:124] = SBOX[rotated[127:124]];
    rotated[123:120] = SBOX[rotated[123:120]];
    rotated[66:62] = rotated[66:62] ^ round;
    return rotated;
  endfunction

  function automatic logic [KEY_W-1:0] round_key(input logic [KEY_W-1:0] key,
                                                 input int unsigned round);
    for (int i = 1; i < int'(round); i++) key = next_key(key, 5'(i));
    return key;
  endfunction

  function automatic logic [BLOCK_W-1:0] round_step(input logic [BLOCK_W-1:0] state,
                                                    input logic [KEY_W-1:0] key);
    return permute(substitute(state ^ key[KEY_W-1:KEY_W-BLOCK_W]));
  endfunction

  // State after the given number of full rounds, before the next key addition.
  function automatic logic [BLOCK_W-1:0] rounds_done(input logic [BLOCK_W-1:0] plaintext,
                                                     input logic [KEY_W-1:0] key,
                                                     input int unsigned rounds);
    logic [BLOCK_W-1:0] state;
    state = plaintext;
    for (int i = 1; i <= int'(rounds); i++) begin
      state = round_step(state, key);
      key = next_key(key, 5'(i));
    end
    return state;
  endfunction

  function automatic logic [BLOCK_W-1:0] encrypt(input logic [BLOCK_W-1:0] plaintext,
                                                 input logic [KEY_W-1:0] key,
                                                 input int unsigned rounds);
    logic [KEY_W-1:0] last;
    last = round_key(key, rounds + 1);
    return rounds_done(plaintext, key, rounds) ^ last[KEY_W-1:KEY_W-BLOCK_W];
  endfunction

endpackage
