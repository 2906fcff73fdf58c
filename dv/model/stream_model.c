/* Reference model of the test-bus stream through the eight scan nodes and their cores. */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "core_function.h"

#define NODES 8
#define SEGMENTS 2
#define SEGMENT_NODES 4
#define CHANNELS 16
#define CHAIN_MAX 1024
#define NODE_LATENCY 5
#define SYNC 0xA5Cu
#define OP_START 1
#define OP_CAPTURE 2
#define OP_END 3
#define COUNT_MAX 65535u
#define INJECT_MAX 8192
#define DELAY_MAX 1024
#define TAIL_CYCLES 600

/* waveform codes */
#define LOW 0
#define HIGH 1
#define ANY 2

enum { NODE_IDLE, NODE_RUN, NODE_FRAMED };
enum { SIG_SCAN_EN, SIG_REQUEST };

typedef struct {
  int enable;
  int compare;
  int channels;
  int offset;
  int mask_offset;
  int shifts;
  int window;
} node_config_t;

typedef struct {
  int index[4]; /* entry of each word that holds field bits */
  long long arrival[4];
  int count;
  uint32_t bits; /* field bits 0 .. 2C-1 */
} field_t;

typedef struct {
  int state;
  field_t field; /* the data slice field being collected, kept across runs */
  int mask_next;
  int in_mask;
  int word;
  int slice;
  uint32_t mask;
  uint32_t mask_new;
  int handshake;
  long long request_cycle;
  long long ack_cycle;
  int scan_en;
  int request;
  /* status */
  int fail;
  int overrun;
  int framing;
  int busy;
  unsigned fail_count;
  unsigned pattern_count;
  int split;
} node_state_t;

typedef struct {
  int node;
  unsigned capture;
  int channel;
  int position;
} inject_t;

typedef struct {
  int node;
  unsigned capture;
  int delay;
} delay_t;

typedef struct {
  int length[CHANNELS];
  int head[CHANNELS];
  uint8_t ring[CHANNELS][CHAIN_MAX];
  int ack_delay;
  int drop_delay;
  unsigned captures;
  long long ack_low_from; /* ack is high in [ack_high_from, ack_low_from) */
  long long ack_high_from;
} core_t;

typedef struct {
  int words;
  int mask_words;
  int slices;
} geometry_t;

typedef struct {
  geometry_t geometry[SEGMENTS]; /* segment 1's is used in parallel mode only */
  int parallel;
  int pipe_stages;
  int compare_en;
  node_config_t config[NODES];
  node_state_t node[NODES];
  core_t core[NODES];
  inject_t inject[INJECT_MAX];
  int injects;
  delay_t delay[DELAY_MAX];
  int delays;
} model_t;

/* stream entry as it travels */
typedef struct {
  long long pin_cycle;
  int lane; /* pin pair or sequencer lane, 0 or 1 */
  int valid;
  uint16_t data;
  uint16_t care;
  long long arrival;
} entry_t;

typedef struct {
  long long cycle;
  int signal;
  int value;
  int order;
} event_t;

typedef struct {
  long long cycle;
  long long status;
} status_event_t;

typedef struct {
  long long cycle;
  uint16_t scan_in;
  uint16_t response;
} shift_t;

static model_t model;
static int model_ready;

/* stream and prediction */
static entry_t *entries;
static int entry_count, entry_alloc;
static uint16_t *filled;
static int filled_count;
static long long base_cycle, horizon;
static int latency[SEGMENTS];
static int warnings;

static event_t *events[NODES];
static int event_count[NODES], event_alloc[NODES];
static uint8_t *wave[NODES]; /* bits 1:0 scan_en, 3:2 request, 4 shift */
static uint16_t *wave_scan_in[NODES];
static int wave_before[NODES];
static int wave_after[NODES];

static shift_t *shifts[NODES];
static int shift_count[NODES], shift_alloc[NODES];

static status_event_t *status_events[NODES];
static int status_count[NODES], status_alloc[NODES];

/* bus expectation per returned cycle, one set per pin pair */
static long long bus_base[SEGMENTS];
static uint8_t *bus_valid[SEGMENTS];
static uint16_t *bus_data[SEGMENTS];
static uint16_t *bus_care[SEGMENTS];

