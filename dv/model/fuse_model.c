#include <stdint.h>
#include <stdio.h>
#include <string.h>

#define FUSE_BITS 1024
#define FUSE_WORDS 32
#define FUSE_MEMS 24
#define FUSE_SKIP_BITS 6
#define FUSE_SKIP_INDEX 31
#define FUSE_MAX_RECORDS (FUSE_BITS / FUSE_SKIP_BITS + 1)
#define FUSE_CRC_POLY 0x07
#define FUSE_CRC_INIT 0xFF

/* Repair value format */
#define VALUE_ROW0 4
#define VALUE_ROW1 15
#define VALUE_IO0 26
#define VALUE_IO1 32
#define VALUE_ROW_BITS 11
#define VALUE_IO_BITS 6

/* Record kinds of a parse */
enum { FUSE_KIND_GOOD = 0, FUSE_KIND_SKIP = 1 };

/* Parse results and what a Program compare found */
enum {
  FUSE_OK = 0,
  FUSE_ERROR_CRC = 1,
  FUSE_ERROR_INDEX = 2,
  FUSE_ERROR_PAST_END = 3
};

typedef struct {
  int start;
  int length;
  int kind;
  int mem;
  int64_t value;
} fuse_record_t;

static int row_bits[FUSE_MEMS];
static int io_bits[FUSE_MEMS];
static int table_set;

static uint32_t image[FUSE_WORDS];
static int cursor;

static fuse_record_t records[FUSE_MAX_RECORDS];
static int record_count;
static int parse_error;
static int parse_end;
static int64_t loaded[FUSE_MEMS];

static int pending[FUSE_MEMS];
static int64_t pending_value[FUSE_MEMS];
static uint32_t before[FUSE_WORDS];
static uint32_t expected[FUSE_WORDS];
static int program_start;
static int program_skips;
static int program_end;
static char message[256];

/* MEMORY TABLE */
void fuse_model_table(int default_table) {
  for (int m = 0; m < FUSE_MEMS; m++) {
    if (default_table) {
      row_bits[m] = m < 8 ? 11 : (m < 16 ? 10 : 8);
      io_bits[m] = m < 16 ? 6 : 5;
    } else {
      row_bits[m] = m < 4 ? 4 : (m < 6 ? 3 : (m < 8 ? 5 : (m < 16 ? 4 : 3)));
      io_bits[m] = m < 6 ? 4 : (m < 16 ? 3 : 5);
    }
  }
  table_set = 1;
}

static void need_table(void) {
  if (!table_set) fuse_model_table(0);
}

int fuse_row_bits(int mem) {
  need_table();
  return (mem >= 0 && mem < FUSE_MEMS) ? row_bits[mem] : 0;
}

int fuse_io_bits(int mem) {
  need_table();
  return (mem >= 0 && mem < FUSE_MEMS) ? io_bits[mem] : 0;
}

int fuse_shadow_bits(int mem) { return 4 + 2 * fuse_row_bits(mem) + 2 * fuse_io_bits(mem); }

int fuse_chain_length(void) {
  int length = 0;
  for (int m = 0; m < FUSE_MEMS; m++) length += fuse_shadow_bits(m);
  return length;
}

/* FIELDS */
static int64_t field(int64_t value, int lsb, int bits) {
  return (value >> lsb) & (((int64_t)1 << bits) - 1);
}

/* Offset and width of each spare's field in a memory's shadow register */
static void shadow_fields(int mem, int lsb[4], int bits[4]) {
  int rows = fuse_row_bits(mem);
  int ios = fuse_io_bits(mem);
  lsb[0] = 4;
  lsb[1] = 4 + rows;
  lsb[2] = 4 + 2 * rows;
  lsb[3] = 4 + 2 * rows + ios;
  bits[0] = bits[1] = rows;
  bits[2] = bits[3] = ios;
}

