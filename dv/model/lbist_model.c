/* Reference model of the logic BIST. */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "core_function.h"

#define NODES 8
#define CHANNELS CORE_CHANNELS
#define CHAIN_MAX CORE_CHAIN_MAX
#define POLY 0x00400007u
#define INJECT_MAX 1024
#define DELAY_MAX 1024
#define NEVER (1LL << 60)
#define CYCLE_MAX (1LL << 24)

enum { ACK_NORMAL, ACK_STUCK_HIGH, ACK_NEVER, ACK_SAME_CYCLE };

/* expected port bits per cycle */
#define PORT_SCAN_EN 1u
#define PORT_SHIFT_EN 2u
#define PORT_REQUEST 4u

typedef struct {
  unsigned capture;
  int channel;
  int position;
} inject_t;

typedef struct {
  unsigned capture;
  int delay;
} delay_t;

typedef struct {
  int length[CHANNELS];
  int head[CHANNELS];
  uint8_t ring[CHANNELS][CHAIN_MAX];
  unsigned captures;
  int ack_delay;
  int drop_delay;
  int mode;
  inject_t inject[INJECT_MAX];
  int injects;
  delay_t delay[DELAY_MAX];
  int delays;
  long long ack_high_from; /* acknowledge high in [ack_high_from, ack_low_from) */
  long long ack_low_from;
} core_t;

typedef struct {
  long long end; /* cycle busy falls, counted from the start's Update-DR */
  long long formula;
  int loads;
  unsigned overrun;
  uint32_t misr[NODES];
  int warnings;
} result_t;

static core_t cores[NODES];
static int ready;
static result_t result;

/* expected core ports of the last run, per cycle from the Update-DR */
static uint8_t *port_flags[NODES];
static uint16_t *port_scan_in;
static long long port_cycles;

static void warn(const char *text, long long value) {
  result.warnings++;
  if (result.warnings <= 20) {
    printf("logic BIST model: %s (%lld)\n", text, value);
    fflush(stdout);
  }
}

static void core_reset(int n) {
  core_t *c = &cores[n];
  memset(c, 0, sizeof(*c));
  for (int ch = 0; ch < CHANNELS; ch++) c->length[ch] = 1;
  c->ack_delay = 1;
  c->drop_delay = 1;
}

static void ensure_ready(void) {
  if (ready) return;
  for (int n = 0; n < NODES; n++) core_reset(n);
  ready = 1;
}

/* REGISTERS */
static uint32_t prpg_step(uint32_t p) { return (p << 1) ^ ((p >> 31) ? POLY : 0u); }

static uint32_t misr_step(uint32_t m, uint32_t d) {
  return (m << 1) ^ ((m >> 31) ? POLY : 0u) ^ (d & 0xFFFFu);
}

static uint16_t phase_shift(uint32_t p) {
  uint32_t out = 0;
  for (int i = 0; i < CHANNELS; i++) out |= (((p >> i) ^ (p >> (i + 7)) ^ (p >> (i + 16))) & 1u) << i;
  return (uint16_t)out;
}

/* CORES
 * These follow the behavioural core in the testbench: ring chains, the
 * shared capture function, and a clock controller with acknowledge delays. */
void lbist_core_clear(int node) {
  ensure_ready();
  core_t *c = &cores[node];
  c->captures = 0;
  c->injects = 0;
  c->delays = 0;
  c->mode = ACK_NORMAL;
}

void lbist_core_length(int node, int channel, int length) {
  ensure_ready();
  if (length < 1 || length > CHAIN_MAX) {
    warn("chain length out of range", length);
    length = length < 1 ? 1 : CHAIN_MAX;
  }
  cores[node].length[channel] = length;
  cores[node].head[channel] = 0;
}

void lbist_core_fill(int node, int seed) {
  ensure_ready();
  core_t *c = &cores[node];
  for (int ch = 0; ch < CHANNELS; ch++) {
    c->head[ch] = 0;
    for (int p = 0; p < c->length[ch]; p++)
      c->ring[ch][p] = (uint8_t)core_fill_bit((uint32_t)seed, node, ch, p);
  }
}

void lbist_core_timing(int node, int ack_delay, int drop_delay) {
  ensure_ready();
  cores[node].ack_delay = ack_delay < 1 ? 1 : ack_delay;
  cores[node].drop_delay = drop_delay < 1 ? 1 : drop_delay;
}

