#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#define MARCH_MEMS 24
#define MARCH_CONTROLLERS 3
#define MARCH_SLOTS 8
#define MARCH_GROUPS 8
#define MARCH_ELEMENTS 16
#define MARCH_MAX_FAULTS 64
#define MARCH_ENTRY_WORDS 4
#define MARCH_ENTRY_SYNC 0x5A3u
#define MARCH_LONG_AGO (-((int64_t)1 << 50))
#define MARCH_NO_TIME INT64_MIN

/* PAUSE AND RETENTION INTERFACE
 *
 * Pause elements (count 0) follow the timing of the specification's March run,
 * with no hold other than the record rule's (below) when it is on: one
 * operation a cycle, no cycle between elements, a pause after an access adds
 * exactly D idle cycles, leading pauses count from the grant and the first
 * access of a group is in cycle G + 2 + its leading D.
 *
 *   march_pause_duration(code)          D of a pause element code
 *   march_refused(c)                    1 when no element 0 to last is an access element
 *   march_run(c)                        -2 for such a microcode (no access, logs emptied)
 *   march_access_time(m, i)             cycle of access i relative to its group's grant
 *   march_access_element(m, i)          element index of access i, pauses counted
 *   march_access_operation(m, i)        operation index of access i within its element
 *   march_access_fail(m, i)             read data XOR expected data, 0 for writes
 *   march_group_first(c, g)             cycle of the group's first access, from its grant
 *   march_group_last(c, g)              cycle of the group's last access, from its grant
 *   march_group_end(c, g)               cycle of the request for the next group (the last
 *                                       access plus trailing pauses plus one), from its grant
 *   march_group_grant(c, g)             grant of group g from the run's first grant, when each
 *                                       request is granted in its own cycle (scheduler off)
 *   march_group_pause(c, g)             cycles of pause in the group (one pass of the microcode)
 *   march_add_retention(m, row, col, v, T)
 *                                       data-retention fault on a physical cell: holding v
 *                                       for more than T cycles since its last write, the
 *                                       cell takes and keeps the opposite value
 *   march_longest_gap(m, addr)          longest write-to-read gap at addr in the last run,
 *                                       over every address when addr is -1, -1 if none
 *   march_retention_found(m)            failing reads of the last run that saw a cell of a
 *                                       retention fault after it lost its value
 *
 * A retention cell last written outside a run counts as written long ago, and
 * the system accesses march_write and march_read never lose a value.
 */

/* Fault kinds, shared with the memory model */
enum {
  MARCH_FAULT_STUCK = 0,       /* cell reads value */
  MARCH_FAULT_NO_RISE = 1,     /* cell fails to go 0 to 1 */
  MARCH_FAULT_NO_FALL = 2,     /* cell fails to go 1 to 0 */
  MARCH_FAULT_COUPLE_RISE = 3, /* aggressor rising sets victim (value 0, 1, or 2 to invert) */
  MARCH_FAULT_COUPLE_FALL = 4, /* aggressor falling sets victim */
  MARCH_FAULT_IO = 5,          /* sense amplifier of physical I/O column reads value */
  MARCH_FAULT_RETENTION = 6    /* cell holding value loses it after limit cycles */
};

typedef struct {
  int kind;
  int row;
  int column;
  int value;
  int aggressor_row;
  int aggressor_column;
  int64_t limit;
  int64_t written;
  int decayed;
} march_fault_t;

typedef struct {
  int32_t addr;
  int32_t write;
  int64_t wdata;
  int32_t step;
  int64_t time;
  int32_t element;
  int32_t operation;
  int64_t difference;
  int32_t delayed; /* cycles the record rule added before this access */
} march_access_t;

/* Fail entry, as the 128-bit packing gives it in four 32-bit words */
typedef struct {
  uint32_t word[MARCH_ENTRY_WORDS];
} march_entry_t;

typedef struct {
  int row_bits;
  int col_bits;
  int width;
  int enable;
  int group;
  int row_en;
  int row[2];
  int io_en;
  int io[2];
  uint8_t *cells;
  int fault_count;
  march_fault_t faults[MARCH_MAX_FAULTS];
  int32_t *records;
  int record_count;
  int record_capacity;
  march_access_t *accesses;
  int access_count;
  int access_capacity;
  march_entry_t *entries;
  int entry_count;
  int entry_capacity;
  int retention_reads;
  int latency2; /* the collar reads with latency 2 */
} march_memory_t;