static void value_fields(int lsb[4], int bits[4]) {
  lsb[0] = VALUE_ROW0;
  lsb[1] = VALUE_ROW1;
  lsb[2] = VALUE_IO0;
  lsb[3] = VALUE_IO1;
  bits[0] = bits[1] = VALUE_ROW_BITS;
  bits[2] = bits[3] = VALUE_IO_BITS;
}

/* Repair value format to shadow register format, fields cut to the memory's widths */
int64_t fuse_value_to_shadow(int mem, int64_t value) {
  int shadow_lsb[4], shadow_width[4], value_lsb[4], value_width[4];
  int64_t shadow = value & 0xF;
  shadow_fields(mem, shadow_lsb, shadow_width);
  value_fields(value_lsb, value_width);
  for (int s = 0; s < 4; s++)
    shadow |= field(value, value_lsb[s], shadow_width[s]) << shadow_lsb[s];
  return shadow;
}

int64_t fuse_shadow_to_value(int mem, int64_t shadow) {
  int shadow_lsb[4], shadow_width[4], value_lsb[4], value_width[4];
  int64_t value = shadow & 0xF;
  shadow_fields(mem, shadow_lsb, shadow_width);
  value_fields(value_lsb, value_width);
  for (int s = 0; s < 4; s++)
    value |= field(shadow, shadow_lsb[s], shadow_width[s]) << value_lsb[s];
  return value;
}

/* What a load gives back for a value: the fields of disabled spares are not recorded */
int64_t fuse_value_recorded(int mem, int64_t value) {
  int value_lsb[4], value_width[4];
  int64_t kept = value & 0xF;
  value_fields(value_lsb, value_width);
  for (int s = 0; s < 4; s++) {
    int width = s < 2 ? fuse_row_bits(mem) : fuse_io_bits(mem);
    if ((value >> s) & 1) kept |= field(value, value_lsb[s], width) << value_lsb[s];
  }
  return kept;
}

/* CRC */
static int crc_step(int crc, int bit) {
  int feedback = ((crc >> 7) & 1) ^ (bit & 1);
  crc = (crc << 1) & 0xFF;
  if (feedback) crc ^= FUSE_CRC_POLY;
  return crc;
}

/* CRC-8 over count bits, bit 0 first */
int fuse_crc8(int64_t bits, int count) {
  int crc = FUSE_CRC_INIT;
  for (int i = 0; i < count; i++) crc = crc_step(crc, (int)((bits >> i) & 1));
  return crc;
}

/* RECORD ENCODING */
/* Record bits in fuse order, bit 0 first. Returns the length. */
static int encode(int mem, int64_t value, int64_t *bits) {
  int value_lsb[4], value_width[4];
  int64_t out = 1;
  int length = 1;
  int crc;
  value_fields(value_lsb, value_width);
  out |= (int64_t)(mem & 0x1F) << length;
  length += 5;
  out |= (value & 0xF) << length;
  length += 4;
  for (int s = 0; s < 4; s++) {
    int width = s < 2 ? fuse_row_bits(mem) : fuse_io_bits(mem);
    if (!((value >> s) & 1)) continue;
    out |= field(value, value_lsb[s], width) << length;
    length += width;
  }
  crc = fuse_crc8(out, length);
  for (int i = 7; i >= 0; i--) {
    out |= (int64_t)((crc >> i) & 1) << length;
    length++;
  }
  *bits = out;
  return length;
}

int fuse_record_length(int mem, int64_t value) {
  int64_t bits;
  return encode(mem, value, &bits);
}

int64_t fuse_record_bits(int mem, int64_t value) {
  int64_t bits;
  encode(mem, value, &bits);
  return bits;
}

/* IMAGE */
static int image_bit(const uint32_t *words, int k) { return (int)((words[k / 32] >> (k % 32)) & 1); }

static void image_set(uint32_t *words, int k) { words[k / 32] |= (uint32_t)1 << (k % 32); }

void fuse_image_clear(void) {
  memset(image, 0, sizeof image);
  cursor = 0;
}

void fuse_image_set_word(int word, int value) {
  if (word >= 0 && word < FUSE_WORDS) image[word] = (uint32_t)value;
}