void lbist_core_delay_at(int node, int capture, int delay) {
  ensure_ready();
  core_t *c = &cores[node];
  if (c->delays >= DELAY_MAX) {
    warn("too many acknowledge delays", node);
    return;
  }
  c->delay[c->delays].capture = (unsigned)capture;
  c->delay[c->delays].delay = delay < 1 ? 1 : delay;
  c->delays++;
}

void lbist_core_inject(int node, int capture, int channel, int position) {
  ensure_ready();
  core_t *c = &cores[node];
  if (c->injects >= INJECT_MAX) {
    warn("too many injected errors", node);
    return;
  }
  c->inject[c->injects].capture = (unsigned)capture;
  c->inject[c->injects].channel = channel;
  c->inject[c->injects].position = position;
  c->injects++;
}

void lbist_core_mode(int node, int mode) {
  ensure_ready();
  cores[node].mode = mode;
}

int lbist_core_bit(int node, int channel, int position) {
  ensure_ready();
  core_t *c = &cores[node];
  int length = c->length[channel];
  return c->ring[channel][(c->head[channel] + position) % length];
}

int lbist_core_captures(int node) {
  ensure_ready();
  return (int)cores[node].captures;
}

static int core_answers(const core_t *c) {
  return c->mode == ACK_NORMAL || c->mode == ACK_SAME_CYCLE;
}

static int core_delay(core_t *c) {
  if (c->mode == ACK_SAME_CYCLE) return 0;
  for (int i = 0; i < c->delays; i++)
    if (c->delay[i].capture == c->captures) return c->delay[i].delay;
  return c->ack_delay;
}

static uint16_t core_output(core_t *c) {
  uint16_t out = 0;
  for (int ch = 0; ch < CHANNELS; ch++)
    if (c->ring[ch][c->head[ch]]) out |= (uint16_t)(1u << ch);
  return out;
}

static void core_shift(core_t *c, uint16_t scan_in) {
  for (int ch = 0; ch < CHANNELS; ch++) {
    c->ring[ch][c->head[ch]] = (uint8_t)((scan_in >> ch) & 1u);
    c->head[ch] = (c->head[ch] + 1) % c->length[ch];
  }
}

static void core_capture(int n) {
  core_t *c = &cores[n];
  for (int ch = 0; ch < CHANNELS; ch++)
    core_chain_capture(c->ring[ch], &c->head[ch], c->length[ch], c->captures, n, ch);
  for (int i = 0; i < c->injects; i++) {
    inject_t *j = &c->inject[i];
    if (j->capture == c->captures && j->position < c->length[j->channel])
      c->ring[j->channel][j->position] ^= 1u;
  }
  c->captures++;
}

/* First cycle from the given one on in which the acknowledge is low */
static long long ack_low_at(const core_t *c, long long cycle) {
  if (c->mode == ACK_STUCK_HIGH) return NEVER;
  if (cycle < c->ack_high_from || cycle >= c->ack_low_from) return cycle;
  return c->ack_low_from;
}

/* EXPECTED PORTS */
static void ports_alloc(long long cycles) {
  for (int n = 0; n < NODES; n++) {
    free(port_flags[n]);
    port_flags[n] = calloc((size_t)cycles, 1);
  }
  free(port_scan_in);
  port_scan_in = calloc((size_t)cycles, sizeof(uint16_t));
  port_cycles = cycles;
}

static void port_set(int n, long long cycle, uint8_t flags) {
  if (cycle >= 0 && cycle < port_cycles) port_flags[n][cycle] |= flags;
}

/* RUN
 * One run from an accepted start whose Update-DR is cycle 0. The loads
 * shift the cores, the captures follow the acknowledge rules, and the run
 * ends after the last load or at the first overrun. Returns the number of
 * model warnings. */