typedef struct {
  int element[MARCH_ELEMENTS];
  int last;
  int background;
  int fast_row;
  int xor_mask;
  int depth[MARCH_GROUPS];
  int64_t first[MARCH_GROUPS];
  int64_t last_access[MARCH_GROUPS];
  int64_t end[MARCH_GROUPS];
  int64_t grant[MARCH_GROUPS];
  int64_t pause[MARCH_GROUPS];
} march_controller_t;

static march_memory_t memories[MARCH_MEMS];
static march_controller_t controllers[MARCH_CONTROLLERS];

static const int march_c_minus[6] = {0x0012, 0x00C4, 0x0064, 0x00C5, 0x0065, 0x0002};

/* Cycle of the access being simulated, MARCH_NO_TIME outside a run */
static int64_t march_now = MARCH_NO_TIME;

/* Access times seen at the ports, which a run started by march_run_seen gives
 * each memory's accesses in turn for its retention cells */
static int64_t *seen_times[MARCH_MEMS];
static int seen_count[MARCH_MEMS];
static int seen_capacity[MARCH_MEMS];
static int use_seen;

/* RECORD RULE
 * With use_record_rule set, the run pauses as the specification's fault
 * records section states, with a FIFO that always has room. Every collar
 * keeps one record in a register, and the controller takes one register a
 * cycle, round-robin over the group's members from the one after the last
 * taken. A latency-1 read is at compare in the cycle after it, and stays at
 * compare while its record register is full and not taken, which pauses the
 * run. The specification's wording leaves open whether a read whose record
 * loaded in a pause that another collar caused is still at compare after
 * it. Here it is not, because its compare has ended.
 *
 * A latency-2 collar whose failing read in cycle t is followed by its next
 * read in cycle t + 1 leaves cycle t + 2 without an operation. The
 * specification only says that a latency-2 record waiting behind another
 * pauses the run as needed, and here it waits at compare as a latency-1 read
 * does. */
static int use_record_rule;

typedef struct {
  int full;          /* record register */
  int at_compare;    /* latency 1: a read at compare */
  int compare_fails;
  int in_macro;      /* latency 2: a read of the last cycle */
  int macro_fails;
  int due;           /* latency 2: a read of two cycles ago, at compare */
  int due_fails;
} march_collar_t;

/* GEOMETRY */
static int mux_of(const march_memory_t *memory) { return 1 << memory->col_bits; }

static int rows_of(const march_memory_t *memory) { return 1 << memory->row_bits; }

static size_t cell_index(const march_memory_t *memory, int row, int io, int column) {
  return ((size_t)row * (size_t)(memory->width + 2) + (size_t)io) * (size_t)mux_of(memory) +
         (size_t)column;
}

static int physical_row(const march_memory_t *memory, int row) {
  if ((memory->row_en & 1) && memory->row[0] == row) return rows_of(memory);
  if ((memory->row_en & 2) && memory->row[1] == row) return rows_of(memory) + 1;
  return row;
}

static int physical_io(const march_memory_t *memory, int bit) {
  if ((memory->io_en & 1) && memory->io[0] == bit) return memory->width;
  if ((memory->io_en & 2) && memory->io[1] == bit) return memory->width + 1;
  return bit;
}

/* RETENTION */
static void retention_settle(march_memory_t *memory, int row, int io, int column) {
  int physical_column = io * mux_of(memory) + column;
  uint8_t *cell = &memory->cells[cell_index(memory, row, io, column)];
  if (march_now == MARCH_NO_TIME) return;
  for (int f = 0; f < memory->fault_count; f++) {
    march_fault_t *fault = &memory->faults[f];
    if (fault->kind != MARCH_FAULT_RETENTION || fault->row != row ||
        fault->column != physical_column)
      continue;
    if (*cell == fault->value && march_now - fault->written > fault->limit) {
      *cell = (uint8_t)(fault->value ^ 1);
      fault->decayed = 1;
    }
  }
}

static void retention_written(march_memory_t *memory, int row, int io, int column) {
  int physical_column = io * mux_of(memory) + column;
  for (int f = 0; f < memory->fault_count; f++) {
    march_fault_t *fault = &memory->faults[f];
    if (fault->kind != MARCH_FAULT_RETENTION || fault->row != row ||
        fault->column != physical_column)
      continue;
    fault->written = march_now == MARCH_NO_TIME ? MARCH_LONG_AGO : march_now;
    fault->decayed = 0;
  }
}