int fuse_image_word(int word) { return (word >= 0 && word < FUSE_WORDS) ? (int)image[word] : 0; }

int fuse_image_bit(int k) { return (k >= 0 && k < FUSE_BITS) ? image_bit(image, k) : 0; }

void fuse_image_set_bit(int k, int value) {
  if (k < 0 || k >= FUSE_BITS) return;
  if (value)
    image_set(image, k);
  else
    image[k / 32] &= ~((uint32_t)1 << (k % 32));
}

int fuse_image_cursor(void) { return cursor; }

void fuse_image_seek(int position) { cursor = position; }

/* Writes count raw bits at the cursor. Returns -1, writing nothing, where they do not fit. */
int fuse_image_append_raw(int64_t bits, int count) {
  if (cursor < 0 || cursor + count > FUSE_BITS) return -1;
  for (int i = 0; i < count; i++) fuse_image_set_bit(cursor + i, (int)((bits >> i) & 1));
  cursor += count;
  return 0;
}

/* A record of a memory for a value in repair value format */
int fuse_image_append(int mem, int64_t value) {
  int64_t bits;
  int length = encode(mem, value, &bits);
  return fuse_image_append_raw(bits, length);
}

int fuse_image_append_skip(void) { return fuse_image_append_raw(0x3F, FUSE_SKIP_BITS); }

/* PARSE */
static int64_t read_bits(const uint32_t *words, int position, int count) {
  int64_t bits = 0;
  for (int i = 0; i < count; i++) bits |= (int64_t)image_bit(words, position + i) << i;
  return bits;
}

static void parse_words(const uint32_t *words) {
  int position = 0;
  need_table();
  record_count = 0;
  parse_error = FUSE_OK;
  for (int m = 0; m < FUSE_MEMS; m++) loaded[m] = 0;
  while (position < FUSE_BITS) {
    fuse_record_t *record = &records[record_count];
    int index;
    int enables;
    int length;
    int64_t value;
    int value_lsb[4], value_width[4];
    if (!image_bit(words, position)) break;
    if (position + 6 > FUSE_BITS) {
      parse_error = FUSE_ERROR_PAST_END;
      break;
    }
    index = (int)read_bits(words, position + 1, 5);
    if (index == FUSE_SKIP_INDEX) {
      record->start = position;
      record->length = FUSE_SKIP_BITS;
      record->kind = FUSE_KIND_SKIP;
      record->mem = FUSE_SKIP_INDEX;
      record->value = 0;
      record_count++;
      position += FUSE_SKIP_BITS;
      continue;
    }
    if (index >= FUSE_MEMS) {
      parse_error = FUSE_ERROR_INDEX;
      break;
    }
    if (position + 10 > FUSE_BITS) {
      parse_error = FUSE_ERROR_PAST_END;
      break;
    }
    enables = (int)read_bits(words, position + 6, 4);
    length = 10;
    value = enables;
    value_fields(value_lsb, value_width);
    for (int s = 0; s < 4; s++) {
      int width = s < 2 ? row_bits[index] : io_bits[index];
      if (!((enables >> s) & 1)) continue;
      if (position + length + width > FUSE_BITS) {
        length = FUSE_BITS;
        break;
      }
      value |= read_bits(words, position + length, width) << value_lsb[s];
      length += width;
    }
    if (position + length + 8 > FUSE_BITS) {
      parse_error = FUSE_ERROR_PAST_END;
      break;
    }
    {
      int crc = fuse_crc8(read_bits(words, position, length), length);
      int stored = 0;
      for (int i = 0; i < 8; i++) stored = (stored << 1) | image_bit(words, position + length + i);
      if (crc != stored) {
        parse_error = FUSE_ERROR_CRC;
        break;
      }
    }
    length += 8;
    record->start = position;
    record->length = length;
    record->kind = FUSE_KIND_GOOD;
    record->mem = index;
    record->value = value;
    record_count++;
    loaded[index] = value;
    position += length;
  }
  parse_end = position;
}

