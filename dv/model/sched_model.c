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

typedef struct {
  int weight;
  int hold; /* cycles from the grant to the drop of the running bit, -1 for never */
  long long release; /* cycle of the drop when it is known apart from the grant */
  long long request;
  long long grant;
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

void sched_reset(void) {
  memset(collar_weight, 0, sizeof(collar_weight));
  memset(collar_enable, 0, sizeof(collar_enable));
  memset(collar_group, 0, sizeof(collar_group));
  memset(core_weight, 0, sizeof(core_weight));
  budget = 0;
  enable = 0;
  refused_mask = 0;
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
 * requests its next group in the cycle before the drop of the previous one. */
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
  if (job->release != SCHED_NONE) job->drop = job->release;
  else if (job->hold >= 0) job->drop = cycle + job->hold;
  if (q != SCHED_LBIST && job->drop != SCHED_NONE && j + 1 < r->jobs)
    r->job[j + 1].request = job->drop - 1;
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
