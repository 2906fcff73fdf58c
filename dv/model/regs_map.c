/* Register offsets and field positions of the software header, for the testbench over DPI-C. */

#include <string.h>

#include "../../include/shk_regs.h"

typedef struct {
  const char *name;
  unsigned long base;
  unsigned long stride; /* 0 for a single register */
  unsigned long count;
} reg_entry_t;

typedef struct {
  const char *name;
  unsigned shift;
  unsigned long mask;
} field_entry_t;

#define SINGLE(reg) {#reg, SHK_##reg##_OFFSET, 0UL, 1UL}
#define ARRAY(reg, count) \
  {#reg, SHK_##reg##_OFFSET(0), SHK_##reg##_OFFSET(1) - SHK_##reg##_OFFSET(0), count}
#define FIELD(text, prefix) {text, prefix##_SHIFT, prefix##_MASK}

static const reg_entry_t registers[] = {
    SINGLE(BUILD),
    SINGLE(IST_CTRL),
    SINGLE(IST_STATUS),
    SINGLE(IST_PROG_ADDR),
    SINGLE(IST_RESULT_ADDR),
    SINGLE(IRQ_STATUS),
    SINGLE(IRQ_ENABLE),
    SINGLE(FUSE_STATUS),
    SINGLE(FUSE_CMD),
    SINGLE(UNFUSED),
    ARRAY(BIST_STATUS, SHK_NUM_CTRLS),
    SINGLE(NODE_STATUS),
/* Registers a header does not give are left out here, and the header test reports them. */
#ifdef SHK_LBIST_STATUS_OFFSET
    SINGLE(LBIST_STATUS),
#endif
#ifdef SHK_AUTH_STATUS_OFFSET
    SINGLE(AUTH_STATUS),
#endif
#ifdef SHK_AUTH_CTRL_OFFSET
    SINGLE(AUTH_CTRL),
#endif
#ifdef SHK_FBM_CTRL_OFFSET
    SINGLE(FBM_CTRL),
    SINGLE(FBM_BASE),
    SINGLE(FBM_SIZE),
    SINGLE(FBM_WRITTEN),
    SINGLE(FBM_DROPPED),
    SINGLE(FBM_STATUS),
#endif
#ifdef SHK_SCHED_STATUS_OFFSET
    SINGLE(SCHED_STATUS),
#endif
#ifdef SHK_SCHED_CTRL_OFFSET
    SINGLE(SCHED_CTRL),
#endif
    ARRAY(REPAIR_STATUS, SHK_NUM_MEMS),
    ARRAY(FAILLOG_HEAD, SHK_NUM_CTRLS),
    ARRAY(FAILLOG_POP, SHK_NUM_CTRLS),
};

static const field_entry_t fields[] = {
    FIELD("BUILD.ist_en", SHK_BUILD_IST_EN),
    FIELD("BUILD.bira_en", SHK_BUILD_BIRA_EN),
    FIELD("BUILD.compare_en", SHK_BUILD_COMPARE_EN),
#ifdef SHK_BUILD_LBIST_EN_SHIFT
    FIELD("BUILD.lbist_en", SHK_BUILD_LBIST_EN),
#endif
#ifdef SHK_BUILD_AUTH_EN_SHIFT
    FIELD("BUILD.auth_en", SHK_BUILD_AUTH_EN),
#endif
#ifdef SHK_BUILD_FBM_EN_SHIFT
    FIELD("BUILD.fbm_en", SHK_BUILD_FBM_EN),
#endif
#ifdef SHK_BUILD_SCHED_EN_SHIFT
    FIELD("BUILD.sched_en", SHK_BUILD_SCHED_EN),
#endif
#ifdef SHK_BUILD_SEGMENTS_SHIFT
    FIELD("BUILD.segments", SHK_BUILD_SEGMENTS),
#endif
    FIELD("BUILD.latency", SHK_BUILD_LATENCY),
#ifdef SHK_BUILD_LATENCY1_SHIFT
    FIELD("BUILD.latency1", SHK_BUILD_LATENCY1),
#endif
    FIELD("IST_CTRL.start", SHK_IST_CTRL_START),
    FIELD("IST_CTRL.lock", SHK_IST_CTRL_LOCK),
    FIELD("IST_STATUS.busy", SHK_IST_STATUS_BUSY),
    FIELD("IST_STATUS.done", SHK_IST_STATUS_DONE),
    FIELD("IST_STATUS.error", SHK_IST_STATUS_ERROR),
    FIELD("IST_PROG_ADDR.addr", SHK_IST_ADDR),
    FIELD("IST_RESULT_ADDR.addr", SHK_IST_ADDR),
    FIELD("IRQ_STATUS.ist_done", SHK_IRQ_IST_DONE),
    FIELD("IRQ_STATUS.bist_done", SHK_IRQ_BIST_DONE),
    FIELD("IRQ_STATUS.fuse_done", SHK_IRQ_FUSE_DONE),
    FIELD("IRQ_ENABLE.ist_done", SHK_IRQ_IST_DONE),
    FIELD("IRQ_ENABLE.bist_done", SHK_IRQ_BIST_DONE),
    FIELD("IRQ_ENABLE.fuse_done", SHK_IRQ_FUSE_DONE),
#ifdef SHK_IRQ_LBIST_DONE_SHIFT
    FIELD("IRQ_STATUS.lbist_done", SHK_IRQ_LBIST_DONE),
    FIELD("IRQ_ENABLE.lbist_done", SHK_IRQ_LBIST_DONE),
#endif
    FIELD("FUSE_STATUS.load_busy", SHK_FUSE_STATUS_LOAD_BUSY),
    FIELD("FUSE_STATUS.load_done", SHK_FUSE_STATUS_LOAD_DONE),
    FIELD("FUSE_STATUS.load_error", SHK_FUSE_STATUS_LOAD_ERROR),
    FIELD("FUSE_STATUS.apply_busy", SHK_FUSE_STATUS_APPLY_BUSY),
    FIELD("FUSE_STATUS.program_busy", SHK_FUSE_STATUS_PROGRAM_BUSY),
    FIELD("FUSE_STATUS.program_done", SHK_FUSE_STATUS_PROGRAM_DONE),
    FIELD("FUSE_STATUS.program_error", SHK_FUSE_STATUS_PROGRAM_ERROR),
    FIELD("FUSE_STATUS.fuse_used", SHK_FUSE_STATUS_FUSE_USED),
    FIELD("FUSE_CMD.apply", SHK_FUSE_CMD_APPLY),
    FIELD("FUSE_CMD.program", SHK_FUSE_CMD_PROGRAM),
    FIELD("FUSE_CMD.key", SHK_FUSE_CMD_KEY),
    {"UNFUSED.memories", 0U, SHK_UNFUSED_MASK},
    FIELD("BIST_STATUS.busy", SHK_BIST_STATUS_BUSY),
    FIELD("BIST_STATUS.done", SHK_BIST_STATUS_DONE),
    FIELD("BIST_STATUS.fail", SHK_BIST_STATUS_FAIL),
    FIELD("BIST_STATUS.refused", SHK_BIST_STATUS_REFUSED),
    FIELD("BIST_STATUS.analysis_busy", SHK_BIST_STATUS_ANALYSIS_BUSY),
    FIELD("BIST_STATUS.pausing", SHK_BIST_STATUS_PAUSING),
    FIELD("NODE_STATUS.fail", SHK_NODE_STATUS_FAIL),
    FIELD("NODE_STATUS.overrun", SHK_NODE_STATUS_OVERRUN),
    FIELD("NODE_STATUS.framing", SHK_NODE_STATUS_FRAMING),
/* A header without the split field leaves it out here, and the header test reports it. */
#ifdef SHK_NODE_STATUS_SPLIT_SHIFT
    FIELD("NODE_STATUS.split", SHK_NODE_STATUS_SPLIT),
#endif
#ifdef SHK_LBIST_STATUS_BUSY_SHIFT
    FIELD("LBIST_STATUS.busy", SHK_LBIST_STATUS_BUSY),
    FIELD("LBIST_STATUS.done", SHK_LBIST_STATUS_DONE),
    FIELD("LBIST_STATUS.refused", SHK_LBIST_STATUS_REFUSED),
    FIELD("LBIST_STATUS.overrun", SHK_LBIST_STATUS_OVERRUN),
#endif
#ifdef SHK_AUTH_STATUS_STATE_SHIFT
    FIELD("AUTH_STATUS.state", SHK_AUTH_STATUS_STATE),
    FIELD("AUTH_STATUS.failures", SHK_AUTH_STATUS_FAILURES),
    FIELD("AUTH_STATUS.ready", SHK_AUTH_STATUS_READY),
#endif
#ifdef SHK_AUTH_CTRL_RELOCK_SHIFT
    FIELD("AUTH_CTRL.relock", SHK_AUTH_CTRL_RELOCK),
#endif
#ifdef SHK_FBM_CTRL_ENABLE_SHIFT
    FIELD("FBM_CTRL.enable", SHK_FBM_CTRL_ENABLE),
    FIELD("FBM_BASE.addr", SHK_FBM_BASE_ADDR),
    FIELD("FBM_SIZE.entries", SHK_FBM_SIZE_ENTRIES),
    FIELD("FBM_WRITTEN.entries", SHK_FBM_WRITTEN_ENTRIES),
    FIELD("FBM_DROPPED.entries", SHK_FBM_DROPPED_ENTRIES),
    FIELD("FBM_STATUS.overflow", SHK_FBM_STATUS_OVERFLOW),
    FIELD("FBM_STATUS.error", SHK_FBM_STATUS_ERROR),
    FIELD("FBM_STATUS.busy", SHK_FBM_STATUS_BUSY),
    FIELD("FBM_STATUS.empty", SHK_FBM_STATUS_EMPTY),
#endif
#ifdef SHK_SCHED_STATUS_TOTAL_SHIFT
    FIELD("SCHED_STATUS.total", SHK_SCHED_STATUS_TOTAL),
    FIELD("SCHED_STATUS.waiting", SHK_SCHED_STATUS_WAITING),
    FIELD("SCHED_STATUS.running", SHK_SCHED_STATUS_RUNNING),
    FIELD("SCHED_STATUS.refused", SHK_SCHED_STATUS_REFUSED),
#endif
#ifdef SHK_SCHED_CTRL_CANCEL_SHIFT
    FIELD("SCHED_CTRL.cancel", SHK_SCHED_CTRL_CANCEL),
#endif
    FIELD("REPAIR_STATUS.status", SHK_REPAIR_STATUS_STATUS),
    FIELD("REPAIR_STATUS.changed", SHK_REPAIR_STATUS_CHANGED),
    FIELD("REPAIR_STATUS.unfused", SHK_REPAIR_STATUS_UNFUSED),
    FIELD("FAILLOG_HEAD.valid", SHK_FAILLOG_HEAD_VALID),
    FIELD("FAILLOG_HEAD.record", SHK_FAILLOG_HEAD_RECORD),
    FIELD("FAILLOG_HEAD.count", SHK_FAILLOG_HEAD_COUNT),
    FIELD("FAILLOG_POP.pop", SHK_FAILLOG_POP_POP),
};

#define COUNT(array) ((int)(sizeof(array) / sizeof((array)[0])))

/* Byte offset of register name[index], or -1 */
int regs_offset(const char *name, int index) {
  for (int i = 0; i < COUNT(registers); i++) {
    if (strcmp(registers[i].name, name) != 0) continue;
    if (index < 0 || (unsigned long)index >= registers[i].count) return -1;
    return (int)(registers[i].base + registers[i].stride * (unsigned long)index);
  }
  return -1;
}

static const field_entry_t *find_field(const char *name) {
  for (int i = 0; i < COUNT(fields); i++)
    if (strcmp(fields[i].name, name) == 0) return &fields[i];
  return 0;
}

int regs_field_lsb(const char *name) {
  const field_entry_t *field = find_field(name);
  return field ? (int)field->shift : -1;
}

/* Width of a field, -1 if unknown, 0 if the mask does not start at the shift */
int regs_field_width(const char *name) {
  const field_entry_t *field = find_field(name);
  unsigned long bits;
  int width = 0;
  if (!field) return -1;
  bits = field->mask >> field->shift;
  if (((bits << field->shift) != field->mask) || !(bits & 1UL)) return 0;
  while (bits & 1UL) {
    width++;
    bits >>= 1;
  }
  return bits ? 0 : width;
}

int regs_key(void) { return (int)SHK_FUSE_CMD_KEY; }