/* CELL ACCESS */
static int cell_read(const march_memory_t *memory, int row, int io, int column) {
  int value = memory->cells[cell_index(memory, row, io, column)];
  int physical_column = io * mux_of(memory) + column;
  for (int f = 0; f < memory->fault_count; f++) {
    const march_fault_t *fault = &memory->faults[f];
    if (fault->kind == MARCH_FAULT_STUCK && fault->row == row && fault->column == physical_column)
      value = fault->value;
  }
  for (int f = 0; f < memory->fault_count; f++) {
    const march_fault_t *fault = &memory->faults[f];
    if (fault->kind == MARCH_FAULT_IO && fault->column == io) value = fault->value;
  }
  return value;
}

static int stored_bit(const march_memory_t *memory, int row, int physical_column) {
  int mux = mux_of(memory);
  return memory->cells[cell_index(memory, row, physical_column / mux, physical_column % mux)];
}

static void cell_write(march_memory_t *memory, int row, int io, int column, int value) {
  uint8_t *cell = &memory->cells[cell_index(memory, row, io, column)];
  int physical_column = io * mux_of(memory) + column;
  retention_settle(memory, row, io, column);
  for (int f = 0; f < memory->fault_count; f++) {
    const march_fault_t *fault = &memory->faults[f];
    if (fault->row != row || fault->column != physical_column) continue;
    if (fault->kind == MARCH_FAULT_NO_RISE && *cell == 0 && value == 1) value = 0;
    if (fault->kind == MARCH_FAULT_NO_FALL && *cell == 1 && value == 0) value = 1;
    if (fault->kind == MARCH_FAULT_STUCK) value = fault->value;
  }
  *cell = (uint8_t)value;
  retention_written(memory, row, io, column);
}

/* WORD ACCESS */
static uint64_t word_read(march_memory_t *memory, int addr) {
  int row = physical_row(memory, addr >> memory->col_bits);
  int column = addr & (mux_of(memory) - 1);
  uint64_t data = 0;
  for (int bit = 0; bit < memory->width; bit++) {
    retention_settle(memory, row, physical_io(memory, bit), column);
    if (cell_read(memory, row, physical_io(memory, bit), column)) data |= (uint64_t)1 << bit;
  }
  return data;
}

/* Bits of a failing read that show a retention cell after its loss */
static int retention_seen(const march_memory_t *memory, int addr, uint64_t difference) {
  int row = physical_row(memory, addr >> memory->col_bits);
  int column = addr & (mux_of(memory) - 1);
  for (int bit = 0; bit < memory->width; bit++) {
    int physical_column = physical_io(memory, bit) * mux_of(memory) + column;
    if (!((difference >> bit) & 1)) continue;
    for (int f = 0; f < memory->fault_count; f++) {
      const march_fault_t *fault = &memory->faults[f];
      if (fault->kind == MARCH_FAULT_RETENTION && fault->decayed && fault->row == row &&
          fault->column == physical_column)
        return 1;
    }
  }
  return 0;
}

static void word_write(march_memory_t *memory, int addr, uint64_t data) {
  int row = physical_row(memory, addr >> memory->col_bits);
  int column = addr & (mux_of(memory) - 1);
  int before[MARCH_MAX_FAULTS];

  for (int f = 0; f < memory->fault_count; f++) {
    const march_fault_t *fault = &memory->faults[f];
    before[f] = stored_bit(memory, fault->aggressor_row, fault->aggressor_column);
  }

  for (int bit = 0; bit < memory->width; bit++)
    cell_write(memory, row, physical_io(memory, bit), column, (int)((data >> bit) & 1));

  /* Couplings act after the whole word is stored */
  for (int f = 0; f < memory->fault_count; f++) {
    const march_fault_t *fault = &memory->faults[f];
    int after;
    int triggered;
    uint8_t *victim;
    if (fault->kind != MARCH_FAULT_COUPLE_RISE && fault->kind != MARCH_FAULT_COUPLE_FALL) continue;
    after = stored_bit(memory, fault->aggressor_row, fault->aggressor_column);
    triggered = fault->kind == MARCH_FAULT_COUPLE_RISE ? (before[f] == 0 && after == 1)
                                                       : (before[f] == 1 && after == 0);
    if (!triggered) continue;
    victim = &memory->cells[cell_index(memory, fault->row, fault->column / mux_of(memory),
                                       fault->column % mux_of(memory))];
    *victim = fault->value == 2 ? (uint8_t)(*victim ^ 1) : (uint8_t)fault->value;
  }
}