/* Parses the image. Returns the number of records found, skip records included. */
int fuse_parse(void) {
  parse_words(image);
  return record_count;
}

/* 0 none, 1 CRC mismatch, 2 invalid index, 3 record past the end */
int fuse_parse_error(void) { return parse_error; }

int fuse_load_error(void) { return parse_error != FUSE_OK; }

int fuse_used(void) { return parse_end; }

int fuse_record_count(void) { return record_count; }

int fuse_record_start(int i) { return (i >= 0 && i < record_count) ? records[i].start : -1; }

int fuse_record_skip(int i) {
  return (i >= 0 && i < record_count) ? records[i].kind == FUSE_KIND_SKIP : 0;
}

int fuse_record_mem(int i) { return (i >= 0 && i < record_count) ? records[i].mem : -1; }

int64_t fuse_record_value(int i) { return (i >= 0 && i < record_count) ? records[i].value : 0; }

/* Value of each memory after the load, in repair value format */
int64_t fuse_loaded_value(int mem) { return (mem >= 0 && mem < FUSE_MEMS) ? loaded[mem] : 0; }

/* Repair chain after the load, 32 bits a word, chain position 0 in bit 0 of word 0 */
int fuse_chain_word(int word) {
  uint32_t bits = 0;
  int position = 0;
  for (int m = 0; m < FUSE_MEMS; m++) {
    int width = fuse_shadow_bits(m);
    int64_t shadow = fuse_value_to_shadow(m, loaded[m]);
    for (int b = 0; b < width; b++, position++) {
      if (position / 32 == word && ((shadow >> b) & 1)) bits |= (uint32_t)1 << (position % 32);
    }
  }
  return (int)bits;
}

/* PROGRAM */
typedef struct {
  int start;
  int length;
  int skip;
  int mem;
} plan_record_t;

typedef struct {
  int write;
  int word;
  uint32_t data;
} otp_access_t;

#define OTP_LOG_SIZE 4096

static plan_record_t plan[FUSE_MAX_RECORDS];
static int plan_count;
static int program_code;
static uint32_t must_set[FUSE_WORDS];
static uint32_t may_set[FUSE_WORDS];
static otp_access_t otp_log[OTP_LOG_SIZE];
static int otp_log_count;

void fuse_program_clear(void) {
  for (int m = 0; m < FUSE_MEMS; m++) {
    pending[m] = 0;
    pending_value[m] = 0;
  }
}

/* Marks a memory unfused with its shadow value in repair value format */
void fuse_program_set(int mem, int64_t value) {
  if (mem < 0 || mem >= FUSE_MEMS) return;
  pending[mem] = 1;
  pending_value[mem] = value;
}

/* Bits a Program of the pending memories needs after a list end, skip cover included */
static int program_plan(int list_end, int *skips) {
  int last = -1;
  int bits;
  for (int k = list_end; k < FUSE_BITS; k++)
    if (image_bit(image, k)) last = k;
  *skips = last < 0 ? 0 : (last - list_end + FUSE_SKIP_BITS) / FUSE_SKIP_BITS;
  bits = *skips * FUSE_SKIP_BITS;
  for (int m = 0; m < FUSE_MEMS; m++)
    if (pending[m]) bits += fuse_record_length(m, pending_value[m]);
  return bits;
}

static void plan_add(int start, int length, int skip, int mem) {
  plan[plan_count].start = start;
  plan[plan_count].length = length;
  plan[plan_count].skip = skip;
  plan[plan_count].mem = mem;
  plan_count++;
}

/* Expected result of a Program from a list end on the current image: 0 or 2 (fuse-full).
   The expected image holds the skip cover, then the records in increasing memory index. */