int lbist_run(int seed, int length, int patterns, int window, int core_mask) {
  ensure_ready();
  memset(&result, 0, sizeof(result));
  long long budget = 2 + (long long)(patterns + 1) * (length + window + 4) + 16;
  if (budget > CYCLE_MAX) {
    warn("run too long for the port expectation", budget);
    budget = CYCLE_MAX;
  }
  ports_alloc(budget);

  for (int n = 0; n < NODES; n++) {
    cores[n].ack_high_from = -1;
    cores[n].ack_low_from = -1;
  }
  uint32_t p = (uint32_t)seed;
  long long start = 2; /* s_1 */
  long long formula = 2;
  long long end = 0;
  for (int k = 1; k <= patterns + 1; k++) {
    /* load k */
    for (int j = 0; j < length; j++) {
      long long cycle = start + j;
      uint16_t scan_in = phase_shift(p);
      if (cycle < port_cycles) port_scan_in[cycle] = scan_in;
      for (int n = 0; n < NODES; n++) {
        if (!((core_mask >> n) & 1)) continue;
        core_t *c = &cores[n];
        if (k >= 2) result.misr[n] = misr_step(result.misr[n], core_output(c));
        core_shift(c, scan_in);
        port_set(n, cycle, PORT_SCAN_EN | PORT_SHIFT_EN);
      }
      p = prpg_step(p);
    }
    long long e = start + length;
    formula += length;
    result.loads = k;
    if (k == patterns + 1) {
      end = e;
      break;
    }

    /* capture after load k */
    long long limit = e + window; /* last cycle in which a core may finish */
    long long f = e;
    for (int n = 0; n < NODES; n++) {
      if (!((core_mask >> n) & 1)) continue;
      long long low = ack_low_at(&cores[n], e);
      if (low > f) f = low;
    }
    long long request = f + 1;
    long long acknowledge[NODES];
    long long slowest = -1;
    int late = 0;
    for (int n = 0; n < NODES; n++) {
      acknowledge[n] = NEVER;
      if (!((core_mask >> n) & 1)) continue;
      core_t *c = &cores[n];
      if (request <= limit) {
        if (core_answers(c)) acknowledge[n] = request + core_delay(c);
        if (acknowledge[n] > limit) {
          late = 1;
          result.overrun |= 1u << n;
        }
      } else {
        late = 1;
        if (ack_low_at(c, e) > limit) result.overrun |= 1u << n;
      }
      if (acknowledge[n] != NEVER && acknowledge[n] > slowest) slowest = acknowledge[n];
    }
    if (late) {
      end = limit + 1;
      /* every acknowledge was seen low, but too late for the requests */
      if (result.overrun == 0) result.overrun = (unsigned)core_mask & 0xFFu;
      /* requests high from request to limit; a core that counted its delay
       * within them has captured */
      for (int n = 0; n < NODES; n++) {
        if (!((core_mask >> n) & 1) || request > limit) continue;
        core_t *c = &cores[n];
        long long fall = acknowledge[n] <= limit ? acknowledge[n] + 1 : limit + 1;
        for (long long cycle = request; cycle < fall; cycle++) port_set(n, cycle, PORT_REQUEST);
        if (core_answers(c) && request + core_delay(c) - 1 <= limit) core_capture(n);
      }
      break;
    }
    for (int n = 0; n < NODES; n++) {
      if (!((core_mask >> n) & 1)) continue;
      core_t *c = &cores[n];
      for (long long cycle = request; cycle <= acknowledge[n]; cycle++)
        port_set(n, cycle, PORT_REQUEST);
      c->ack_high_from = acknowledge[n];
      c->ack_low_from = acknowledge[n] + 1 + c->drop_delay;
      core_capture(n);
    }
    formula += 2 + (f - e) + (slowest - request);
    start = slowest + 1;
  }
  result.end = end;
  result.formula = formula;
  if (result.overrun == 0 && formula != end) warn("formula and simulated run differ by", end - formula);
  return result.warnings;
}

long long lbist_run_end(void) { return result.end; }

long long lbist_run_formula(void) { return result.formula; }

int lbist_run_loads(void) { return result.loads; }

int lbist_run_overrun(void) { return (int)result.overrun; }

int lbist_signature(int node) { return (int)result.misr[node]; }

/* Expected core ports of a selected core in a cycle counted from the
 * Update-DR: bit 0 scan_en, 1 shift_en, 2 request, 18:3 scan_in (while
 * shifting), bit 19 the unit owns the core. */
long long lbist_expect_port(int node, long long cycle) {
  long long value = 0;
  if (cycle >= 1 && cycle < result.end) value |= 1LL << 19;
  if (cycle < 0 || cycle >= port_cycles) return value;
  value |= port_flags[node][cycle];
  if (port_flags[node][cycle] & PORT_SHIFT_EN) value |= (long long)port_scan_in[cycle] << 3;
  return value;
}
