// Scheduler environment with its C model, status reads and port monitor.

// C MODEL
import "DPI-C" function void sched_reset();
import "DPI-C" function void sched_set_collar(
  input int mem,
  input int weight,
  input int collar_on,
  input int group
);
import "DPI-C" function void sched_set_core_weight(
  input int node,
  input int weight
);
import "DPI-C" function void sched_set_budget(
  input int value,
  input int on
);
import "DPI-C" function int sched_group_weight(
  input int controller,
  input int group
);
import "DPI-C" function int sched_lbist_weight(input int cores);
import "DPI-C" function int sched_controller_start(input int controller);
import "DPI-C" function int sched_lbist_start(input int cores);
import "DPI-C" function int sched_refused_mask();
import "DPI-C" function void sched_plan_clear();
import "DPI-C" function int sched_plan_job(
  input int requester,
  input int weight,
  input int hold
);
import "DPI-C" function int sched_plan_job_drop(
  input int requester,
  input int weight,
  input longint drop
);
import "DPI-C" function void sched_plan_request(
  input int requester,
  input longint cycle
);
import "DPI-C" function void sched_plan_cancel(input longint cycle);
import "DPI-C" function int sched_plan_run(input longint limit);
import "DPI-C" function longint sched_grant_cycle(
  input int requester,
  input int job
);
import "DPI-C" function int sched_grant_count();
import "DPI-C" function int sched_grant_requester(input int index);
import "DPI-C" function int sched_cancelled();
import "DPI-C" function int sched_max_total();
import "DPI-C" function int sched_status_at(input longint cycle);
import "DPI-C" function void sched_set_element(
  input int controller,
  input int element,
  input int value
);
import "DPI-C" function void sched_set_last(
  input int controller,
  input int last
);
import "DPI-C" function longint sched_pause_cycles(input int value);
import "DPI-C" function longint sched_element_start(
  input int controller,
  input int depth,
  input int element
);
import "DPI-C" function int sched_plan_group(
  input int controller,
  input int weight,
  input int depth
);
import "DPI-C" function longint sched_request_cycle(
  input int requester,
  input int job
);
import "DPI-C" function longint sched_first_access(
  input int requester,
  input int job
);
import "DPI-C" function longint sched_last_access(
  input int requester,
  input int job
);

// FIELDS
localparam int SCHED_LBIST = 3;
localparam int SCHED_REQUESTERS = 4;
localparam int SC_CANCEL = 0;
localparam logic [11:0] SC_STATUS_ADDR = 12'h068;
localparam logic [11:0] SC_CTRL_ADDR = 12'h06C;
localparam logic [11:0] SC_BUILD_ADDR = 12'h000;
localparam logic [11:0] SC_BIST_STATUS_ADDR = 12'h030;
localparam int SC_BUILD_BIT = 6;
localparam int SC_PRINTS = 20;

typedef struct {
  int total;
  logic [3:0] waiting;
  logic [3:0] running;
  logic [3:0] refused;
} sched_state_t;

// Configuration as the tests plan it
int sc_collar_weight[MEMORIES];
int sc_core_weight[NUM_NODES];
int sc_budget = 0;
bit sc_enable = 1'b0;

function automatic logic [SEG_MAX_BITS-1:0] sched_config_value(); /*verilator no_inline_task*/
  logic [SEG_MAX_BITS-1:0] value;
  value = '0;
  for (int m = 0; m < MEMORIES; m++) value[4*m+:4] = 4'(sc_collar_weight[m]);
  for (int n = 0; n < NUM_NODES; n++) value[96+4*n+:4] = 4'(sc_core_weight[n]);
  value[136:128] = 9'(sc_budget);
  value[137] = sc_enable;
  return value;
endfunction

function automatic sched_state_t sched_decode_segment(logic [SEG_MAX_BITS-1:0] value); /*verilator no_inline_task*/
  sched_state_t state;
  state.total   = int'(value[9:1]);
  state.waiting = value[13:10];
  state.running = value[17:14];
  state.refused = value[21:18];
  return state;