int fuse_program(int list_end) {
  int bits;
  int any = 0;
  int position;
  need_table();
  memcpy(before, image, sizeof image);
  memcpy(expected, image, sizeof image);
  memcpy(must_set, image, sizeof image);
  memcpy(may_set, image, sizeof image);
  program_start = list_end;
  program_skips = 0;
  program_end = list_end;
  program_code = 0;
  plan_count = 0;
  for (int m = 0; m < FUSE_MEMS; m++) any |= pending[m];
  if (!any) return 0;
  bits = program_plan(list_end, &program_skips);
  if (list_end + bits > FUSE_BITS) {
    program_skips = 0;
    program_code = 2;
    return 2;
  }
  position = list_end;
  for (int s = 0; s < program_skips; s++) {
    plan_add(position, FUSE_SKIP_BITS, 1, FUSE_SKIP_INDEX);
    for (int i = 0; i < FUSE_SKIP_BITS; i++) image_set(expected, position++);
  }
  for (int m = 0; m < FUSE_MEMS; m++) {
    int64_t record;
    int length;
    if (!pending[m]) continue;
    length = encode(m, pending_value[m], &record);
    plan_add(position, length, 0, m);
    for (int i = 0; i < length; i++, position++)
      if ((record >> i) & 1) image_set(expected, position);
  }
  program_end = position;
  memcpy(must_set, expected, sizeof expected);
  memcpy(may_set, expected, sizeof expected);
  return 0;
}

int fuse_program_word(int word) {
  return (word >= 0 && word < FUSE_WORDS) ? (int)expected[word] : 0;
}

int fuse_program_skips(void) { return program_skips; }

int fuse_program_end(void) { return program_end; }

int fuse_program_records(void) { return plan_count; }

int fuse_program_record_start(int i) { return (i >= 0 && i < plan_count) ? plan[i].start : -1; }

int fuse_program_record_length(int i) { return (i >= 0 && i < plan_count) ? plan[i].length : 0; }

int fuse_program_record_skip(int i) { return (i >= 0 && i < plan_count) ? plan[i].skip : 0; }

int fuse_program_record_mem(int i) { return (i >= 0 && i < plan_count) ? plan[i].mem : -1; }

const char *fuse_message(void) { return message; }

/* The planned record holding a fuse bit, or -1 */
static int plan_find(int k) {
  for (int i = 0; i < plan_count; i++)
    if (k >= plan[i].start && k < plan[i].start + plan[i].length) return i;
  return -1;
}

/* A bit this Program has to set: in its records and not set before */
static int program_sets(int k) {
  return k >= program_start && k < program_end && image_bit(expected, k) && !image_bit(before, k);
}

/* MISMATCH IMAGE
   Bounds on the image after a Program stopped by one bit that never programs. The order
   between records is the design's choice, so only what the rules force is fixed. Returns the
   expected code, 3 where the Program needs the bit. */
int fuse_program_stuck(int stuck) {
  int record;
  int old_end = program_start;
  memcpy(must_set, expected, sizeof expected);
  memcpy(may_set, expected, sizeof expected);
  if (program_code != 0 || stuck < 0 || !program_sets(stuck)) return program_code;

  memcpy(must_set, before, sizeof before);
  may_set[old_end / 32] &= ~((uint32_t)1 << (old_end % 32));
  may_set[stuck / 32] &= ~((uint32_t)1 << (stuck % 32));
  record = plan_find(stuck);
  if (stuck == old_end) {
    for (int k = program_start; k < program_end; k++)
      if (k != old_end && image_bit(expected, k)) image_set(must_set, k);
  } else if (stuck == plan[record].start) {
    for (int k = stuck + 1; k < stuck + plan[record].length; k++)
      if (image_bit(expected, k)) image_set(must_set, k);
  } else if (!image_bit(before, plan[record].start) &&
             !(plan[record].skip && plan[record].start / 32 == stuck / 32)) {
    /* A skip record's start bit goes in the same write as the rest of its word. */
    int k = plan[record].start;
    may_set[k / 32] &= ~((uint32_t)1 << (k % 32));
  }
  return 3;
}

/* Bits that must read 1 and bits that may read 1 after the Program */
int fuse_program_must_word(int word) {
  return (word >= 0 && word < FUSE_WORDS) ? (int)must_set[word] : 0;
}

int fuse_program_may_word(int word) {
  return (word >= 0 && word < FUSE_WORDS) ? (int)may_set[word] : 0;
}

