/* Reference model of the redundancy-analysis engine, one per March controller. */

#include <stdint.h>
#include <string.h>

#define BIRA_CONTROLLERS 3
#define BIRA_SLOTS 8
#define BIRA_CANDIDATES 6

#define STATUS_CLEAN 0
#define STATUS_REPAIRED 1
#define STATUS_UNREPAIRABLE 2
#define STATUS_UNTESTED 3

/* REPAIR VALUE FORMAT */
#define ROW_BITS 11
#define IO_BITS 6
#define ROW_MASK ((1u << ROW_BITS) - 1u)
#define IO_MASK ((1u << IO_BITS) - 1u)
#define ROW_FIELD(spare) (4 + ROW_BITS * (spare))
#define IO_FIELD(spare) (4 + 2 * ROW_BITS + IO_BITS * (spare))
#define VALUE_MASK ((UINT64_C(1) << (4 + 2 * ROW_BITS + 2 * IO_BITS)) - 1u)

/* RECORD FIELDS */
#define RECORD_MORE(record) ((record) & 1u)
#define RECORD_LAST_IO(record) (((record) >> 1) & IO_MASK)
#define RECORD_FIRST_IO(record) (((record) >> 7) & IO_MASK)
#define RECORD_ROW(record) (((record) >> 13) & ROW_MASK)
#define RECORD_SLOT(record) (((record) >> 24) & 7u)

enum { SPARE_NONE, SPARE_ROW, SPARE_IO };

/* Candidate orders 0 to 5: RRCC, RCRC, RCCR, CRRC, CRCR, CCRR */
static const char *const orders[BIRA_CANDIDATES] = {"RRCC", "RCRC", "RCCR",
                                                    "CRRC", "CRCR", "CCRR"};

typedef struct {
  int alive;
  uint64_t value;
  unsigned new_rows; /* spare rows taken during the test */
  unsigned new_ios;  /* spare I/Os taken during the test */
} candidate_t;

typedef struct {
  int status;
  int changed;
  uint64_t shadow;
  candidate_t candidates[BIRA_CANDIDATES];
} slot_t;

static slot_t engines[BIRA_CONTROLLERS][BIRA_SLOTS];
static int engines_ready;

static slot_t *slot_at(int ctrl, int slot) {
  if (ctrl < 0 || ctrl >= BIRA_CONTROLLERS || slot < 0 || slot >= BIRA_SLOTS) return NULL;
  return &engines[ctrl][slot];
}

/* FIELDS OF A REPAIR VALUE */
static int row_enabled(uint64_t value, int spare) { return (int)((value >> spare) & 1u); }

static int io_enabled(uint64_t value, int spare) { return (int)((value >> (2 + spare)) & 1u); }

static unsigned row_of(uint64_t value, int spare) {
  return (unsigned)(value >> ROW_FIELD(spare)) & ROW_MASK;
}

static unsigned io_of(uint64_t value, int spare) {
  return (unsigned)(value >> IO_FIELD(spare)) & IO_MASK;
}

static int spares_in_use(uint64_t value) {
  int count = 0;
  for (int bit = 0; bit < 4; bit++) count += (int)((value >> bit) & 1u);
  return count;
}

/* LINES OF A SLOT AND OF A CANDIDATE */
static int replaced_row(const slot_t *state, unsigned row) {
  for (int spare = 0; spare < 2; spare++)
    if (row_enabled(state->shadow, spare) && row_of(state->shadow, spare) == row) return 1;
  return 0;
}

static int replaced_io(const slot_t *state, unsigned io) {
  for (int spare = 0; spare < 2; spare++)
    if (io_enabled(state->shadow, spare) && io_of(state->shadow, spare) == io) return 1;
  return 0;
}

static int new_row(const candidate_t *candidate, unsigned row) {
  for (int spare = 0; spare < 2; spare++)
    if (((candidate->new_rows >> spare) & 1u) && row_of(candidate->value, spare) == row) return 1;
  return 0;
}

static int new_io(const candidate_t *candidate, unsigned io) {
  for (int spare = 0; spare < 2; spare++)
    if (((candidate->new_ios >> spare) & 1u) && io_of(candidate->value, spare) == io) return 1;
  return 0;
}