endfunction

function automatic sched_state_t sched_decode_apb(logic [31:0] word); /*verilator no_inline_task*/
  sched_state_t state;
  state.total   = int'(word[8:0]);
  state.waiting = word[19:16];
  state.running = word[23:20];
  state.refused = word[27:24];
  return state;
endfunction

// The model's status has total, waiting and running, the mask comes apart.
function automatic sched_state_t sched_decode_model(int value, int refused); /*verilator no_inline_task*/
  sched_state_t state;
  state.total   = value & 9'h1FF;
  state.waiting = 4'(value >> 9);
  state.running = 4'(value >> 13);
  state.refused = 4'(refused);
  return state;
endfunction

function automatic string sched_state_text(sched_state_t state); /*verilator no_inline_task*/
  return $sformatf(
      "total %0d waiting %b running %b refused %b",
      state.total,
      state.waiting,
      state.running,
      state.refused
  );
endfunction

function automatic bit sched_state_equal(sched_state_t a, sched_state_t b); /*verilator no_inline_task*/
  return a.total == b.total && a.waiting === b.waiting && a.running === b.running &&
      a.refused === b.refused;
endfunction

function automatic int sched_plan_core_weight(logic [NUM_NODES-1:0] cores); /*verilator no_inline_task*/
  int sum;
  sum = 0;
  for (int n = 0; n < NUM_NODES; n++) if (cores[n]) sum += sc_core_weight[n];
  return sum;
endfunction