static const char *bit_role(int k, int stuck) {
  int record = plan_find(k);
  if (k < program_start) return "in the old list";
  if (k == program_start) return "the old-end bit";
  if (k == stuck) return "the stuck bit";
  if (record < 0) return "outside the Program's records";
  if (k == plan[record].start)
    return plan[record].skip ? "a skip record's start bit" : "a start bit";
  return plan[record].skip ? "in a skip record" : "in a record body";
}

/* Checks the image after a mismatch against fuse_program_stuck, and that the list still ends
   where it did. Returns 0, or 1 with fuse_message telling what differs. */
int fuse_program_mismatch_compare(int stuck) {
  message[0] = 0;
  for (int k = 0; k < FUSE_BITS; k++) {
    int bit = image_bit(image, k);
    if (bit && !image_bit(may_set, k)) {
      snprintf(message, sizeof message, "bit %d (%s) is set", k, bit_role(k, stuck));
      return 1;
    }
    if (!bit && image_bit(must_set, k)) {
      snprintf(message, sizeof message, "bit %d (%s) reads 0, expected 1", k, bit_role(k, stuck));
      return 1;
    }
  }
  parse_words(image);
  if (parse_error != FUSE_OK || parse_end != program_start) {
    snprintf(message, sizeof message, "the list parses to bit %d with error %d, expected %d",
             parse_end, parse_error, program_start);
    return 1;
  }
  return 0;
}

/* Checks the image after a successful Program: the old list and leftover bits kept, the skip
   cover, the records in increasing memory index, and nothing after them.
   Returns 0, or 1 with fuse_message telling what differs. */
int fuse_program_compare(void) {
  message[0] = 0;
  for (int k = 0; k < FUSE_BITS; k++) {
    if (image_bit(before, k) && !image_bit(image, k)) {
      snprintf(message, sizeof message, "bit %d was set and reads 0", k);
      return 1;
    }
    if (k < program_start && image_bit(image, k) != image_bit(before, k)) {
      snprintf(message, sizeof message, "bit %d in the old list changed", k);
      return 1;
    }
  }
  for (int i = 0; i < plan_count; i++) {
    int64_t want = read_bits(expected, plan[i].start, plan[i].length);
    int64_t got = read_bits(image, plan[i].start, plan[i].length);
    if (got == want) continue;
    if (plan[i].skip)
      snprintf(message, sizeof message, "skip record at bit %d reads %llx", plan[i].start,
               (unsigned long long)got);
    else
      snprintf(message, sizeof message,
               "record of memory %d at bit %d reads %llx, expected %llx (index field %lld)",
               plan[i].mem, plan[i].start, (unsigned long long)got, (unsigned long long)want,
               (long long)read_bits(image, plan[i].start + 1, 5));
    return 1;
  }
  for (int k = program_end; k < FUSE_BITS; k++) {
    if (image_bit(image, k) != image_bit(before, k)) {
      snprintf(message, sizeof message, "bit %d past the new end %d is set", k, program_end);
      return 1;
    }
  }
  return 0;
}

/* PROGRAM TIME
   The specification's bound on the cycles from the request to the end of a Program that
   writes, for the records of the last planned Program. */
static int word_span(int first, int bits) { return (first + bits - 1) / 32 - first / 32 + 1; }

static int program_cycle(int latency, int ready_low) { return 8 + latency + ready_low; }

static int skip_words(void) {
  if (program_skips == 0) return 0;
  return word_span(program_start, FUSE_SKIP_BITS * program_skips);
}

int fuse_program_bound(int latency, int ready_low) {
  int c = program_cycle(latency, ready_low);
  int k = skip_words();
  int g = program_skips > 0;
  int r = 0;
  int w = 0;
  for (int i = 0; i < plan_count; i++) {
    if (plan[i].skip) continue;
    r++;
    w += word_span(plan[i].start, plan[i].length);
  }
  return (FUSE_BITS - program_start) + 2 * (fuse_chain_length() + 14 * r + 25) + k * (32 + c) +
         (w + r + g) * c + 2 * latency + 7;
}