static void warn(const char *text, int node, long long cycle) {
  warnings++;
  if (warnings <= 20) {
    printf("stream model: %s (node %d, cycle %lld)\n", text, node, cycle);
    fflush(stdout);
  }
}

/* GROWABLE ARRAYS */
static void *grow(void *array, int *alloc, int needed, size_t size) {
  if (needed <= *alloc) return array;
  int next = *alloc ? *alloc * 2 : 256;
  while (next < needed) next *= 2;
  void *moved = realloc(array, (size_t)next * size);
  if (!moved) {
    fprintf(stderr, "stream model: out of memory\n");
    exit(2);
  }
  *alloc = next;
  return moved;
}

/* CONFIGURATION */
static void node_clear(int n) {
  node_state_t *s = &model.node[n];
  memset(s, 0, sizeof(*s));
  s->state = NODE_IDLE;
}

static void config_reset(void) {
  for (int g = 0; g < SEGMENTS; g++) {
    model.geometry[g].words = 1;
    model.geometry[g].mask_words = 1;
    model.geometry[g].slices = 1;
  }
  model.parallel = 0;
  for (int n = 0; n < NODES; n++) {
    node_config_t *c = &model.config[n];
    c->enable = 0;
    c->compare = 0;
    c->channels = 1;
    c->offset = 0;
    c->mask_offset = 0;
    c->shifts = 1;
    c->window = 0;
    node_clear(n);
  }
}

static void core_init(int n) {
  core_t *c = &model.core[n];
  memset(c, 0, sizeof(*c));
  for (int ch = 0; ch < CHANNELS; ch++) c->length[ch] = 1;
  c->ack_delay = 1;
  c->drop_delay = 1;
  c->ack_low_from = -1000000;
  c->ack_high_from = -1000000;
}

static void ensure_ready(void) {
  if (model_ready) return;
  memset(&model, 0, sizeof(model));
  model.compare_en = 1;
  config_reset();
  for (int n = 0; n < NODES; n++) core_init(n);
  model_ready = 1;
}

static long long wave_length;
static long long bus_length[SEGMENTS];

/* Drops the expectations of the last run, after a reset or a configuration write. */
void stream_forget(void) {
  wave_length = 0;
  for (int g = 0; g < SEGMENTS; g++) bus_length[g] = 0;
}

/* i_rst_n: nodes idle, configuration at reset, handshakes over. Chains keep their contents. */
void stream_model_reset(void) {
  ensure_ready();
  stream_forget();
  config_reset();
  for (int n = 0; n < NODES; n++) {
    model.core[n].ack_low_from = -1000000;
    model.core[n].ack_high_from = -1000000;
  }
}

void stream_set_build(int pipe_stages, int compare_en) {
  ensure_ready();
  model.pipe_stages = pipe_stages;
  model.compare_en = compare_en;
}

void stream_set_global(int words, int mask_words, int slices) {
  ensure_ready();
  model.geometry[0].words = words;
  model.geometry[0].mask_words = mask_words;
  model.geometry[0].slices = slices;
}

/* Slot 87: the mode and segment 1's geometry */
void stream_set_segments(int parallel, int words, int mask_words, int slices) {
  ensure_ready();
  model.parallel = parallel ? 1 : 0;
  model.geometry[1].words = words;
  model.geometry[1].mask_words = mask_words;
  model.geometry[1].slices = slices;
}

/* Segment of a node: in serial mode the whole bus is segment 0. */
static int node_segment(int n) { return model.parallel ? n / SEGMENT_NODES : 0; }

static const geometry_t *node_geometry(int n) { return &model.geometry[node_segment(n)]; }

/* A configuration write: the node returns to idle with its status and mask cleared. */
void stream_set_node(int node, int enable, int compare, int channels, int offset,
                     int mask_offset, int shifts, int window) {
  ensure_ready();
  node_config_t *c = &model.config[node];
  c->enable = enable;
  c->compare = compare;
  c->channels = channels;
  c->offset = offset;
  c->mask_offset = mask_offset;
  c->shifts = shifts;
  c->window = window;
  node_clear(node);
}