/* LOGS */
static void add_record(march_memory_t *memory, int32_t record) {
  if (memory->record_count == memory->record_capacity) {
    memory->record_capacity = memory->record_capacity ? 2 * memory->record_capacity : 256;
    memory->records = realloc(memory->records, sizeof(int32_t) * (size_t)memory->record_capacity);
  }
  memory->records[memory->record_count++] = record;
}

static march_access_t *add_access(march_memory_t *memory, int addr, int write, uint64_t wdata,
                                  int step) {
  march_access_t *access;
  if (memory->access_count == memory->access_capacity) {
    memory->access_capacity = memory->access_capacity ? 2 * memory->access_capacity : 1024;
    memory->accesses =
        realloc(memory->accesses, sizeof(march_access_t) * (size_t)memory->access_capacity);
  }
  access = &memory->accesses[memory->access_count++];
  access->addr = addr;
  access->write = write;
  access->wdata = (int64_t)wdata;
  access->step = step;
  access->time = march_now;
  access->element = -1;
  access->operation = -1;
  access->difference = 0;
  access->delayed = 0;
  return access;
}

static void add_entry(march_memory_t *memory, int controller, int slot, int element,
                      int operation, int row, int column, uint64_t difference) {
  march_entry_t *entry;
  if (memory->entry_count == memory->entry_capacity) {
    memory->entry_capacity = memory->entry_capacity ? 2 * memory->entry_capacity : 256;
    memory->entries =
        realloc(memory->entries, sizeof(march_entry_t) * (size_t)memory->entry_capacity);
  }
  entry = &memory->entries[memory->entry_count++];
  entry->word[0] = MARCH_ENTRY_SYNC | ((uint32_t)controller & 3u) << 12 |
                   ((uint32_t)slot & 7u) << 14 | ((uint32_t)element & 15u) << 17 |
                   ((uint32_t)operation & 7u) << 21 | ((uint32_t)row & 0xFFu) << 24;
  entry->word[1] = ((uint32_t)row >> 8 & 7u) | ((uint32_t)column & 7u) << 3;
  entry->word[2] = (uint32_t)difference;
  entry->word[3] = (uint32_t)(difference >> 32);
}

static int valid_memory(int mem) { return mem >= 0 && mem < MARCH_MEMS; }

static int valid_controller(int controller) {
  return controller >= 0 && controller < MARCH_CONTROLLERS;
}

/* SETUP */
void march_reset(void) {
  for (int m = 0; m < MARCH_MEMS; m++) {
    free(memories[m].cells);
    free(memories[m].records);
    free(memories[m].accesses);
    free(memories[m].entries);
  }
  memset(memories, 0, sizeof(memories));
  memset(controllers, 0, sizeof(controllers));
  for (int c = 0; c < MARCH_CONTROLLERS; c++) {
    for (int e = 0; e < 6; e++) controllers[c].element[e] = march_c_minus[e];
    controllers[c].last = 5;
  }
  march_now = MARCH_NO_TIME;
}

int march_set_memory(int mem, int row_bits, int col_bits, int width) {
  march_memory_t *memory;
  if (!valid_memory(mem) || row_bits < 1 || row_bits > 11 || col_bits < 0 || col_bits > 3 ||
      width < 1 || width > 64)
    return -1;
  memory = &memories[mem];
  free(memory->cells);
  memory->row_bits = row_bits;
  memory->col_bits = col_bits;
  memory->width = width;
  memory->cells = calloc((size_t)(rows_of(memory) + 2) * (size_t)(width + 2) *
                             (size_t)mux_of(memory),
                         1);
  return memory->cells ? 0 : -1;
}

void march_set_collar(int mem, int enable, int group) {
  if (!valid_memory(mem)) return;
  memories[mem].enable = enable & 1;
  memories[mem].group = group & 7;
}

void march_set_element(int controller, int element, int value) {
  if (!valid_controller(controller) || element < 0 || element >= MARCH_ELEMENTS) return;
  controllers[controller].element[element] = value & 0xFFFF;
}

void march_set_control(int controller, int last, int background, int fast_row, int xor_mask) {
  if (!valid_controller(controller)) return;
  controllers[controller].last = last & 15;
  controllers[controller].background = background & 3;
  controllers[controller].fast_row = fast_row & 1;
  controllers[controller].xor_mask = xor_mask & 0x3FFF;
}

void march_set_repair(int mem, int row_en, int row0, int row1, int io_en, int io0, int io1) {
  if (!valid_memory(mem)) return;
  memories[mem].row_en = row_en & 3;
  memories[mem].row[0] = row0;
  memories[mem].row[1] = row1;
  memories[mem].io_en = io_en & 3;
  memories[mem].io[0] = io0;
  memories[mem].io[1] = io1;
}

