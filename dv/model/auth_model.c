/* PRESENT block cipher and the station's key derivation, for the test-access lock tests over DPI-C. */

/*
 * The cipher follows A. Bogdanov et al., "PRESENT: An Ultra-Lightweight Block
 * Cipher", CHES 2007: 31 rounds of round-key addition, S-box layer and bit
 * permutation, then a final key addition, with the 80-bit key schedule of
 * section 3 and the 128-bit key schedule of appendix II. The paper's test
 * vectors (appendix I) are for the 80-bit key, so the self-test runs them
 * through the same round function. The paper gives no vector for the 128-bit
 * key, so the 128-bit schedule is checked against the values collected in the
 * Cryptography Stack Exchange question "Where can I find test vectors for the
 * PRESENT cipher with a 128-bit key?", which independent implementations share.
 */

#include <stdint.h>
#include <stdio.h>

#define PRESENT_ROUNDS 31

static const uint8_t present_sbox[16] = {0xC, 0x5, 0x6, 0xB, 0x9, 0x0, 0xA, 0xD,
                                         0x3, 0xE, 0xF, 0x8, 0x4, 0x7, 0x1, 0x2};

/* KEY REGISTER */
/* Bits 127:64 in hi and 63:0 in lo. An 80-bit key sits in bits 79:0. */
typedef struct {
  uint64_t hi;
  uint64_t lo;
} key_reg_t;

static uint64_t sbox_layer(uint64_t state) {
  uint64_t out = 0;
  for (int n = 0; n < 16; n++) out |= (uint64_t)present_sbox[(state >> (4 * n)) & 0xF] << (4 * n);
  return out;
}

/* Bit i moves to 16 i mod 63, and bit 63 stays. */
static uint64_t p_layer(uint64_t state) {
  uint64_t out = 0;
  for (int i = 0; i < 64; i++) {
    int target = i == 63 ? 63 : (16 * i) % 63;
    out |= ((state >> i) & 1U) << target;
  }
  return out;
}

static uint64_t round_key_128(const key_reg_t *key) { return key->hi; }

static uint64_t round_key_80(const key_reg_t *key) {
  return ((key->hi & 0xFFFFU) << 48) | (key->lo >> 16);
}

/* Rotates left by 61, substitutes the top two nibbles and adds the counter at bits 66:62. */
static void update_128(key_reg_t *key, unsigned counter) {
  uint64_t hi = (key->hi << 61) | (key->lo >> 3);
  uint64_t lo = (key->lo << 61) | (key->hi >> 3);
  uint64_t top = hi >> 56;
  top = ((uint64_t)present_sbox[top >> 4] << 4) | present_sbox[top & 0xF];
  hi = (hi & 0x00FFFFFFFFFFFFFFULL) | (top << 56);
  hi ^= (uint64_t)(counter >> 2) & 0x7U;
  lo ^= (uint64_t)(counter & 0x3U) << 62;
  key->hi = hi;
  key->lo = lo;
}

/* Rotates the 80-bit register left by 61, substitutes the top nibble and adds the counter at bits 19:15. */
static void update_80(key_reg_t *key, unsigned counter) {
  uint64_t hi = key->hi & 0xFFFFU;
  uint64_t lo = key->lo;
  uint64_t new_hi = ((lo >> 3) & 0xFFFFU);
  uint64_t new_lo = (lo << 61) | (hi << 45) | (lo >> 19);
  new_hi = (new_hi & 0x0FFFU) | ((uint64_t)present_sbox[new_hi >> 12] << 12);
  new_lo ^= (uint64_t)(counter & 0x1FU) << 15;
  key->hi = new_hi;
  key->lo = new_lo;
}

static uint64_t present_encrypt(uint64_t plaintext, key_reg_t key, int wide) {
  uint64_t state = plaintext;
  for (unsigned round = 1; round <= PRESENT_ROUNDS; round++) {
    state ^= wide ? round_key_128(&key) : round_key_80(&key);
    state = p_layer(sbox_layer(state));
    if (wide) update_128(&key, round);
    else update_80(&key, round);
  }
  return state ^ (wide ? round_key_128(&key) : round_key_80(&key));
}