/* Latency of a pin pair, 0 for pin pair 1 in serial mode */
int stream_latency_of(int segment) {
  ensure_ready();
  int first = model.parallel ? segment * SEGMENT_NODES : 0;
  int count = model.parallel ? SEGMENT_NODES : NODES;
  if (!model.parallel && segment != 0) return 0;
  int selected = 0;
  for (int n = first; n < first + count; n++) selected += model.config[n].enable ? 1 : 0;
  return 2 + NODE_LATENCY * selected + (count - selected) + (count - 1) * model.pipe_stages;
}

int stream_latency(void) { return stream_latency_of(0); }

/* CORES */
void stream_core_clear(int node) {
  ensure_ready();
  core_t *c = &model.core[node];
  c->captures = 0;
  int kept = 0;
  for (int i = 0; i < model.injects; i++)
    if (model.inject[i].node != node) model.inject[kept++] = model.inject[i];
  model.injects = kept;
  kept = 0;
  for (int i = 0; i < model.delays; i++)
    if (model.delay[i].node != node) model.delay[kept++] = model.delay[i];
  model.delays = kept;
}

void stream_core_length(int node, int channel, int length) {
  ensure_ready();
  if (length < 1 || length > CHAIN_MAX) {
    warn("chain length out of range", node, 0);
    length = length < 1 ? 1 : CHAIN_MAX;
  }
  model.core[node].length[channel] = length;
  model.core[node].head[channel] = 0;
}

void stream_core_fill(int node, int seed) {
  ensure_ready();
  core_t *c = &model.core[node];
  for (int ch = 0; ch < CHANNELS; ch++) {
    c->head[ch] = 0;
    for (int p = 0; p < c->length[ch]; p++)
      c->ring[ch][p] = (uint8_t)core_fill_bit((uint32_t)seed, node, ch, p);
  }
}

void stream_core_timing(int node, int ack_delay, int drop_delay) {
  ensure_ready();
  model.core[node].ack_delay = ack_delay < 1 ? 1 : ack_delay;
  model.core[node].drop_delay = drop_delay < 1 ? 1 : drop_delay;
}

void stream_core_delay_at(int node, int capture, int delay) {
  ensure_ready();
  if (model.delays >= DELAY_MAX) {
    warn("too many acknowledge delays", node, 0);
    return;
  }
  model.delay[model.delays].node = node;
  model.delay[model.delays].capture = (unsigned)capture;
  model.delay[model.delays].delay = delay < 1 ? 1 : delay;
  model.delays++;
}

void stream_core_inject(int node, int capture, int channel, int position) {
  ensure_ready();
  if (model.injects >= INJECT_MAX) {
    warn("too many injected errors", node, 0);
    return;
  }
  inject_t *i = &model.inject[model.injects++];
  i->node = node;
  i->capture = (unsigned)capture;
  i->channel = channel;
  i->position = position;
}

/* chain bit at a position counted from the scan output */
int stream_core_bit(int node, int channel, int position) {
  ensure_ready();
  core_t *c = &model.core[node];
  int length = c->length[channel];
  return c->ring[channel][(c->head[channel] + position) % length];
}

int stream_core_captures(int node) {
  ensure_ready();
  return (int)model.core[node].captures;
}

static int core_delay(int n) {
  core_t *c = &model.core[n];
  for (int i = 0; i < model.delays; i++)
    if (model.delay[i].node == n && model.delay[i].capture == c->captures)
      return model.delay[i].delay;
  return c->ack_delay;
}

static uint16_t core_output(int n) {
  core_t *c = &model.core[n];
  uint16_t out = 0;
  for (int ch = 0; ch < CHANNELS; ch++)
    if (c->ring[ch][c->head[ch]]) out |= (uint16_t)(1u << ch);
  return out;
}

static void core_shift(int n, uint16_t scan_in) {
  core_t *c = &model.core[n];
  for (int ch = 0; ch < CHANNELS; ch++) {
    c->ring[ch][c->head[ch]] = (uint8_t)((scan_in >> ch) & 1u);
    c->head[ch] = (c->head[ch] + 1) % c->length[ch];
  }
}