int march_add_fault(int mem, int kind, int row, int column, int value, int aggressor_row,
                    int aggressor_column) {
  march_memory_t *memory;
  march_fault_t *fault;
  int physical_rows;
  int physical_columns;
  if (!valid_memory(mem) || !memories[mem].cells) return -1;
  memory = &memories[mem];
  physical_rows = rows_of(memory) + 2;
  physical_columns = (memory->width + 2) * mux_of(memory);
  if (memory->fault_count == MARCH_MAX_FAULTS || kind < 0 || kind > MARCH_FAULT_RETENTION)
    return -1;
  if (kind == MARCH_FAULT_IO) {
    if (column < 0 || column >= memory->width + 2) return -1;
    row = 0;
    aggressor_row = 0;
    aggressor_column = 0;
  } else if (row < 0 || row >= physical_rows || column < 0 || column >= physical_columns) {
    return -1;
  }
  if (kind == MARCH_FAULT_RETENTION && (value < 0 || value > 1)) return -1;
  if (kind == MARCH_FAULT_COUPLE_RISE || kind == MARCH_FAULT_COUPLE_FALL) {
    if (aggressor_row < 0 || aggressor_row >= physical_rows || aggressor_column < 0 ||
        aggressor_column >= physical_columns || value < 0 || value > 2)
      return -1;
  } else {
    aggressor_row = 0;
    aggressor_column = 0;
  }
  fault = &memory->faults[memory->fault_count++];
  fault->kind = kind;
  fault->row = row;
  fault->column = column;
  fault->value = value;
  fault->aggressor_row = aggressor_row;
  fault->aggressor_column = aggressor_column;
  fault->limit = 0;
  fault->written = MARCH_LONG_AGO;
  fault->decayed = 0;
  return 0;
}

int march_add_retention(int mem, int row, int column, int value, int64_t cycles) {
  if (cycles < 0 || march_add_fault(mem, MARCH_FAULT_RETENTION, row, column, value, 0, 0) != 0)
    return -1;
  memories[mem].faults[memories[mem].fault_count - 1].limit = cycles;
  return 0;
}

void march_clear_faults(int mem) {
  if (valid_memory(mem)) memories[mem].fault_count = 0;
}

/* System accesses outside a run, so that the contents stay in step with the macro */
void march_write(int mem, int addr, int64_t data) {
  if (valid_memory(mem) && memories[mem].cells)
    word_write(&memories[mem], addr & ((1 << (memories[mem].row_bits + memories[mem].col_bits)) - 1),
               (uint64_t)data);
}

int64_t march_read(int mem, int addr) {
  if (!valid_memory(mem) || !memories[mem].cells) return 0;
  return (int64_t)word_read(&memories[mem],
                            addr & ((1 << (memories[mem].row_bits + memories[mem].col_bits)) - 1));
}

/* PAUSES */
int64_t march_pause_duration(int code) {
  int mantissa = (code >> 4) & 15;
  int exponent = (code >> 8) & 31;
  if (exponent > 18) exponent = 18;
  return (int64_t)(16 + mantissa) << (exponent + 2);
}

static int is_pause(int value) { return ((value >> 1) & 7) == 0; }

int march_refused(int controller) {
  if (!valid_controller(controller)) return 0;
  for (int e = 0; e <= controllers[controller].last; e++)
    if (!is_pause(controllers[controller].element[e])) return 0;
  return 1;
}

/* MARCH RUN */
static int expected_bit(int background, int row, int physical_column) {
  switch (background) {
    case 1:
      return (row + physical_column) & 1;
    case 2:
      return row & 1;
    case 3:
      return physical_column & 1;
    default:
      return 0;
  }
}

static uint64_t expected_word(const march_memory_t *memory, int background, int row, int column,
                              int inverted) {
  uint64_t data = 0;
  for (int bit = 0; bit < memory->width; bit++)
    if (expected_bit(background, row, bit * mux_of(memory) + column) ^ inverted)
      data |= (uint64_t)1 << bit;
  return data;
}

static int32_t fault_record(int slot, int row, uint64_t difference) {
  int first = -1;
  int last = 0;
  int count = 0;
  for (int bit = 0; bit < 64; bit++) {
    if (!((difference >> bit) & 1)) continue;
    if (first < 0) first = bit;
    last = bit;
    count++;
  }
  return (int32_t)((count > 2 ? 1 : 0) | (last << 1) | (first << 7) | (row << 13) | (slot << 24));
}