/* Bits of a word that a Program sets in one write: planned, not set before, neither the old
   end nor a record's start bit */
static int word_has_program(int word, int first, int last, int start) {
  for (int k = first; k < last; k++) {
    if (k / 32 != word || k == program_start || k == start) continue;
    if (image_bit(expected, k) && !image_bit(before, k)) return 1;
  }
  return 0;
}

/* Words of the skip cover and of the records in which the Program has nothing to set */
int fuse_program_empty_words(void) {
  int empty = 0;
  int skip_end = program_start + FUSE_SKIP_BITS * program_skips;
  for (int word = program_start / 32; program_skips > 0 && word <= (skip_end - 1) / 32; word++)
    empty += !word_has_program(word, program_start, skip_end, -1);
  for (int i = 0; i < plan_count; i++) {
    int start = plan[i].start;
    int end = start + plan[i].length;
    if (plan[i].skip) continue;
    for (int word = start / 32; word <= (end - 1) / 32; word++)
      empty += !word_has_program(word, start, end, start);
  }
  return empty;
}

/* The time the specification gives for an OTP that answers every read in exactly latency
   cycles, holds ready low exactly ready_low cycles after each program and high otherwise */
int fuse_program_time(int latency, int ready_low) {
  int c = program_cycle(latency, ready_low);
  int slack = program_start >= 992 ? latency + 1 : 31 - program_start % 32;
  if (slack > latency + 1) slack = latency + 1;
  return fuse_program_bound(latency, ready_low) - slack - (c - 1) * fuse_program_empty_words();
}

/* OTP ACCESS ORDER */
void fuse_otp_log_clear(void) { otp_log_count = 0; }

/* One OTP request in the order taken, with the data a read returned */
void fuse_otp_log(int write, int word, int data) {
  if (otp_log_count >= OTP_LOG_SIZE) return;
  otp_log[otp_log_count].write = write;
  otp_log[otp_log_count].word = word;
  otp_log[otp_log_count].data = (uint32_t)data;
  otp_log_count++;
}

/* A planned bit of a record, other than skip, that has not read back as 1. Returns the lowest
   such bit from first to last, or -1. */
static int unconfirmed(const uint32_t *confirmed, int first, int last, int skip) {
  for (int k = first; k < last; k++)
    if (k != skip && image_bit(expected, k) && !image_bit(confirmed, k)) return k;
  return -1;
}

/* Checks the logged requests of a Program against its write and read-back rules, for the code
   it ended with. Returns 0, or 1 with fuse_message telling the first violation. */