static void core_capture(int n, int use_injects) {
  core_t *c = &model.core[n];
  for (int ch = 0; ch < CHANNELS; ch++)
    core_chain_capture(c->ring[ch], &c->head[ch], c->length[ch], c->captures, n, ch);
  if (use_injects) {
    for (int i = 0; i < model.injects; i++) {
      inject_t *j = &model.inject[i];
      if (j->node == n && j->capture == c->captures && j->position < c->length[j->channel])
        c->ring[j->channel][j->position] ^= 1u;
    }
  }
  c->captures++;
}

/* STREAM INPUT */
void stream_clear(void) {
  ensure_ready();
  entry_count = 0;
}

/* Entries of one lane must come in increasing cycles. */
void stream_add_lane(int lane, long long cycle, int valid, int data) {
  ensure_ready();
  for (int i = entry_count - 1; i >= 0; i--) {
    if (entries[i].lane != lane) continue;
    if (cycle <= entries[i].pin_cycle) warn("stream cycles must increase", -1, cycle);
    break;
  }
  entries = grow(entries, &entry_alloc, entry_count + 1, sizeof(entry_t));
  entry_t *e = &entries[entry_count++];
  e->pin_cycle = cycle;
  e->lane = lane ? 1 : 0;
  e->valid = valid ? 1 : 0;
  e->data = (uint16_t)data;
  e->care = 0xFFFFu;
}

void stream_add(long long cycle, int valid, int data) { stream_add_lane(0, cycle, valid, data); }

/* PREDICTION RECORDS */
static int recording;

static void add_event(int n, long long cycle, int signal, int value) {
  if (!recording) return;
  events[n] = grow(events[n], &event_alloc[n], event_count[n] + 1, sizeof(event_t));
  event_t *e = &events[n][event_count[n]];
  e->cycle = cycle;
  e->signal = signal;
  e->value = value;
  e->order = event_count[n];
  event_count[n]++;
}

static long long status_word(int n) {
  node_state_t *s = &model.node[n];
  return (long long)s->fail | ((long long)s->overrun << 1) | ((long long)s->framing << 2) |
         ((long long)s->busy << 3) | ((long long)(s->fail_count & 0xFFFFu) << 4) |
         ((long long)(s->pattern_count & 0xFFFFu) << 20) | ((long long)s->split << 36);
}

static void note_status(int n, long long cycle) {
  if (!recording) return;
  status_events[n] =
      grow(status_events[n], &status_alloc[n], status_count[n] + 1, sizeof(status_event_t));
  status_events[n][status_count[n]].cycle = cycle;
  status_events[n][status_count[n]].status = status_word(n);
  status_count[n]++;
}

static void add_shift(int n, long long cycle, uint16_t scan_in, uint16_t response) {
  if (!recording) return;
  shifts[n] = grow(shifts[n], &shift_alloc[n], shift_count[n] + 1, sizeof(shift_t));
  shifts[n][shift_count[n]].cycle = cycle;
  shifts[n][shift_count[n]].scan_in = scan_in;
  shifts[n][shift_count[n]].response = response;
  shift_count[n]++;
}

static void set_level(int n, long long cycle, int signal, int value) {
  add_event(n, cycle, signal, value);
  if (signal == SIG_SCAN_EN)
    model.node[n].scan_en = value;
  else
    model.node[n].request = value;
}

/* NODE */
static int is_control(uint16_t w, int op) {
  return (w >> 4) == SYNC && ((w >> 3) & 1u) == 0 && (w & 3u) == (unsigned)op;
}