/* DPI FUNCTIONS */
/* The encrypted challenge that a verify must shift in. */
uint64_t auth_encrypt(uint64_t key_hi, uint64_t key_lo, uint64_t challenge) {
  key_reg_t key = {key_hi, key_lo};
  return present_encrypt(challenge, key, 1);
}

/*
 * Station key derivation, kept in the model only: each key half is a
 * Davies-Meyer step of PRESENT-128 under the station's master key, over the
 * identity with a half-specific tweak.
 */
uint64_t auth_derive_key(uint64_t master_hi, uint64_t master_lo, uint64_t identity, int half) {
  key_reg_t key = {master_hi, master_lo};
  uint64_t block = identity ^ (half ? 0x5348494B4F4B4559ULL : 0x50534E4B4D4B4559ULL);
  return present_encrypt(block, key, 1) ^ block;
}

/* SELF-TEST */
typedef struct {
  int wide;
  uint64_t key_hi;
  uint64_t key_lo;
  uint64_t plaintext;
  uint64_t ciphertext;
} present_vector_t;

static const present_vector_t present_vectors[] = {
    /* 80-bit key, the paper's appendix I */
    {0, 0x0000ULL, 0x0000000000000000ULL, 0x0000000000000000ULL, 0x5579C1387B228445ULL},
    {0, 0xFFFFULL, 0xFFFFFFFFFFFFFFFFULL, 0x0000000000000000ULL, 0xE72C46C0F5945049ULL},
    {0, 0x0000ULL, 0x0000000000000000ULL, 0xFFFFFFFFFFFFFFFFULL, 0xA112FFC72F68417BULL},
    {0, 0xFFFFULL, 0xFFFFFFFFFFFFFFFFULL, 0xFFFFFFFFFFFFFFFFULL, 0x3333DCD3213210D2ULL},
    /* 128-bit key */
    {1, 0x0000000000000000ULL, 0x0000000000000000ULL, 0x0000000000000000ULL,
     0x96DB702A2E6900AFULL},
    {1, 0xFFFFFFFFFFFFFFFFULL, 0xFFFFFFFFFFFFFFFFULL, 0x0000000000000000ULL,
     0x13238C710272A5D8ULL},
    {1, 0x0000000000000000ULL, 0x0000000000000000ULL, 0xFFFFFFFFFFFFFFFFULL,
     0x3C6019E5E5EDD563ULL},
    {1, 0xFFFFFFFFFFFFFFFFULL, 0xFFFFFFFFFFFFFFFFULL, 0xFFFFFFFFFFFFFFFFULL,
     0x628D9FBD4218E5B4ULL},
    {1, 0x0123456789ABCDEFULL, 0x0123456789ABCDEFULL, 0x0123456789ABCDEFULL,
     0x0E9D28685E671DD6ULL},
};

/* Runs every vector, prints each result and returns the number that failed. */
int auth_present_selftest(void) {
  int failures = 0;
  int count = (int)(sizeof(present_vectors) / sizeof(present_vectors[0]));
  for (int i = 0; i < count; i++) {
    const present_vector_t *v = &present_vectors[i];
    key_reg_t key = {v->key_hi, v->key_lo};
    uint64_t result = present_encrypt(v->plaintext, key, v->wide);
    int ok = result == v->ciphertext;
    printf("PRESENT-%d key %016llx%016llx plaintext %016llx: %016llx, expected %016llx %s\n",
           v->wide ? 128 : 80, (unsigned long long)v->key_hi, (unsigned long long)v->key_lo,
           (unsigned long long)v->plaintext, (unsigned long long)result,
           (unsigned long long)v->ciphertext, ok ? "ok" : "MISMATCH");
    failures += !ok;
  }
  fflush(stdout);
  return failures;
}