static int free_rows(const candidate_t *candidate) {
  return !row_enabled(candidate->value, 0) + !row_enabled(candidate->value, 1);
}

static int free_ios(const candidate_t *candidate) {
  return !io_enabled(candidate->value, 0) + !io_enabled(candidate->value, 1);
}

/* TAKING SPARES */
/* Each returns 0 when no spare of the kind is free */
static int take_row(candidate_t *candidate, unsigned row) {
  for (int spare = 0; spare < 2; spare++) {
    if (row_enabled(candidate->value, spare)) continue;
    candidate->value &= ~((uint64_t)ROW_MASK << ROW_FIELD(spare));
    candidate->value |= ((uint64_t)row << ROW_FIELD(spare)) | ((uint64_t)1 << spare);
    candidate->new_rows |= 1u << spare;
    return 1;
  }
  return 0;
}

static int take_io(candidate_t *candidate, unsigned io) {
  for (int spare = 0; spare < 2; spare++) {
    if (io_enabled(candidate->value, spare)) continue;
    candidate->value &= ~((uint64_t)IO_MASK << IO_FIELD(spare));
    candidate->value |= ((uint64_t)io << IO_FIELD(spare)) | ((uint64_t)1 << (2 + spare));
    candidate->new_ios |= 1u << spare;
    return 1;
  }
  return 0;
}

/* Kind of the first letter of the order that no spare in use has consumed */
static int next_spare(const candidate_t *candidate, int order) {
  int rows_used = 2 - free_rows(candidate);
  int ios_used = 2 - free_ios(candidate);
  for (int letter = 0; letter < 4; letter++) {
    if (orders[order][letter] == 'R') {
      if (rows_used == 0) return SPARE_ROW;
      rows_used--;
    } else {
      if (ios_used == 0) return SPARE_IO;
      ios_used--;
    }
  }
  return SPARE_NONE;
}

/* RULES */
static void apply_record(const slot_t *state, candidate_t *candidate, int order, uint32_t record) {
  unsigned row = RECORD_ROW(record);
  int more = (int)RECORD_MORE(record);
  unsigned failing[2];
  int failing_count = 0;
  int uncovered = 0;
  int any_replaced_io = 0;

  if (!more) {
    failing[failing_count++] = RECORD_FIRST_IO(record);
    if (RECORD_LAST_IO(record) != RECORD_FIRST_IO(record))
      failing[failing_count++] = RECORD_LAST_IO(record);
  }
  for (int i = 0; i < failing_count; i++) {
    if (replaced_io(state, failing[i])) any_replaced_io = 1;
    if (!new_io(candidate, failing[i])) uncovered++;
  }

  /* 1: the fault lies in a spare row */
  if (replaced_row(state, row)) {
    if (more || any_replaced_io) {
      candidate->alive = 0;
      return;
    }
    for (int i = 0; i < failing_count; i++) {
      if (new_io(candidate, failing[i])) continue;
      if (!take_io(candidate, failing[i])) {
        candidate->alive = 0;
        return;
      }
    }
    return;
  }

  /* 2: row already taken */
  if (new_row(candidate, row)) return;

  /* 3: row forced */
  if (any_replaced_io || more || uncovered > free_ios(candidate)) {
    if (!take_row(candidate, row)) candidate->alive = 0;
    return;
  }

  /* 4: next spare in order */
  for (int i = 0; i < failing_count; i++) {
    if (new_io(candidate, failing[i])) continue;
    switch (next_spare(candidate, order)) {
      case SPARE_ROW:
        take_row(candidate, row);
        return;
      case SPARE_IO:
        take_io(candidate, failing[i]);
        break;
      default:
        candidate->alive = 0;
        return;
    }
  }
}

static void update_results(slot_t *state) {
  int alive = 0;
  for (int c = 0; c < BIRA_CANDIDATES; c++) alive |= state->candidates[c].alive;
  state->status = alive ? STATUS_REPAIRED : STATUS_UNREPAIRABLE;
  state->changed = alive;
}