static void do_shift(int n, int slice, long long arrival, field_t *field, int fill) {
  node_config_t *c = &model.config[n];
  node_state_t *s = &model.node[n];
  const geometry_t *g = node_geometry(n);
  int first_shift = c->shifts >= g->slices ? 0 : g->slices - c->shifts;
  if (slice < first_shift) return;
  long long cycle = arrival + 2;
  if (s->handshake && cycle <= s->ack_cycle) {
    /* counted but not applied */
    if (!s->overrun) {
      s->overrun = 1;
      note_status(n, cycle);
    }
    return;
  }
  uint32_t channel_mask = (1u << c->channels) - 1u;
  uint16_t scan_in = (uint16_t)(field->bits & channel_mask);
  uint32_t expected = (field->bits >> c->channels) & channel_mask;
  uint16_t response = core_output(n);
  int compare = c->compare && model.compare_en && !fill;

  if (compare) {
    uint32_t mismatch = (expected ^ response) & channel_mask & ~s->mask;
    if (mismatch) {
      s->fail = 1;
      if (s->fail_count < COUNT_MAX) s->fail_count++;
      note_status(n, cycle + 1);
    }
  } else {
    /* Responses go into the expected positions of this slice, unless those span two words
     * that did not arrive in consecutive cycles. The fill writes them in any case. */
    int base_word = c->offset / 16;
    int first = (c->offset + c->channels) / 16 - base_word;
    int last = (c->offset + 2 * c->channels - 1) / 16 - base_word;
    int split = last != first && field->arrival[last] != field->arrival[first] + 1;
    if (split && !fill) {
      if (!s->split) {
        s->split = 1;
        note_status(n, cycle + 1);
      }
    } else {
      for (int i = 0; i < c->channels; i++) {
        int bit = c->offset + c->channels + i;
        int k = bit / 16 - base_word;
        if (field->index[k] < 0) continue;
        entry_t *e = &entries[field->index[k]];
        uint16_t one = (uint16_t)(1u << (bit % 16));
        if ((response >> i) & 1u)
          e->data |= one;
        else
          e->data &= (uint16_t)~one;
      }
    }
  }
  add_shift(n, cycle, scan_in, response);
  if (recording) {
    long long at = cycle - base_cycle;
    if (at >= 0 && at < wave_length) {
      wave[n][at] |= 1u << 4;
      wave_scan_in[n][at] = scan_in;
    }
  }
  core_shift(n, scan_in);
}

static void do_capture(int n, long long arrival, int fill) {
  node_config_t *c = &model.config[n];
  node_state_t *s = &model.node[n];
  core_t *core = &model.core[n];
  long long request = arrival + 2;

  /* Acknowledge still high in the CAPTURE cycle. Scan enable falls in c + 2 as usual, and
   * the request rises the cycle after the acknowledge is first seen low, not before c + 2. */
  if (core->ack_low_from > arrival) {
    if (core->ack_low_from + 1 > request) request = core->ack_low_from + 1;
    s->overrun = 1;
    note_status(n, arrival + 2);
  }
  int delay = core_delay(n);
  long long ack = request + delay;
  if (ack - request > c->window) {
    s->overrun = 1;
    note_status(n, request + c->window + 1);
  }
  core_capture(n, !fill);
  core->ack_high_from = ack;
  core->ack_low_from = ack + 1 + core->drop_delay;
  s->handshake = 1;
  s->request_cycle = request;
  s->ack_cycle = ack;
  set_level(n, arrival + 2, SIG_SCAN_EN, LOW);
  set_level(n, request, SIG_REQUEST, HIGH);
  set_level(n, ack + 1, SIG_SCAN_EN, HIGH);
  set_level(n, ack + 1, SIG_REQUEST, LOW);
}