// The model takes the weights, the budget and the collars that the scans wrote.
function automatic void sched_model_sync(); /*verilator no_inline_task*/
  for (int m = 0; m < MEMORIES; m++) begin
    sched_set_collar(m, sc_collar_weight[m], int'(plan_enable[m]), plan_group[m]);
  end
  for (int n = 0; n < NUM_NODES; n++) sched_set_core_weight(n, sc_core_weight[n]);
  sched_set_budget(sc_budget, int'(sc_enable));
  for (int c = 0; c < CONTROLLERS; c++) begin
    for (int e = 0; e < 16; e++) sched_set_element(c, e, plan_element[c][e]);
    sched_set_last(c, plan_last[c]);
  end
endfunction

function automatic void sched_plan_reset(); /*verilator no_inline_task*/
  foreach (sc_collar_weight[m]) sc_collar_weight[m] = 0;
  foreach (sc_core_weight[n]) sc_core_weight[n] = 0;
  sc_budget = 0;
  sc_enable = 1'b0;
endfunction

// PORT MONITOR
// A granted group is counted from the cycle before its first macro access to
// the cycle after its last one, and a logic BIST run from its first to its
// last shift. Both lie inside the scheduler's own count, so their sum must
// stay within the budget.
//
// A group's first access comes two cycles after its grant unless the fault
// FIFO pauses the controller first. That needs a full FIFO, so it can only
// happen once the earlier groups of the run have made FIFO_DEPTH records.
// The grant of such a group is not taken from the ports, only bounded.
bit sm_on = 1'b0;
bit sm_collar_on[MEMORIES];
int sm_collar_group[MEMORIES];
logic [NUM_NODES-1:0] sm_cores = '0;
longint sm_first[CONTROLLERS][8];
longint sm_last[CONTROLLERS][8];
longint sm_lb_first;
longint sm_lb_last;
int sm_records_before[CONTROLLERS][8];  // records of the run's earlier groups
int sm_max_weight;
int sm_heavy_waits;

function automatic void sm_count_records(int c); /*verilator no_inline_task*/
  int sum;
  sum = 0;
  for (int g = 0; g < 8; g++) begin
    sm_records_before[c][g] = sum;
    for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
      int m = SLOTS_PER_CONTROLLER * c + j;
      if (sm_collar_on[m] && sm_collar_group[m] == g) sum += march_record_count(m);
    end
  end
endfunction

function automatic bit sm_grant_seen(int c, int g); /*verilator no_inline_task*/
  return sm_records_before[c][g] < FIFO_DEPTH;
endfunction

function automatic void sched_monitor_begin(logic [NUM_NODES-1:0] cores); /*verilator no_inline_task*/
  for (int m = 0; m < MEMORIES; m++) begin
    sm_collar_on[m] = plan_enable[m];
    sm_collar_group[m] = plan_group[m];
  end
  for (int c = 0; c < CONTROLLERS; c++) begin
    for (int g = 0; g < 8; g++) begin
      sm_first[c][g] = -1;
      sm_last[c][g]  = -1;
    end
    sm_count_records(c);
  end
  sm_cores = cores;
  sm_lb_first = -1;
  sm_lb_last = -1;
  sm_max_weight = 0;
  sm_heavy_waits = 0;
  sm_on = 1'b1;
endfunction

always @(posedge clk) begin : sched_monitor
  int c;
  int g;
  if (sm_on && i_rst_n === 1'b1) begin
    for (int m = 0; m < MEMORIES; m++) begin
      if (sm_collar_on[m] && o_mem_ce[m] === 1'b1 && o_mem_ready[m] === 1'b0) begin
        c = m / SLOTS_PER_CONTROLLER;
        g = sm_collar_group[m];
        if (sm_first[c][g] < 0) sm_first[c][g] = bus_cycle;
        sm_last[c][g] = bus_cycle;
      end
    end
    if ((o_core_shift_en & sm_cores) != '0) begin
      if (sm_lb_first < 0) sm_lb_first = bus_cycle;
      sm_lb_last = bus_cycle;
    end
  end
end

// Grant cycles from the ports: two before a group's first access (at the
// latest, see sm_grant_seen), one before a run's first shift, -1 when none
// was seen
function automatic longint sm_group_grant(int c, int g); /*verilator no_inline_task*/
  return sm_first[c][g] < 0 ? -1 : sm_first[c][g] - 2;
endfunction

function automatic longint sm_lbist_grant(); /*verilator no_inline_task*/
  return sm_lb_first < 0 ? -1 : sm_lb_first - 1;
endfunction

typedef struct {
  int requester;
  int group;
  longint request;
  longint grant;
  int weight;
} sm_request_t;

// Requests of the watched runs: the first of each started requester in
// cycle first_request, each later group in the cycle after the last access
// of the group before.
function automatic void sm_requests(logic [3:0] started, longint first_request,
                                    output sm_request_t requests[$]); /*verilator no_inline_task*/
  longint previous_last;
  requests.delete();
  for (int c = 0; c < CONTROLLERS; c++) begin
    if (!started[c]) continue;
    previous_last = -1;
    for (int g = 0; g < 8; g++) begin
      if (!sm_collar_used(c, g)) continue;
      requests.push_back('{c, g, previous_last < 0 ? first_request : previous_last + 1,
                         sm_grant_seen(c, g) ? sm_group_grant(c, g) : -1, sm_group_weight(c, g)});
      if (sm_last[c][g] < 0) break;
      previous_last = sm_last[c][g];
    end
  end
  if (started[SCHED_LBIST]) begin
    requests.push_back('{SCHED_LBIST, 0, first_request, sm_lbist_grant(),
                       sched_plan_core_weight(sm_cores)});
  end
endfunction

function automatic bit sm_collar_used(int c, int g); /*verilator no_inline_task*/
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
    int m = SLOTS_PER_CONTROLLER * c + j;
    if (sm_collar_on[m] && sm_collar_group[m] == g) return 1'b1;
  end
  return 1'b0;
endfunction

function automatic int sm_group_weight(int c, int g); /*verilator no_inline_task*/
  int sum;
  sum = 0;
  for (int j = 0; j < SLOTS_PER_CONTROLLER; j++) begin
    int m = SLOTS_PER_CONTROLLER * c + j;
    if (sm_collar_on[m] && sm_collar_group[m] == g) sum += sc_collar_weight[m];
  end
  return sum;
endfunction

function automatic string sm_name(int requester, int group); /*verilator no_inline_task*/
  if (requester == SCHED_LBIST) return "logic BIST";
  return $sformatf("controller %0d group %0d", requester, group);
endfunction

// The running weight at the ports never exceeds the budget.
function automatic void sched_monitor_weight(string label); /*verilator no_inline_task*/
  longint starts[$];
  longint ends[$];
  int weights[$];
  int sum;
  for (int c = 0; c < CONTROLLERS; c++) begin
    for (int g = 0; g < 8; g++) begin
      if (sm_first[c][g] < 0) continue;
      starts.push_back(sm_first[c][g] - 1);
      ends.push_back(sm_last[c][g] + 1);
      weights.push_back(sm_group_weight(c, g));
    end
  end
  if (sm_lb_first >= 0) begin
    starts.push_back(sm_lb_first);
    ends.push_back(sm_lb_last);
    weights.push_back(sched_plan_core_weight(sm_cores));
  end
  sm_max_weight = 0;
  foreach (starts[i]) begin
    sum = 0;
    foreach (starts[k]) if (starts[k] <= starts[i] && starts[i] <= ends[k]) sum += weights[k];
    if (sum > sm_max_weight) sm_max_weight = sum;
    if (sc_enable && sum > sc_budget) begin
      tb_error($sformatf(
               "%s: running weight %0d at the ports in cycle %0d, budget %0d",
               label,
               sum,
               starts[i],
               sc_budget
               ));
    end
  end
  $display("%s: largest running weight at the ports %0d, budget %0d", label, sm_max_weight,
           sc_budget);
endfunction

// Grants follow arrival order, requests of one cycle in requester order, so
// no later request passes a waiting one, whatever their weights.
function automatic void sched_monitor_order(string label, logic [3:0] started,
                                            longint first_request); /*verilator no_inline_task*/
  sm_request_t requests[$];
  sm_request_t a;
  sm_request_t b;
  longint hold;
  sm_requests(started, first_request, requests);
  requests.sort() with (item.request * 8 + item.requester);
  for (int i = 0; i < requests.size(); i++) begin
    a = requests[i];
    if (a.grant < 0) continue;
    if (sc_enable && a.grant <= a.request) begin
      tb_error($sformatf(
               "%s: %s granted in cycle %0d, requested in %0d",
               label,
               sm_name(
                   a.requester, a.group
               ),
               a.grant,
               a.request
               ));
    end
    for (int k = i + 1; k < requests.size(); k++) begin
      b = requests[k];
      if (b.grant >= 0 && b.grant <= a.grant && sc_enable) begin
        tb_error($sformatf(
                 "%s: %s (request %0d) granted in %0d, not after %s (request %0d, grant %0d)",
                 label,
                 sm_name(
                     b.requester, b.group
                 ),
                 b.request,
                 b.grant,
                 sm_name(
                     a.requester, a.group
                 ),
                 a.request,
                 a.grant
                 ));
      end
    end
  end
  // The progress bound: with every grant released within D cycles, a
  // request is granted within 3 D + 1 cycles. A group whose grant the ports
  // do not give counts from the cycle after its request.
  hold = sm_lb_first < 0 ? 0 : sm_lb_last - sm_lb_first + 2;
  foreach (requests[i]) begin
    a = requests[i];
    if (a.requester == SCHED_LBIST || sm_last[a.requester][a.group] < 0) continue;
    if (a.grant >= 0 && sm_last[a.requester][a.group] + 2 - a.grant > hold) begin
      hold = sm_last[a.requester][a.group] + 2 - a.grant;
    end
    if (a.grant < 0 && sm_last[a.requester][a.group] + 1 - a.request > hold) begin
      hold = sm_last[a.requester][a.group] + 1 - a.request;
    end
  end
  foreach (requests[i]) begin
    if (sc_enable && requests[i].grant >= 0 &&
        requests[i].grant - requests[i].request > 3 * hold + 1) begin
      tb_error($sformatf(
               "%s: %s waited %0d cycles, over 3 D + 1 with D = %0d",
               label,
               sm_name(
                   requests[i].requester, requests[i].group
               ),
               requests[i].grant - requests[i].request,
               hold
               ));
    end
  end
  foreach (requests[i]) begin
    $display("%s: %s, weight %0d, request %0d, grant %0d", label, sm_name(requests[i].requester,
                                                                          requests[i].group),
             requests[i].weight, requests[i].request, requests[i].grant);
  end
endfunction

// The Update-DR cycle of one start of the started requesters, from the
// first grant: the first request is granted in the cycle after it is made
// on an idle scheduler.
function automatic longint sched_derive_update(logic [3:0] started); /*verilator no_inline_task*/
  for (int c = 0; c < CONTROLLERS; c++) begin
    if (!started[c]) continue;
    for (int g = 0; g < 8; g++) begin
      if (sm_collar_used(c, g)) return sm_group_grant(c, g) - (sc_enable ? 11 : 2);
    end
  end
  return sm_lbist_grant() - (sc_enable ? 11 : 1);
endfunction

// MODEL COMPARISON
// The model gets the starts, the weights and the releases, two cycles after
// a group's last access and from the logic BIST model for a run, and gives
// every grant cycle. A group that never ended holds its grant.
function automatic void sched_compare_model(string label, logic [3:0] started, longint update,
                                            longint cancel = -1); /*verilator no_inline_task*/
  int jobs[CONTROLLERS][8];
  int errors;
  int bounded;
  longint limit;
  longint expected;
  longint seen;
  string order_seen;
  string order_model;
  sm_request_t requests[$];

  sched_model_sync();
  sched_plan_clear();
  limit = update + 200;
  for (int c = 0; c < CONTROLLERS; c++) begin
    if (!started[c]) continue;
    sched_plan_request(c, update + (sc_enable ? 10 : 2));
    for (int g = 0; g < 8; g++) begin
      jobs[c][g] = -1;
      if (!sm_collar_used(c, g)) continue;
      if (sm_last[c][g] < 0) jobs[c][g] = sched_plan_job(c, sched_group_weight(c, g), -1);
      else jobs[c][g] = sched_plan_job_drop(c, sched_group_weight(c, g), sm_last[c][g] + 2);
      if (sm_last[c][g] + 200 > limit) limit = sm_last[c][g] + 200;
    end
  end
  if (started[SCHED_LBIST]) begin
    sched_plan_request(SCHED_LBIST, update + (sc_enable ? 10 : 1));
    void'(sched_plan_job(
        SCHED_LBIST, sched_lbist_weight(int'(sm_cores)), int'(lbist_run_end()) - 1
    ));
    if (sm_lb_last + 200 > limit) limit = sm_lb_last + 200;
  end
  if (cancel >= 0) begin
    sched_plan_cancel(cancel);
    if (cancel + 200 > limit) limit = cancel + 200;
  end
  void'(sched_plan_run(limit));

  errors  = 0;
  bounded = 0;
  for (int c = 0; c < CONTROLLERS; c++) begin
    if (!started[c]) continue;
    for (int g = 0; g < 8; g++) begin
      if (jobs[c][g] < 0) continue;
      expected = sched_grant_cycle(c, jobs[c][g]);
      seen = sm_group_grant(c, g);
      if (!sm_grant_seen(c, g)) begin
        bounded++;
        if (expected < 0 || seen < expected) begin
          errors++;
          tb_error($sformatf(
                   "%s: controller %0d group %0d first accessed in cycle %0d, the model grants in %0d",
                   label,
                   c,
                   g,
                   sm_first[c][g],
                   expected
                   ));
        end
      end else if (expected != seen) begin
        errors++;
        if (errors <= SC_PRINTS) begin
          tb_error($sformatf(
                   "%s: controller %0d group %0d granted in cycle %0d, the model grants in %0d",
                   label,
                   c,
                   g,
                   seen,
                   expected
                   ));
        end
      end
    end
  end
  if (started[SCHED_LBIST]) begin
    expected = sched_grant_cycle(SCHED_LBIST, 0);
    seen = sm_lbist_grant();
    if (expected != seen) begin
      tb_error($sformatf(
               "%s: logic BIST granted in cycle %0d, the model grants in %0d", label, seen, expected
               ));
    end
  end

  // grant order, as the model and the ports give it
  order_model = "";
  for (int k = 0; k < sched_grant_count(); k++) begin
    order_model = {order_model, $sformatf(" %0d", sched_grant_requester(k))};
  end
  sm_requests(started, update + (sc_enable ? 10 : 2), requests);
  foreach (requests[i]) begin
    if (requests[i].requester != SCHED_LBIST && !sm_grant_seen(
            requests[i].requester, requests[i].group
        )) begin
      requests[i].grant =
          sched_grant_cycle(requests[i].requester, jobs[requests[i].requester][requests[i].group]);
    end
  end
  requests = requests.find(item) with (item.grant >= 0);
  requests.sort() with (item.grant * 8 + item.requester);
  order_seen = "";
  foreach (requests[i]) order_seen = {order_seen, $sformatf(" %0d", requests[i].requester)};
  if (order_seen != order_model) begin
    tb_error($sformatf("%s: grant order%s, the model's%s", label, order_seen, order_model));
  end

  // light requests that fitted the budget but waited behind an earlier heavy one
  sm_heavy_waits = 0;
  foreach (requests[i]) begin
    foreach (requests[k]) begin
      if (requests[k].request < requests[i].request ||
          (requests[k].request == requests[i].request &&
           requests[k].requester < requests[i].requester)) begin
        if (requests[k].weight > requests[i].weight && requests[i].request < requests[k].grant &&
            (sched_status_at(
                requests[i].request + 1
            ) & 9'h1FF) + requests[i].weight <= sc_budget) begin
          sm_heavy_waits++;
        end
      end
    end
  end
  $display(
      "%s: grant order%s, model largest total %0d, %0d light requests held behind heavier ones",
      label, order_model, sched_max_total(), sm_heavy_waits);
  if (bounded != 0) begin
    $display("%s: %0d groups began after %0d records, their grants bounded by the first access",
             label, bounded, FIFO_DEPTH);
  end
endfunction

// SETUP AND STATUS ACCESS
// The scans run in this one process, because the simulators inline tasks at
// each call.
typedef enum int {
  SC_OP_CONFIGURE,
  SC_OP_STATUS,
  SC_OP_CANCEL
} sched_op_t;

bit sc_pending = 1'b0;
sched_op_t sc_op;
sched_state_t sc_state;  // status as last read

task automatic sched_do_configure(); /*verilator no_inline_task*/
  int slots[$];
  slots = '{SCHED_CONFIG_SLOT, SCHED_STATUS_SLOT};
  net_open(slots);
  seg_write(SCHED_CONFIG_SLOT, sched_config_value());
  net_close();
endtask

task automatic sched_do_status(bit cancel); /*verilator no_inline_task*/
  int slots[$];
  logic [SEG_MAX_BITS-1:0] value;
  if (!net_sib_open[SCHED_STATUS_SLOT]) begin
    slots = '{SCHED_STATUS_SLOT};
    net_open(slots);
  end
  seg_rw(SCHED_STATUS_SLOT, cancel ? 1024'(1) << SC_CANCEL : 1024'(0), value);
  sc_state = sched_decode_segment(value);
  if (value[0] !== 1'b0) tb_error("scheduler status captured the cancel bit as 1");
endtask

initial begin : sched_server
  forever begin
    wait (sc_pending);
    case (sc_op)
      SC_OP_CONFIGURE: sched_do_configure();
      SC_OP_STATUS: sched_do_status(1'b0);
      default: sched_do_status(1'b1);
    endcase
    sc_pending = 1'b0;
  end
end

task automatic sched_call(sched_op_t op); /*verilator no_inline_task*/
  sc_op = op;
  sc_pending = 1'b1;
  wait (!sc_pending);
endtask

// Writes the planned configuration, which must be done with nothing waiting or running.
task automatic sched_configure(); /*verilator no_inline_task*/
  sched_call(SC_OP_CONFIGURE);
  sched_model_sync();
endtask

task automatic sched_read_status(); /*verilator no_inline_task*/
  sched_call(SC_OP_STATUS);
endtask

task automatic sched_cancel_by_tap(); /*verilator no_inline_task*/
  sched_call(SC_OP_CANCEL);
endtask

task automatic sched_apb_status(output sched_state_t state, output logic [31:0] word); /*verilator no_inline_task*/
  logic slverr;
  apb_read(SC_STATUS_ADDR, word, slverr);
  if (slverr !== 1'b0) tb_error($sformatf("SCHED_STATUS read: pslverr %b", slverr));
  if ((word & 32'hF000_FE00) !== '0)
    tb_error($sformatf("SCHED_STATUS %h: reserved bits set", word));
  state = sched_decode_apb(word);
endtask

task automatic sched_expect_apb(sched_state_t expected, string when); /*verilator no_inline_task*/
  sched_state_t state;
  logic [31:0] word;
  sched_apb_status(state, word);
  if (!sched_state_equal(state, expected)) begin
    tb_error($sformatf(
             "%s: SCHED_STATUS %s, expected %s",
             when,
             sched_state_text(
                 state
             ),
             sched_state_text(
                 expected
             )
             ));
  end
endtask

task automatic sched_expect_segment(sched_state_t expected, string when); /*verilator no_inline_task*/
  sched_read_status();
  if (!sched_state_equal(sc_state, expected)) begin
    tb_error($sformatf(
             "%s: scheduler status %s, expected %s",
             when,
             sched_state_text(
                 sc_state
             ),
             sched_state_text(
                 expected
             )
             ));
  end
endtask

function automatic sched_state_t sched_idle_state(); /*verilator no_inline_task*/
  sched_state_t state;
  state.total   = 0;
  state.waiting = '0;
  state.running = '0;
  state.refused = 4'(sched_refused_mask());
  return state;
endfunction

// STATUS POLLS
// SCHED_STATUS read over APB while the runs go on, each compared afterwards
// with the model in its access cycle.
longint sp_cycle[$];
logic [31:0] sp_word[$];

task automatic sched_poll_once(); /*verilator no_inline_task*/
  logic [31:0] word;
  logic slverr;
  apb_read(SC_STATUS_ADDR, word, slverr);
  if (slverr !== 1'b0) tb_error($sformatf("SCHED_STATUS read: pslverr %b", slverr));
  sp_cycle.push_back(apb_done_cycle);
  sp_word.push_back(word);
endtask

function automatic void sched_check_polls(string label); /*verilator no_inline_task*/
  sched_state_t seen;
  sched_state_t expected;
  int errors;
  errors = 0;
  foreach (sp_cycle[i]) begin
    seen = sched_decode_apb(sp_word[i]);
    expected = sched_decode_model(SCHED_EN ? sched_status_at(sp_cycle[i]) : 0,
                                  SCHED_EN ? sched_refused_mask() : 0);
    if (!sched_state_equal(seen, expected)) begin
      errors++;
      if (errors <= SC_PRINTS) begin
        tb_error($sformatf(
                 "%s: SCHED_STATUS in cycle %0d is %s, the model has %s",
                 label,
                 sp_cycle[i],
                 sched_state_text(
                     seen
                 ),
                 sched_state_text(
                     expected
                 )
                 ));
      end
    end
  end
  $display("%s: %0d status polls, %0d differ from the model", label, sp_cycle.size(), errors);
endfunction
