/* Reference model of the power-budgeted scheduler. */

#include <stdio.h>
#include <string.h>

#define SCHED_MEMS 24
#define SCHED_NODES 8
#define SCHED_CONTROLLERS 3
#define SCHED_GROUPS 8
#define SCHED_REQUESTERS 4
#define SCHED_LBIST 3
#define SCHED_JOBS 8
#define SCHED_NONE (-1LL)
#define SCHED_ELEMENTS 16

typedef struct {
  int weight;
  int hold; /* cycles from the grant to the drop of the running bit, -1 for never */
  long long release; /* cycle of the drop when it is known apart from the grant */
  int timed; /* a March group whose accesses follow from its microcode */
  long long lead; /* leading pauses */
  long long span; /* first to last macro access */
  long long trail; /* trailing pauses */
  long long next_request; /* request of the next group when it is known apart from the drop */
  long long request;
  long long grant;
  long long first;
  long long last;
  long long drop;
} job_t;

typedef struct {
  int jobs;
  int next; /* first job not yet requested */
  int current; /* job waiting or running, -1 for none */
  job_t job[SCHED_JOBS];
} requester_t;

typedef struct {
  int requester;
  int job;
} grant_t;

/* CONFIGURATION */
static int collar_weight[SCHED_MEMS];
static int collar_enable[SCHED_MEMS];
static int collar_group[SCHED_MEMS];
static int core_weight[SCHED_NODES];
static int budget;
static int enable;
static int refused_mask;

/* PLAN AND OUTCOME */
static requester_t requesters[SCHED_REQUESTERS];
static grant_t grants[SCHED_REQUESTERS * SCHED_JOBS];
static int grant_count;
static long long cancel_cycle = SCHED_NONE;
static int cancelled;
static long long first_cycle;
static long long last_cycle;
static int max_total;

/* MICROCODE */
static int microcode[SCHED_CONTROLLERS][SCHED_ELEMENTS];
static int microcode_last[SCHED_CONTROLLERS];
static const int march_c_minus[6] = {0x0012, 0x00C4, 0x0064, 0x00C5, 0x0065, 0x0002};

void sched_reset(void) {
  memset(collar_weight, 0, sizeof(collar_weight));
  memset(collar_enable, 0, sizeof(collar_enable));
  memset(collar_group, 0, sizeof(collar_group));
  memset(core_weight, 0, sizeof(core_weight));
  budget = 0;
  enable = 0;
  refused_mask = 0;
  memset(microcode, 0, sizeof(microcode));
  for (int c = 0; c < SCHED_CONTROLLERS; c++) {
    for (int e = 0; e < 6; e++) microcode[c][e] = march_c_minus[e];
    microcode_last[c] = 5;
  }
}

void sched_set_collar(int mem, int weight, int collar_on, int group) {
  if (mem < 0 || mem >= SCHED_MEMS) return;
  collar_weight[mem] = weight & 15;
  collar_enable[mem] = collar_on != 0;
  collar_group[mem] = group & 7;
}

void sched_set_core_weight(int node, int weight) {
  if (node >= 0 && node < SCHED_NODES) core_weight[node] = weight & 15;
}

void sched_set_budget(int value, int on) {
  budget = value & 511;
  enable = on != 0;
}

/* WEIGHTS */
/* -1 for a group without an enabled collar, which makes no request */
int sched_group_weight(int controller, int group) {
  int sum = 0;
  int used = 0;
  if (controller < 0 || controller >= SCHED_CONTROLLERS) return -1;
  for (int slot = 0; slot < 8; slot++) {
    int mem = 8 * controller + slot;
    if (!collar_enable[mem] || collar_group[mem] != group) continue;
    used = 1;
    sum += collar_weight[mem];
  }
  return used ? sum : -1;
}

int sched_lbist_weight(int cores) {
  int sum = 0;
  for (int n = 0; n < SCHED_NODES; n++)
    if ((cores >> n) & 1) sum += core_weight[n];
  return sum;
}

/* PAUSES
 * An element with count 0 is a pause of D = (16 + m) * 2^(min(x, 18) + 2)
 * cycles. A pause takes the D cycles from the one in which the next access
 * would issue without it, so each pause moves every later access, and the
 * next group's request, by D. */