static void node_word(int n, int index, int fill) {
  node_config_t *c = &model.config[n];
  node_state_t *s = &model.node[n];
  const geometry_t *g = node_geometry(n);
  field_t *field = &s->field;
  entry_t *e = &entries[index];
  long long t = e->arrival;
  uint16_t w = e->data;

  if (s->state == NODE_FRAMED) return;

  if (s->state == NODE_IDLE) {
    if (is_control(w, OP_START)) {
      s->state = NODE_RUN;
      s->busy = 1;
      s->mask_next = (w >> 2) & 1u;
      s->in_mask = s->mask_next;
      s->word = 0;
      s->slice = 0;
      /* An acknowledge due after this START is not modelled. The rise at A + 1 that END
       * held back is put back, as the model predicted before. */
      if (s->handshake && s->ack_cycle + 1 > t + 2) {
        warn("START arrives before the last acknowledge", n, t);
        set_level(n, s->ack_cycle + 1, SIG_SCAN_EN, HIGH);
      }
      s->handshake = 0;
      field->count = 0;
      field->bits = 0;
      set_level(n, t + 2, SIG_SCAN_EN, HIGH);
      note_status(n, t + 1);
    }
    return;
  }

  if (s->in_mask) {
    for (int b = 0; b < 16; b++) {
      int bit = s->word * 16 + b;
      if (bit >= c->mask_offset && bit < c->mask_offset + c->channels) {
        uint32_t one = 1u << (bit - c->mask_offset);
        if ((w >> b) & 1u)
          s->mask_new |= one;
        else
          s->mask_new &= ~one;
      }
    }
    s->word++;
    if (s->word == g->mask_words) {
      s->mask = s->mask_new;
      s->in_mask = 0;
      s->word = 0;
    }
    return;
  }

  if (s->slice < g->slices) {
    int first = c->offset;
    int last = c->offset + 2 * c->channels - 1;
    int lo = s->word * 16;
    if (lo + 15 >= first && lo <= last) {
      if (field->count < 4) {
        field->index[field->count] = index;
        field->arrival[field->count] = t;
        field->count++;
      }
      for (int b = 0; b < 16; b++) {
        int bit = lo + b;
        if (bit >= first && bit <= last) {
          uint32_t one = 1u << (bit - first);
          if ((w >> b) & 1u)
            field->bits |= one;
          else
            field->bits &= ~one;
        }
      }
      if (last / 16 == s->word) {
        do_shift(n, s->slice, t, field, fill);
        field->count = 0;
        field->bits = 0;
      }
    }
    s->word++;
    if (s->word == g->words) {
      s->word = 0;
      s->slice++;
      field->count = 0;
      field->bits = 0;
    }
    return;
  }

  /* control position */
  if (is_control(w, OP_CAPTURE)) {
    s->pattern_count = (s->pattern_count + 1) & 0xFFFFu;
    note_status(n, t + 1);
    do_capture(n, t, fill);
    s->mask_next = (w >> 2) & 1u;
    s->in_mask = s->mask_next;
    s->mask_new = s->mask;
    s->word = 0;
    s->slice = 0;
  } else if (is_control(w, OP_END)) {
    s->pattern_count = (s->pattern_count + 1) & 0xFFFFu;
    s->busy = 0;
    s->state = NODE_IDLE;
    set_level(n, t + 2, SIG_SCAN_EN, LOW);
    /* A handshake still open at END runs to completion, but the node is idle by then, so
     * scan enable stays low at A + 1. The later event wins in the same cycle. */
    if (s->handshake && s->ack_cycle + 1 > t + 2) set_level(n, s->ack_cycle + 1, SIG_SCAN_EN, LOW);
    note_status(n, t + 1);
  } else {
    s->framing = 1;
    s->state = NODE_FRAMED;
    if (s->handshake && s->ack_cycle + 1 > t)
      warn("framing error during a handshake", n, t);
    set_level(n, t + 1, SIG_SCAN_EN, ANY);
    set_level(n, t + 3, SIG_SCAN_EN, LOW);
    note_status(n, t + 1);
  }
}

/* WAVEFORMS */
static int event_compare(const void *a, const void *b) {
  const event_t *x = a, *y = b;
  if (x->cycle != y->cycle) return x->cycle < y->cycle ? -1 : 1;
  return x->order - y->order;
}

static void build_waves(void) {
  for (int n = 0; n < NODES; n++) {
    qsort(events[n], (size_t)event_count[n], sizeof(event_t), event_compare);
    int scan_en = wave_before[n] & 3;
    int request = (wave_before[n] >> 2) & 3;
    int k = 0;
    for (long long at = 0; at < wave_length; at++) {
      long long cycle = base_cycle + at;
      while (k < event_count[n] && events[n][k].cycle <= cycle) {
        if (events[n][k].signal == SIG_SCAN_EN)
          scan_en = events[n][k].value;
        else
          request = events[n][k].value;
        k++;
      }
      wave[n][at] = (uint8_t)((wave[n][at] & 0x10u) | (unsigned)scan_en |
                              ((unsigned)request << 2));
    }
    while (k < event_count[n]) {
      if (events[n][k].signal == SIG_SCAN_EN)
        scan_en = events[n][k].value;
      else
        request = events[n][k].value;
      k++;
    }
    wave_after[n] = scan_en | (request << 2);
  }
}