/* RECORD REGISTERS */
static int collars_busy(const march_collar_t *collars, int count) {
  for (int i = 0; i < count; i++)
    if (collars[i].full || collars[i].at_compare || collars[i].in_macro || collars[i].due) return 1;
  return 0;
}

/* Takes a record for this cycle and returns 1 when no operation issues in it */
static int record_pause(march_memory_t *const *members, const march_collar_t *collars, int count,
                        int *turn, int *taken) {
  int pause = 0;
  *taken = -1;
  for (int k = 0; k < count; k++) {
    int i = (*turn + k) % count;
    if (!collars[i].full) continue;
    *taken = i;
    *turn = (i + 1) % count;
    break;
  }
  for (int i = 0; i < count; i++) {
    const march_collar_t *collar = &collars[i];
    int waiting = collar->full && *taken != i;
    if (!members[i]->latency2) {
      if (collar->at_compare && waiting) pause = 1;
    } else {
      if (collar->due && waiting) pause = 1;
      if (collar->due && collar->due_fails && collar->in_macro) pause = 1;
    }
  }
  return pause;
}

/* End of a cycle: the taken register empties, compares that find their
 * register free end and load a failing read's record, and the reads issued in
 * the cycle (none in a pause) enter the pipeline. */
static void record_advance(march_memory_t *const *members, march_collar_t *collars, int count,
                           int taken, const int *reads, const int *fails) {
  for (int i = 0; i < count; i++) {
    march_collar_t *collar = &collars[i];
    int read = reads && reads[i];
    if (taken == i) collar->full = 0;
    if (!members[i]->latency2) {
      if (collar->at_compare && !collar->full) {
        collar->full = collar->compare_fails;
        collar->at_compare = 0;
      }
      if (read) {
        collar->at_compare = 1;
        collar->compare_fails = fails[i];
      }
      continue;
    }
    if (collar->due && !collar->full) {
      collar->full = collar->due_fails;
      collar->due = 0;
    }
    if (!collar->due && collar->in_macro) {
      collar->due = 1;
      collar->due_fails = collar->macro_fails;
      collar->in_macro = 0;
    }
    if (read) {
      collar->in_macro = 1;
      collar->macro_fails = fails[i];
    }
  }
}