void sched_set_element(int controller, int element, int value) {
  if (controller < 0 || controller >= SCHED_CONTROLLERS || element < 0 || element >= SCHED_ELEMENTS)
    return;
  microcode[controller][element] = value & 0xFFFF;
}

void sched_set_last(int controller, int last) {
  if (controller >= 0 && controller < SCHED_CONTROLLERS) microcode_last[controller] = last & 15;
}

long long sched_pause_cycles(int value) {
  int mantissa = (value >> 4) & 15;
  int exponent = (value >> 8) & 31;
  if (exponent > 18) exponent = 18;
  return (long long)(16 + mantissa) << (exponent + 2);
}

static int is_pause(int value) { return ((value >> 1) & 7) == 0; }

static long long element_cycles(int value, int depth) {
  return is_pause(value) ? sched_pause_cycles(value) : (long long)depth * ((value >> 1) & 7);
}

/* Cycles after the grant G: the first access of access element e, or the
 * first cycle in which pause e reads pausing 1. -1 past last. */
long long sched_element_start(int controller, int depth, int element) {
  long long t = 2;
  if (controller < 0 || controller >= SCHED_CONTROLLERS || element < 0 ||
      element > microcode_last[controller])
    return -1;
  for (int e = 0; e < element; e++) t += element_cycles(microcode[controller][e], depth);
  return t;
}

/* Cycles after the grant of the request for the next group, which is also
 * where the trailing pauses end */
static long long group_end(int controller, int depth) {
  if (controller < 0 || controller >= SCHED_CONTROLLERS) return -1;
  return sched_element_start(controller, depth, microcode_last[controller]) +
         element_cycles(microcode[controller][microcode_last[controller]], depth);
}

/* Leading pauses, first to last access, and trailing pauses of one group */
static int group_timing(int controller, int depth, long long *lead, long long *span,
                        long long *trail) {
  int first = -1;
  int last = -1;
  long long end = group_end(controller, depth);
  for (int e = 0; e <= microcode_last[controller]; e++) {
    if (is_pause(microcode[controller][e])) continue;
    if (first < 0) first = e;
    last = e;
  }
  if (first < 0) return -1;
  *lead = sched_element_start(controller, depth, first) - 2;
  *span = sched_element_start(controller, depth, last) +
          element_cycles(microcode[controller][last], depth) - 1 -
          sched_element_start(controller, depth, first);
  *trail = end - 1 - (*span + *lead + 2);
  return 0;
}

static int fits_alone(int weight) { return !enable || weight <= budget; }

/* START CHECK
 * A start command on an idle controller that the release 1.1 reasons let
 * through. Returns 1 when it is refused for weight, and keeps the mask. */
int sched_controller_start(int controller) {
  int refused = 0;
  refused_mask &= ~(1 << controller);
  for (int g = 0; g < SCHED_GROUPS; g++) {
    int weight = sched_group_weight(controller, g);
    if (weight > 0 && !fits_alone(weight)) refused = 1;
  }
  if (refused) refused_mask |= 1 << controller;
  return refused;
}

/* Every logic BIST start that is not ignored sets its bit to the weight
 * check, whatever else refuses it. */
int sched_lbist_start(int cores) {
  int refused = !fits_alone(sched_lbist_weight(cores));
  refused_mask = (refused_mask & ~(1 << SCHED_LBIST)) | (refused << SCHED_LBIST);
  return refused;
}

int sched_refused_mask(void) { return refused_mask; }

/* PLAN
 * Each requester gets the cycle of its first request and its jobs in order:
 * March groups in increasing number, or one logic BIST run. A controller
 * requests its next group in the cycle before the drop of the previous one,
 * or, for a group planned from its microcode, after its trailing pauses. */
void sched_plan_clear(void) {
  memset(requesters, 0, sizeof(requesters));
  for (int r = 0; r < SCHED_REQUESTERS; r++) {
    requesters[r].current = -1;
    for (int j = 0; j < SCHED_JOBS; j++) {
      requesters[r].job[j].request = SCHED_NONE;
      requesters[r].job[j].grant = SCHED_NONE;
      requesters[r].job[j].drop = SCHED_NONE;
    }
  }
  grant_count = 0;
  cancel_cycle = SCHED_NONE;
  cancelled = 0;
  max_total = 0;
  first_cycle = SCHED_NONE;
  last_cycle = SCHED_NONE;
}