/* PREDICTION */
static model_t saved;

static void predict(int fill) {
  int pipe = model.pipe_stages;
  if (entry_count == 0) return;

  for (int i = 0; i < entry_count; i++) {
    entries[i].care = 0xFFFFu;
    entries[i].arrival = entries[i].pin_cycle + 1;
  }
  for (int n = 0; n < NODES; n++) {
    /* words of a field begun in an earlier run have left */
    field_t *field = &model.node[n].field;
    for (int k = 0; k < field->count; k++) {
      field->index[k] = -1;
      field->arrival[k] = -1000000 - 2 * k;
    }
  }
  /* In serial mode lane 0 passes all eight nodes and lane 1 is not taken. In parallel mode
   * each lane passes the four nodes of its own segment. */
  for (int n = 0; n < NODES; n++) {
    node_config_t *c = &model.config[n];
    const geometry_t *g = node_geometry(n);
    int lane = node_segment(n);
    int last_of_segment = model.parallel ? n % SEGMENT_NODES == SEGMENT_NODES - 1 : n == NODES - 1;
    if (c->enable) {
      if (c->offset + 2 * c->channels > 16 * g->words)
        warn("field does not fit in the data slice", n, 0);
      if (c->mask_offset + c->channels > 16 * g->mask_words)
        warn("mask field does not fit in the mask slice", n, 0);
      for (int i = 0; i < entry_count; i++)
        if (entries[i].valid && entries[i].lane == lane) node_word(n, i, fill);
    }
    int node_latency = c->enable ? NODE_LATENCY : 1;
    for (int i = 0; i < entry_count; i++)
      if (entries[i].lane == lane) entries[i].arrival += node_latency + (last_of_segment ? 0 : pipe);
  }
  for (int g = 0; g < SEGMENTS; g++) latency[g] = stream_latency_of(g);
  for (int i = 0; i < entry_count; i++) {
    /* the return register */
    if (!model.parallel && entries[i].lane != 0) continue;
    if (entries[i].arrival + 1 != entries[i].pin_cycle + latency[entries[i].lane])
      warn("internal latency mismatch", -1, entries[i].pin_cycle);
  }
}

int stream_predict(int fill) {
  ensure_ready();
  warnings = 0;
  if (entry_count == 0) return 0;

  if (fill) {
    /* responses of a clean run, without injected errors, written into every field */
    saved = model;
    recording = 0;
    predict(1);
    filled = realloc(filled, sizeof(uint16_t) * (size_t)entry_count);
    for (int i = 0; i < entry_count; i++) filled[i] = entries[i].data;
    filled_count = entry_count;
    model = saved;
    for (int i = 0; i < entry_count; i++) entries[i].data = filled[i];
    return warnings;
  }

  /* records of this run */
  long long first_cycle = entries[0].pin_cycle;
  long long last_cycle = entries[0].pin_cycle;
  for (int i = 1; i < entry_count; i++) {
    if (entries[i].pin_cycle < first_cycle) first_cycle = entries[i].pin_cycle;
    if (entries[i].pin_cycle > last_cycle) last_cycle = entries[i].pin_cycle;
  }
  int longest = stream_latency_of(0) > stream_latency_of(1) ? stream_latency_of(0)
                                                             : stream_latency_of(1);
  base_cycle = first_cycle;
  horizon = last_cycle + longest + TAIL_CYCLES;
  wave_length = horizon - base_cycle + 1;
  for (int n = 0; n < NODES; n++) {
    event_count[n] = 0;
    shift_count[n] = 0;
    status_count[n] = 0;
    wave[n] = realloc(wave[n], (size_t)wave_length);
    wave_scan_in[n] = realloc(wave_scan_in[n], sizeof(uint16_t) * (size_t)wave_length);
    memset(wave[n], 0, (size_t)wave_length);
    memset(wave_scan_in[n], 0, sizeof(uint16_t) * (size_t)wave_length);
    wave_before[n] = model.node[n].scan_en | (model.node[n].request << 2);
    recording = 1;
    note_status(n, base_cycle - 1000000);
  }
  recording = 1;
  predict(0);
  recording = 0;
  build_waves();

  /* returned words per pin pair; pin pair 1 returns nothing in serial mode */
  for (int g = 0; g < SEGMENTS; g++) {
    int first = -1, last = -1;
    bus_length[g] = 0;
    if (g > 0 && !model.parallel) continue;
    for (int i = 0; i < entry_count; i++) {
      if (entries[i].lane != g) continue;
      if (first < 0) first = i;
      last = i;
    }
    if (first < 0) continue;
    bus_base[g] = entries[first].pin_cycle + latency[g];
    bus_length[g] = entries[last].pin_cycle - entries[first].pin_cycle + 1;
    bus_valid[g] = realloc(bus_valid[g], (size_t)bus_length[g]);
    bus_data[g] = realloc(bus_data[g], sizeof(uint16_t) * (size_t)bus_length[g]);
    bus_care[g] = realloc(bus_care[g], sizeof(uint16_t) * (size_t)bus_length[g]);
    memset(bus_valid[g], 0, (size_t)bus_length[g]);
    memset(bus_data[g], 0, sizeof(uint16_t) * (size_t)bus_length[g]);
    memset(bus_care[g], 0, sizeof(uint16_t) * (size_t)bus_length[g]);
    for (int i = first; i <= last; i++) {
      if (entries[i].lane != g) continue;
      long long at = entries[i].pin_cycle - entries[first].pin_cycle;
      bus_valid[g][at] = (uint8_t)entries[i].valid;
      bus_data[g][at] = entries[i].data;
      bus_care[g][at] = entries[i].valid ? entries[i].care : 0;
    }
  }
  return warnings;
}

