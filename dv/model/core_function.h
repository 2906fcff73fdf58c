/* Fill and capture functions of the behavioural core. */

#ifndef CORE_FUNCTION_H
#define CORE_FUNCTION_H

#include <stdint.h>

#define CORE_CHANNELS 16
#define CORE_CHAIN_MAX 1024

/* HASHES
 * The core model in the testbench implements the same functions. */
static inline uint32_t core_mix(uint32_t x) {
  x ^= x >> 16;
  x *= 0x7FEB352Du;
  x ^= x >> 15;
  x *= 0x846CA68Bu;
  x ^= x >> 16;
  return x;
}

static inline int core_fill_bit(uint32_t seed, int node, int channel, int position) {
  uint32_t x = seed * 0x9E3779B1u + (uint32_t)(node * CORE_CHANNELS + channel) * 0x85EBCA77u +
               (uint32_t)position * 0xC2B2AE3Du;
  return (int)(core_mix(x) & 1u);
}

static inline int core_capture_bit(uint32_t capture, int node, int channel, int position) {
  uint32_t x = capture * 0x27D4EB2Fu + (uint32_t)(node * CORE_CHANNELS + channel) * 0x85EBCA77u +
               (uint32_t)position * 0xC2B2AE3Du + 0x165667B1u;
  return (int)(core_mix(x) & 1u);
}

/* One capture of one ring chain. Afterwards position p, counted from the scan
 * output, is ring[p] and head is 0. */
static inline void core_chain_capture(uint8_t *ring, int *head, int length, uint32_t capture,
                                      int node, int channel) {
  uint8_t old[CORE_CHAIN_MAX];
  for (int p = 0; p < length; p++) old[p] = ring[(*head + p) % length];
  for (int p = 0; p < length; p++) {
    int bit = old[p] ^ (old[(p + 1) % length] & old[(p + 2) % length]) ^
              core_capture_bit(capture, node, channel, p);
    ring[p] = (uint8_t)bit;
  }
  *head = 0;
}

#endif