static void ensure_ready(void) {
  if (engines_ready) return;
  engines_ready = 1;
  for (int ctrl = 0; ctrl < BIRA_CONTROLLERS; ctrl++)
    for (int slot = 0; slot < BIRA_SLOTS; slot++) {
      memset(&engines[ctrl][slot], 0, sizeof(slot_t));
      engines[ctrl][slot].status = STATUS_UNTESTED;
    }
}

/* DPI-C */
void bira_model_reset(int ctrl) {
  ensure_ready();
  for (int slot = 0; slot < BIRA_SLOTS; slot++) {
    slot_t *state = slot_at(ctrl, slot);
    if (!state) return;
    memset(state, 0, sizeof(slot_t));
    state->status = STATUS_UNTESTED;
  }
}

void bira_model_start(int ctrl, int slot, int64_t shadow) {
  slot_t *state;
  ensure_ready();
  state = slot_at(ctrl, slot);
  if (!state) return;
  state->status = STATUS_CLEAN;
  state->changed = 0;
  state->shadow = (uint64_t)shadow & VALUE_MASK;
  for (int c = 0; c < BIRA_CANDIDATES; c++) {
    state->candidates[c].alive = 1;
    state->candidates[c].value = state->shadow;
    state->candidates[c].new_rows = 0;
    state->candidates[c].new_ios = 0;
  }
}

/* A record of a slot outside a test (status 3) changes nothing */
void bira_model_record(int ctrl, int record) {
  uint32_t bits = (uint32_t)record;
  slot_t *state;
  ensure_ready();
  state = slot_at(ctrl, (int)RECORD_SLOT(bits));
  if (!state || state->status == STATUS_UNTESTED) return;
  for (int c = 0; c < BIRA_CANDIDATES; c++)
    if (state->candidates[c].alive) apply_record(state, &state->candidates[c], c, bits);
  update_results(state);
}

int bira_model_status(int ctrl, int slot) {
  const slot_t *state;
  ensure_ready();
  state = slot_at(ctrl, slot);
  return state ? state->status : STATUS_UNTESTED;
}

int bira_model_changed(int ctrl, int slot) {
  const slot_t *state;
  ensure_ready();
  state = slot_at(ctrl, slot);
  return state ? state->changed : 0;
}

/* Number of the alive candidate with the fewest spares, lowest first, or -1 */
int bira_model_winner(int ctrl, int slot) {
  const slot_t *state;
  int best = -1;
  ensure_ready();
  state = slot_at(ctrl, slot);
  if (!state || state->status != STATUS_REPAIRED) return -1;
  for (int c = 0; c < BIRA_CANDIDATES; c++) {
    if (!state->candidates[c].alive) continue;
    if (best < 0 || spares_in_use(state->candidates[c].value) <
                        spares_in_use(state->candidates[best].value))
      best = c;
  }
  return best;
}

int64_t bira_model_solution(int ctrl, int slot) {
  const slot_t *state;
  int best;
  ensure_ready();
  state = slot_at(ctrl, slot);
  if (!state) return 0;
  if (state->status == STATUS_CLEAN) return (int64_t)state->shadow;
  best = bira_model_winner(ctrl, slot);
  return best < 0 ? 0 : (int64_t)state->candidates[best].value;
}

void bira_model_clear_changed(int ctrl, int slot) {
  slot_t *state;
  ensure_ready();
  state = slot_at(ctrl, slot);
  if (state) state->changed = 0;
}

/* Spares in use by a candidate, or -1 once it is dropped or outside a test */
int bira_model_candidate_spares(int ctrl, int slot, int candidate) {
  const slot_t *state;
  ensure_ready();
  state = slot_at(ctrl, slot);
  if (!state || candidate < 0 || candidate >= BIRA_CANDIDATES) return -1;
  if (state->status == STATUS_UNTESTED || !state->candidates[candidate].alive) return -1;
  return spares_in_use(state->candidates[candidate].value);
}

int64_t bira_model_candidate_value(int ctrl, int slot, int candidate) {
  const slot_t *state;
  ensure_ready();
  state = slot_at(ctrl, slot);
  if (!state || candidate < 0 || candidate >= BIRA_CANDIDATES) return 0;
  if (state->status == STATUS_UNTESTED || !state->candidates[candidate].alive) return 0;
  return (int64_t)state->candidates[candidate].value;
}