/* Returns the number of groups run, or -1 for a reserved operation count */
int march_run(int controller) {
  march_controller_t *control;
  int groups_run = 0;
  int64_t grant = 0; /* from the run's first grant, each request granted at once */
  if (!valid_controller(controller)) return -1;
  control = &controllers[controller];

  for (int e = 0; e <= control->last; e++) {
    int count = (control->element[e] >> 1) & 7;
    if (count == 7) return -1;
  }

  for (int s = 0; s < MARCH_SLOTS; s++) {
    march_memory_t *memory = &memories[controller * MARCH_SLOTS + s];
    memory->record_count = 0;
    memory->access_count = 0;
    memory->entry_count = 0;
    memory->retention_reads = 0;
    for (int f = 0; f < memory->fault_count; f++) {
      memory->faults[f].written = MARCH_LONG_AGO;
      memory->faults[f].decayed = 0;
    }
  }
  for (int g = 0; g < MARCH_GROUPS; g++) {
    control->depth[g] = 0;
    control->first[g] = -1;
    control->last_access[g] = -1;
    control->end[g] = -1;
    control->grant[g] = -1;
    control->pause[g] = 0;
  }
  if (march_refused(controller)) return -2;

  for (int g = 0; g < MARCH_GROUPS; g++) {
    march_memory_t *members[MARCH_SLOTS];
    int slots[MARCH_SLOTS];
    int member_count = 0;
    int row_bits = 0;
    int col_bits = 0;
    int depth;
    int step = 0;
    int64_t next = 2; /* cycle of the next operation, from the grant */
    march_collar_t collars[MARCH_SLOTS];
    int turn = 0; /* member the round-robin tries first */

    memset(collars, 0, sizeof(collars));
    for (int s = 0; s < MARCH_SLOTS; s++) {
      march_memory_t *memory = &memories[controller * MARCH_SLOTS + s];
      if (!memory->enable || memory->group != g || !memory->cells) continue;
      members[member_count] = memory;
      slots[member_count] = s;
      member_count++;
      if (memory->row_bits > row_bits) row_bits = memory->row_bits;
      col_bits = memory->col_bits;
    }
    if (member_count == 0) continue;
    depth = 1 << (row_bits + col_bits);
    control->depth[g] = depth;
    control->grant[g] = grant;
    groups_run++;

    for (int e = 0; e <= control->last; e++) {
      int value = control->element[e];
      int down = value & 1;
      int count = (value >> 1) & 7;
      if (count == 0) {
        /* The records in flight drain during the pause, which no hold stops. */
        int64_t duration = march_pause_duration(value);
        for (int64_t c = 0; c < duration && collars_busy(collars, member_count); c++) {
          int taken;
          (void)record_pause(members, collars, member_count, &turn, &taken);
          record_advance(members, collars, member_count, taken, NULL, NULL);
        }
        next += duration;
        control->pause[g] += duration;
        continue;
      }
      for (int position = 0; position < depth; position++) {
        int index = down ? depth - 1 - position : position;
        int addr;
        int row;
        int column;
        if (control->fast_row)
          addr = ((index & ((1 << row_bits) - 1)) << col_bits) | (index >> row_bits);
        else
          addr = index;
        addr ^= control->xor_mask & (depth - 1);
        row = addr >> col_bits;
        column = addr & ((1 << col_bits) - 1);

        for (int k = 0; k < count; k++) {
          int op = (value >> (2 * k + 4)) & 3;
          int write = op & 1;
          int inverted = (op >> 1) & 1;
          int delayed = 0;
          int taken = -1;
          int reads[MARCH_SLOTS] = {0};
          int fails[MARCH_SLOTS] = {0};

          /* pauses of the record rule */
          while (use_record_rule && record_pause(members, collars, member_count, &turn, &taken)) {
            record_advance(members, collars, member_count, taken, NULL, NULL);
            next++;
            delayed++;
          }

          march_now = next;
          if (control->first[g] < 0) control->first[g] = next;
          control->last_access[g] = next;
          for (int i = 0; i < member_count; i++) {
            march_memory_t *memory = members[i];
            int mem = controller * MARCH_SLOTS + slots[i];
            march_access_t *access;
            uint64_t expected;
            if (row >= rows_of(memory)) continue;
            if (use_seen && memory->access_count < seen_count[mem])
              march_now = seen_times[mem][memory->access_count];
            expected = expected_word(memory, control->background, row, column, inverted);
            if (write) {
              access = add_access(memory, addr, 1, expected, step);
              word_write(memory, addr, expected);
            } else {
              uint64_t difference = word_read(memory, addr) ^ expected;
              access = add_access(memory, addr, 0, 0, step);
              access->difference = (int64_t)difference;
              reads[i] = 1;
              fails[i] = difference != 0;
              if (difference) {
                add_record(memory, fault_record(slots[i], row, difference));
                add_entry(memory, controller, slots[i], e, k, row, column, difference);
                if (retention_seen(memory, addr, difference)) memory->retention_reads++;
              }
            }
            access->element = e;
            access->operation = k;
            access->delayed = delayed;
            access->time = next;
            march_now = next;
          }
          if (use_record_rule) record_advance(members, collars, member_count, taken, reads, fails);
          step++;
          next++;
        }
      }
    }
    control->end[g] = next;
    grant += next;
  }
  march_now = MARCH_NO_TIME;
  return groups_run;
}

/* RESULTS */
int march_depth(int controller, int group) {
  if (!valid_controller(controller) || group < 0 || group >= MARCH_GROUPS) return 0;
  return controllers[controller].depth[group];
}

int march_record_count(int mem) { return valid_memory(mem) ? memories[mem].record_count : 0; }

int march_record(int mem, int index) {
  if (!valid_memory(mem) || index < 0 || index >= memories[mem].record_count) return -1;
  return memories[mem].records[index];
}

int march_access_count(int mem) { return valid_memory(mem) ? memories[mem].access_count : 0; }

static const march_access_t *access_at(int mem, int index) {
  if (!valid_memory(mem) || index < 0 || index >= memories[mem].access_count) return NULL;
  return &memories[mem].accesses[index];
}

int march_access_addr(int mem, int index) {
  const march_access_t *access = access_at(mem, index);
  return access ? access->addr : -1;
}

int march_access_write(int mem, int index) {
  const march_access_t *access = access_at(mem, index);
  return access ? access->write : -1;
}

int64_t march_access_wdata(int mem, int index) {
  const march_access_t *access = access_at(mem, index);
  return access ? access->wdata : 0;
}