int sched_plan_job(int requester, int weight, int hold) {
  requester_t *r;
  if (requester < 0 || requester >= SCHED_REQUESTERS) return -1;
  r = &requesters[requester];
  if (r->jobs >= SCHED_JOBS || (requester == SCHED_LBIST && r->jobs >= 1)) return -1;
  r->job[r->jobs].weight = weight;
  r->job[r->jobs].hold = hold;
  r->job[r->jobs].release = SCHED_NONE;
  r->job[r->jobs].next_request = SCHED_NONE;
  r->job[r->jobs].timed = 0;
  r->jobs++;
  return r->jobs - 1;
}

/* A March group whose drop is known from its last macro access, whatever
 * cycle it is granted in. */
int sched_plan_job_drop(int requester, int weight, long long drop) {
  int j = sched_plan_job(requester, weight, 0);
  if (j >= 0) requesters[requester].job[j].release = drop;
  return j;
}

/* A March group whose drop and the request of the group after it are both
 * known from the ports, as after trailing pauses. */
int sched_plan_job_next(int requester, int weight, long long drop, long long next_request) {
  int j = sched_plan_job_drop(requester, weight, drop);
  if (j >= 0) requesters[requester].job[j].next_request = next_request;
  return j;
}

/* A March group of depth N without failures, its accesses and its release
 * following from the grant and the controller's microcode */
int sched_plan_group(int controller, int weight, int depth) {
  long long lead;
  long long span;
  long long trail;
  int j;
  if (controller < 0 || controller >= SCHED_CONTROLLERS || depth <= 0) return -1;
  if (group_timing(controller, depth, &lead, &span, &trail) != 0) return -1;
  j = sched_plan_job(controller, weight, 0);
  if (j < 0) return -1;
  requesters[controller].job[j].timed = 1;
  requesters[controller].job[j].lead = lead;
  requesters[controller].job[j].span = span;
  requesters[controller].job[j].trail = trail;
  return j;
}

void sched_plan_request(int requester, long long cycle) {
  if (requester < 0 || requester >= SCHED_REQUESTERS) return;
  requesters[requester].job[0].request = cycle;
}

void sched_plan_cancel(long long cycle) { cancel_cycle = cycle; }

static int total_at(long long cycle) {
  int total = 0;
  for (int q = 0; q < SCHED_REQUESTERS; q++) {
    const requester_t *r = &requesters[q];
    for (int j = 0; j < r->jobs; j++) {
      const job_t *job = &r->job[j];
      if (job->grant == SCHED_NONE || cycle <= job->grant) continue;
      if (job->drop != SCHED_NONE && cycle >= job->drop) continue;
      total += job->weight;
    }
  }
  return total;
}

static void grant(int q, int j, long long cycle) {
  requester_t *r = &requesters[q];
  job_t *job = &r->job[j];
  job->grant = cycle;
  if (job->timed) {
    job->first = cycle + 2 + job->lead;
    job->last = job->first + job->span;
    job->drop = job->last + 2;
    if (j + 1 < r->jobs) r->job[j + 1].request = job->last + job->trail + 1;
  } else {
    if (job->release != SCHED_NONE) job->drop = job->release;
    else if (job->hold >= 0) job->drop = cycle + job->hold;
    if (q != SCHED_LBIST && job->next_request != SCHED_NONE && j + 1 < r->jobs)
      r->job[j + 1].request = job->next_request;
    else if (q != SCHED_LBIST && job->drop != SCHED_NONE && j + 1 < r->jobs)
      r->job[j + 1].request = job->drop - 1;
  }
  grants[grant_count].requester = q;
  grants[grant_count].job = j;
  grant_count++;
}

/* The oldest waiting request, requests of one cycle in requester order */
static int first_waiting(long long cycle, int *job_out) {
  int best = -1;
  long long best_cycle = 0;
  for (int q = 0; q < SCHED_REQUESTERS; q++) {
    const requester_t *r = &requesters[q];
    for (int j = 0; j < r->jobs; j++) {
      const job_t *job = &r->job[j];
      if (job->request == SCHED_NONE || job->request >= cycle || job->grant != SCHED_NONE) continue;
      if (q == SCHED_LBIST && cancelled) continue;
      if (best < 0 || job->request < best_cycle) {
        best = q;
        best_cycle = job->request;
        *job_out = j;
      }
    }
  }
  return best;
}