int fuse_program_check_order(int code, int stuck) {
  uint32_t written[FUSE_WORDS] = {0};
  uint32_t confirmed[FUSE_WORDS];
  int read[FUSE_WORDS] = {0};
  int writes = 0;
  int mismatch = -1;
  int old_end_written = 0;
  int old_end = program_start;
  message[0] = 0;
  memcpy(confirmed, before, sizeof before);

  for (int e = 0; e < otp_log_count; e++) {
    const otp_access_t *access = &otp_log[e];
    int base = access->word * 32;
    if (!access->write) {
      read[access->word] = 1;
      for (int b = 0; b < 32; b++) {
        int k = base + b;
        if (!image_bit(written, k) || image_bit(confirmed, k)) continue;
        if ((access->data >> b) & 1)
          image_set(confirmed, k);
        else if (mismatch < 0)
          mismatch = k;
      }
      continue;
    }

    if (mismatch >= 0) {
      snprintf(message, sizeof message, "OTP write %d to word %d after bit %d read back 0", writes,
               access->word, mismatch);
      return 1;
    }
    if (old_end_written) {
      snprintf(message, sizeof message, "OTP write %d to word %d after the old-end bit %d",
               writes, access->word, old_end);
      return 1;
    }
    if (writes == 0) {
      for (int w = program_start / 32; w < FUSE_WORDS; w++) {
        if (!read[w]) {
          snprintf(message, sizeof message, "first OTP write before word %d was read", w);
          return 1;
        }
      }
    }
    for (int b = 0; b < 32; b++) {
      int k = base + b;
      int record;
      int missing;
      if (!((access->data >> b) & 1)) continue;
      if (k < program_start || k >= program_end || !image_bit(expected, k)) {
        snprintf(message, sizeof message, "OTP write %d sets bit %d, %s", writes, k,
                 bit_role(k, stuck));
        return 1;
      }
      record = plan_find(k);
      if (k == old_end) {
        missing = unconfirmed(confirmed, program_start, program_end, k);
        if (missing >= 0) {
          snprintf(message, sizeof message,
                   "OTP write %d sets the old-end bit %d before bit %d read back as 1", writes, k,
                   missing);
          return 1;
        }
        old_end_written = 1;
      } else if (k == plan[record].start && !image_bit(before, k)) {
        // A skip word carries all its skip bits at once, start bits included.
        missing = plan[record].skip ? -1 : unconfirmed(confirmed, k, k + plan[record].length, k);
        if (missing >= 0) {
          snprintf(message, sizeof message,
                   "OTP write %d sets bit %d (%s) before bit %d of its record read back as 1",
                   writes, k, bit_role(k, stuck), missing);
          return 1;
        }

        // skip records from the last one back to the first
        for (int later = record + 1; plan[record].skip && later < program_skips; later++) {
          int start = plan[later].start;
          if (image_bit(written, start) || image_bit(before, start)) continue;
          if (start / 32 == access->word && ((access->data >> (start % 32)) & 1)) continue;
          snprintf(message, sizeof message,
                   "OTP write %d sets the start bit %d of a skip record before that of the later "
                   "skip record at bit %d",
                   writes, k, start);
          return 1;
        }
      }
      image_set(written, k);
    }
    writes++;
  }

  if (code != 0 && code != 3) {
    if (writes != 0) {
      snprintf(message, sizeof message, "a Program ending with code %d wrote %d OTP words", code,
               writes);
      return 1;
    }
    return 0;
  }
  if (code == 3) {
    if (mismatch != stuck) {
      snprintf(message, sizeof message, "the read-back mismatch seen was bit %d, the stuck bit %d",
               mismatch, stuck);
      return 1;
    }
    return 0;
  }
  if (mismatch >= 0) {
    snprintf(message, sizeof message, "bit %d read back 0 and the Program reported no mismatch",
             mismatch);
    return 1;
  }
  for (int k = program_start; k < program_end; k++) {
    if (image_bit(written, k) && !image_bit(confirmed, k)) {
      snprintf(message, sizeof message, "bit %d was written and its word never read back", k);
      return 1;
    }
  }
  if (plan_count > 0 && !old_end_written) {
    snprintf(message, sizeof message, "the old-end bit %d was never written", old_end);
    return 1;
  }
  return 0;
}

/* After an interrupted Program: the image parses without error, the old list is intact, and
   every record after it is a skip record or the record of a pending memory with its value.
   Returns the number of new records, or -1 with fuse_message set. */
int fuse_partial_compare(int list_end) {
  int added = 0;
  message[0] = 0;
  parse_words(image);
  if (parse_error != FUSE_OK) {
    snprintf(message, sizeof message, "the list does not parse (error %d at bit %d)", parse_error,
             parse_end);
    return -1;
  }
  if (parse_end < list_end) {
    snprintf(message, sizeof message, "the list ends at bit %d, before the old end %d", parse_end,
             list_end);
    return -1;
  }
  for (int i = 0; i < record_count; i++) {
    const fuse_record_t *record = &records[i];
    if (record->start < list_end) continue;
    if (record->kind == FUSE_KIND_SKIP) continue;
    if (!pending[record->mem] ||
        fuse_value_recorded(record->mem, pending_value[record->mem]) != record->value) {
      snprintf(message, sizeof message, "record of memory %d at bit %d is not one that was due",
               record->mem, record->start);
      return -1;
    }
    added++;
  }
  return added;
}