int64_t march_access_time(int mem, int index) {
  const march_access_t *access = access_at(mem, index);
  return access ? access->time : -1;
}

int march_access_element(int mem, int index) {
  const march_access_t *access = access_at(mem, index);
  return access ? access->element : -1;
}

int march_access_operation(int mem, int index) {
  const march_access_t *access = access_at(mem, index);
  return access ? access->operation : -1;
}

int64_t march_access_fail(int mem, int index) {
  const march_access_t *access = access_at(mem, index);
  return access ? access->difference : 0;
}

/* GROUP TIMING */
static int valid_group(int controller, int group) {
  return valid_controller(controller) && group >= 0 && group < MARCH_GROUPS &&
         controllers[controller].depth[group] != 0;
}

int64_t march_group_first(int controller, int group) {
  return valid_group(controller, group) ? controllers[controller].first[group] : -1;
}

int64_t march_group_last(int controller, int group) {
  return valid_group(controller, group) ? controllers[controller].last_access[group] : -1;
}

int64_t march_group_end(int controller, int group) {
  return valid_group(controller, group) ? controllers[controller].end[group] : -1;
}

int64_t march_group_grant(int controller, int group) {
  return valid_group(controller, group) ? controllers[controller].grant[group] : -1;
}

int64_t march_group_pause(int controller, int group) {
  return valid_group(controller, group) ? controllers[controller].pause[group] : 0;
}

/* RETENTION RESULTS */
int64_t march_longest_gap(int mem, int addr) {
  const march_memory_t *memory;
  int64_t *written;
  int64_t longest = -1;
  int depth;
  if (!valid_memory(mem) || !memories[mem].cells) return -1;
  memory = &memories[mem];
  depth = 1 << (memory->row_bits + memory->col_bits);
  written = malloc(sizeof(int64_t) * (size_t)depth);
  if (!written) return -1;
  for (int a = 0; a < depth; a++) written[a] = MARCH_NO_TIME;
  for (int i = 0; i < memory->access_count; i++) {
    const march_access_t *access = &memory->accesses[i];
    if (access->addr < 0 || access->addr >= depth) continue;
    if (access->write) {
      written[access->addr] = access->time;
    } else if (written[access->addr] != MARCH_NO_TIME && (addr < 0 || addr == access->addr) &&
               access->time - written[access->addr] > longest) {
      longest = access->time - written[access->addr];
    }
  }
  free(written);
  return longest;
}

int march_retention_found(int mem) {
  return valid_memory(mem) ? memories[mem].retention_reads : 0;
}

int march_access_step(int mem, int index) {
  const march_access_t *access = access_at(mem, index);
  return access ? access->step : -1;
}

/* FAIL ENTRIES */
int march_entry_count(int mem) { return valid_memory(mem) ? memories[mem].entry_count : 0; }

/* Bits 32 * part + 31 to 32 * part of entry index of memory mem */
int march_entry_word(int mem, int index, int part) {
  if (!valid_memory(mem) || index < 0 || index >= memories[mem].entry_count || part < 0 ||
      part >= MARCH_ENTRY_WORDS)
    return 0;
  return (int)memories[mem].entries[index].word[part];
}

/* SEEN ACCESS TIMES
 * A run with holds spaces a memory's accesses further apart than the stated
 * timing. march_run_seen runs a controller as march_run does, but each access
 * of a memory with seen times acts on its retention cells at the seen time of
 * the same access index. The access log keeps the stated times. */
void march_seen_clear(int mem) {
  if (valid_memory(mem)) seen_count[mem] = 0;
}

void march_seen_add(int mem, int64_t cycle) {
  if (!valid_memory(mem)) return;
  if (seen_count[mem] == seen_capacity[mem]) {
    seen_capacity[mem] = seen_capacity[mem] ? 2 * seen_capacity[mem] : 1024;
    seen_times[mem] = realloc(seen_times[mem], sizeof(int64_t) * (size_t)seen_capacity[mem]);
  }
  seen_times[mem][seen_count[mem]++] = cycle;
}

int march_run_seen(int controller) {
  int groups;
  use_seen = 1;
  groups = march_run(controller);
  use_seen = 0;
  return groups;
}

/* RECORD RULE */
void march_set_latency2(int mem, int on) {
  if (valid_memory(mem)) memories[mem].latency2 = on & 1;
}

void march_record_rule(int on) { use_record_rule = on & 1; }

int march_access_delayed(int mem, int index) {
  const march_access_t *access = access_at(mem, index);
  return access ? access->delayed : 0;
}