/* Runs the plan cycle by cycle up to limit. Returns the number of grants. */
int sched_plan_run(long long limit) {
  long long start = SCHED_NONE;
  for (int q = 0; q < SCHED_REQUESTERS; q++) {
    long long r = requesters[q].job[0].request;
    if (requesters[q].jobs > 0 && r != SCHED_NONE && (start == SCHED_NONE || r < start)) start = r;
  }
  if (start == SCHED_NONE) return 0;
  if (cancel_cycle != SCHED_NONE && cancel_cycle < start) start = cancel_cycle;
  first_cycle = start;
  for (long long t = start; t <= limit; t++) {
    int total = total_at(t);
    int granted_lbist = 0;
    if (total > max_total) max_total = total;
    if (!enable) {
      for (int q = 0; q < SCHED_REQUESTERS; q++) {
        requester_t *r = &requesters[q];
        for (int j = 0; j < r->jobs; j++) {
          if (r->job[j].request == t && r->job[j].grant == SCHED_NONE) {
            if (q == SCHED_LBIST && cancelled) continue;
            grant(q, j, t);
            if (q == SCHED_LBIST) granted_lbist = 1;
          }
        }
      }
    } else {
      int j = 0;
      int q = first_waiting(t, &j);
      if (q >= 0 && total + requesters[q].job[j].weight <= budget) {
        grant(q, j, t);
        if (q == SCHED_LBIST) granted_lbist = 1;
      }
    }

    /* a cancel withdraws a logic BIST run that is not granted by the end of its cycle */
    if (t == cancel_cycle && !granted_lbist && requesters[SCHED_LBIST].jobs > 0 &&
        requesters[SCHED_LBIST].job[0].grant == SCHED_NONE)
      cancelled = 1;
    last_cycle = t;
  }
  return grant_count;
}

/* OUTCOME */
long long sched_grant_cycle(int requester, int job) {
  if (requester < 0 || requester >= SCHED_REQUESTERS || job < 0 || job >= SCHED_JOBS) return -1;
  return requesters[requester].job[job].grant;
}

static const job_t *job_at(int requester, int job) {
  if (requester < 0 || requester >= SCHED_REQUESTERS || job < 0 || job >= SCHED_JOBS) return 0;
  return &requesters[requester].job[job];
}

long long sched_request_cycle(int requester, int job) {
  const job_t *found = job_at(requester, job);
  return found ? found->request : SCHED_NONE;
}

/* First and last macro access of a timed group, -1 before its grant */
long long sched_first_access(int requester, int job) {
  const job_t *found = job_at(requester, job);
  return found && found->timed && found->grant != SCHED_NONE ? found->first : SCHED_NONE;
}

long long sched_last_access(int requester, int job) {
  const job_t *found = job_at(requester, job);
  return found && found->timed && found->grant != SCHED_NONE ? found->last : SCHED_NONE;
}

int sched_grant_count(void) { return grant_count; }

int sched_grant_requester(int index) {
  return index >= 0 && index < grant_count ? grants[index].requester : -1;
}

int sched_cancelled(void) { return cancelled; }

int sched_max_total(void) { return max_total; }

/* Status fields in a cycle: bits 8:0 total, 12:9 waiting, 16:13 running.
 * The refused mask is kept by the start functions above. */
int sched_status_at(long long cycle) {
  int waiting = 0;
  int running = 0;
  for (int q = 0; q < SCHED_REQUESTERS; q++) {
    const requester_t *r = &requesters[q];
    for (int j = 0; j < r->jobs; j++) {
      const job_t *job = &r->job[j];
      if (job->request == SCHED_NONE) continue;
      if (enable && cycle > job->request && (job->grant == SCHED_NONE || cycle <= job->grant)) {
        if (!(q == SCHED_LBIST && cancelled && cycle > cancel_cycle)) waiting |= 1 << q;
      }
      if (job->grant != SCHED_NONE && cycle > job->grant &&
          (job->drop == SCHED_NONE || cycle < job->drop))
        running |= 1 << q;
    }
  }
  return total_at(cycle) | (waiting << 9) | (running << 13);
}
