/* Exhaustive spare allocator for two spare rows and two spare I/Os, the reference for repairability. */

#include <stdint.h>
#include <stdlib.h>

#define ALLOC_SPARES 2
#define ALLOC_ROW_MASK 0x7FFu
#define ALLOC_IO_MASK 0x3Fu

typedef struct {
  int row;
  int io;
} alloc_cell_t;

static alloc_cell_t *cells;
static int cell_count;
static int cell_capacity;
static int *whole_rows; /* rows with more than two failing I/Os in one word */
static int whole_row_count;
static int whole_row_capacity;

static int best_rows[ALLOC_SPARES];
static int best_row_count;
static int best_ios[ALLOC_SPARES];
static int best_io_count;

static int grow(void **array, int *capacity, int count, size_t size) {
  void *bigger;
  int wanted;
  if (count < *capacity) return 1;
  wanted = *capacity ? 2 * *capacity : 256;
  bigger = realloc(*array, size * (size_t)wanted);
  if (!bigger) return 0;
  *array = bigger;
  *capacity = wanted;
  return 1;
}

static int contains(const int *values, int count, int value) {
  for (int i = 0; i < count; i++)
    if (values[i] == value) return 1;
  return 0;
}

/* SET-UP */
void alloc_reset(void) {
  cell_count = 0;
  whole_row_count = 0;
  best_row_count = 0;
  best_io_count = 0;
}

int alloc_add_cell(int row, int io) {
  if (row < 0 || io < 0) return -1;
  if (!grow((void **)&cells, &cell_capacity, cell_count, sizeof(alloc_cell_t))) return -1;
  cells[cell_count].row = row;
  cells[cell_count].io = io;
  cell_count++;
  return 0;
}

int alloc_add_whole_row(int row) {
  if (row < 0) return -1;
  if (!grow((void **)&whole_rows, &whole_row_capacity, whole_row_count, sizeof(int))) return -1;
  whole_rows[whole_row_count++] = row;
  return 0;
}

/* SEARCH */
/* Rows that a choice of spare I/Os leaves to the spare rows, or -1 past two */
static int rows_left(const int *ios, int io_count, int *rows) {
  int count = 0;
  for (int i = 0; i < whole_row_count; i++) {
    if (contains(rows, count, whole_rows[i])) continue;
    if (count == ALLOC_SPARES) return -1;
    rows[count++] = whole_rows[i];
  }
  for (int i = 0; i < cell_count; i++) {
    if (contains(ios, io_count, cells[i].io) || contains(rows, count, cells[i].row)) continue;
    if (count == ALLOC_SPARES) return -1;
    rows[count++] = cells[i].row;
  }
  return count;
}

/*
 * Tries every set of at most two spare I/Os among the failing I/Os. For each,
 * the rows still failing are the only useful spare rows, so every choice of
 * at most two rows is covered by taking exactly those. Returns the fewest
 * spares that cover every fault, or -1 when no choice does.
 */
int alloc_solve(void) {
  int *ios = NULL;
  int io_count = 0;
  int io_capacity = 0;
  int best = -1;

  best_row_count = 0;
  best_io_count = 0;
  for (int i = 0; i < cell_count; i++) {
    if (contains(ios, io_count, cells[i].io)) continue;
    if (!grow((void **)&ios, &io_capacity, io_count, sizeof(int))) {
      free(ios);
      return -2;
    }
    ios[io_count++] = cells[i].io;
  }

  /* a and b index ios, with io_count meaning no spare */
  for (int a = 0; a <= io_count; a++) {
    for (int b = a; b <= io_count; b++) {
      int chosen[ALLOC_SPARES];
      int chosen_count = 0;
      int rows[ALLOC_SPARES];
      int row_count;
      if (b == a && a != io_count) continue;
      if (a < io_count) chosen[chosen_count++] = ios[a];
      if (b < io_count) chosen[chosen_count++] = ios[b];
      row_count = rows_left(chosen, chosen_count, rows);
      if (row_count < 0) continue;
      if (best >= 0 && chosen_count + row_count >= best) continue;
      best = chosen_count + row_count;
      best_row_count = row_count;
      best_io_count = chosen_count;
      for (int i = 0; i < row_count; i++) best_rows[i] = rows[i];
      for (int i = 0; i < chosen_count; i++) best_ios[i] = chosen[i];
    }
  }
  free(ios);
  return best;
}

/* The last solution of alloc_solve in repair value format */
int64_t alloc_solution(void) {
  uint64_t value = 0;
  for (int i = 0; i < best_row_count; i++)
    value |= ((uint64_t)1 << i) | ((uint64_t)(best_rows[i] & ALLOC_ROW_MASK) << (4 + 11 * i));
  for (int i = 0; i < best_io_count; i++)
    value |= ((uint64_t)1 << (2 + i)) | ((uint64_t)(best_ios[i] & ALLOC_IO_MASK) << (26 + 6 * i));
  return (int64_t)value;
}

/* CHECK OF A REPAIR */
/* Returns the number of faults that a repair value leaves uncovered */
int alloc_uncovered(int64_t repair) {
  uint64_t value = (uint64_t)repair;
  int rows[ALLOC_SPARES];
  int row_count = 0;
  int ios[ALLOC_SPARES];
  int io_count = 0;
  int missed = 0;
  for (int spare = 0; spare < ALLOC_SPARES; spare++) {
    if ((value >> spare) & 1u) rows[row_count++] = (int)((value >> (4 + 11 * spare)) & ALLOC_ROW_MASK);
    if ((value >> (2 + spare)) & 1u)
      ios[io_count++] = (int)((value >> (26 + 6 * spare)) & ALLOC_IO_MASK);
  }
  for (int i = 0; i < whole_row_count; i++)
    if (!contains(rows, row_count, whole_rows[i])) missed++;
  for (int i = 0; i < cell_count; i++)
    if (!contains(rows, row_count, cells[i].row) && !contains(ios, io_count, cells[i].io))
      missed++;
  return missed;
}

int alloc_cell_count(void) { return cell_count; }