int stream_filled(int index) {
  if (index < 0 || index >= filled_count) return 0;
  return filled[index];
}

/* EXPECTATIONS
 * Bus: bits 15:0 data, 31:16 bits to compare, 32 valid. */
long long stream_expect_pins(int pair, long long cycle) {
  if (pair < 0 || pair >= SEGMENTS || !bus_valid[pair] || bus_length[pair] == 0) return 0;
  long long at = cycle - bus_base[pair];
  if (at < 0 || at >= bus_length[pair]) return 0;
  return (long long)bus_data[pair][at] | ((long long)bus_care[pair][at] << 16) |
         ((long long)bus_valid[pair][at] << 32);
}

long long stream_expect_bus(long long cycle) { return stream_expect_pins(0, cycle); }

/* Node: bits 1:0 scan enable, 3:2 request (0, 1 or 2 for either), 4 shift, 20:5 scan-in. */
long long stream_expect_node(int node, long long cycle) {
  ensure_ready();
  if (wave_length == 0) return (long long)(model.node[node].scan_en | (model.node[node].request << 2));
  long long at = cycle - base_cycle;
  if (at < 0) return wave_before[node];
  if (at >= wave_length) return wave_after[node];
  return (long long)wave[node][at] | ((long long)wave_scan_in[node][at] << 5);
}

int stream_shift_count(int node) { return shift_count[node]; }

long long stream_shift_cycle(int node, int index) {
  if (index < 0 || index >= shift_count[node]) return -1;
  return shifts[node][index].cycle;
}

int stream_shift_response(int node, int index) {
  if (index < 0 || index >= shift_count[node]) return -1;
  return shifts[node][index].response;
}

long long stream_status(int node) {
  ensure_ready();
  return status_word(node);
}

/* status as recorded up to a cycle of the last run */
long long stream_status_at(int node, long long cycle) {
  ensure_ready();
  long long value = status_word(node);
  int found = 0;
  long long best = -1;
  for (int i = 0; i < status_count[node]; i++) {
    if (status_events[node][i].cycle <= cycle && status_events[node][i].cycle >= best) {
      best = status_events[node][i].cycle;
      value = status_events[node][i].status;
      found = 1;
    }
  }
  return found ? value : status_word(node);
}

int stream_run_latency(void) { return latency[0]; }

int stream_warnings(void) { return warnings; }

long long stream_horizon(void) { return horizon; }
