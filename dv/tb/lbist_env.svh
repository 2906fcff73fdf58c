// Logic BIST environment.

// C MODEL
import "DPI-C" function void lbist_core_clear(input int node);
import "DPI-C" function void lbist_core_length(
  input int node,
  input int channel,
  input int length
);
import "DPI-C" function void lbist_core_fill(
  input int node,
  input int seed
);
import "DPI-C" function void lbist_core_timing(
  input int node,
  input int ack_delay,
  input int drop_delay
);
import "DPI-C" function void lbist_core_delay_at(
  input int node,
  input int capture,
  input int delay
);
import "DPI-C" function void lbist_core_inject(
  input int node,
  input int capture,
  input int channel,
  input int position
);
import "DPI-C" function void lbist_core_mode(
  input int node,
  input int mode
);
import "DPI-C" function int lbist_core_bit(
  input int node,
  input int channel,
  input int position
);
import "DPI-C" function int lbist_core_captures(input int node);
import "DPI-C" function int lbist_run(
  input int seed,
  input int length,
  input int patterns,
  input int window,
  input int core_mask
);
import "DPI-C" function longint lbist_run_end();
import "DPI-C" function longint lbist_run_formula();
import "DPI-C" function int lbist_run_loads();
import "DPI-C" function int lbist_run_overrun();
import "DPI-C" function int lbist_signature(input int node);
import "DPI-C" function longint lbist_expect_port(
  input int node,
  input longint cycle
);

// FIELDS
localparam int LB_CONFIG_BITS = 80;
localparam int LB_STATUS_BITS = 29;
localparam int LB_START = 0;
localparam int LB_BUSY = 1;
localparam int LB_DONE = 2;
localparam int LB_REFUSED = 3;
localparam int ACK_NORMAL = 0;
localparam int ACK_STUCK_HIGH = 1;
localparam int ACK_NEVER = 2;
localparam int ACK_SAME_CYCLE = 3;

// APB
localparam logic [11:0] LB_BUILD_ADDR = 12'h000;
localparam logic [11:0] LB_IRQ_STATUS_ADDR = 12'h014;
localparam logic [11:0] LB_IRQ_ENABLE_ADDR = 12'h018;
localparam logic [11:0] LB_STATUS_ADDR = 12'h044;
localparam int LB_IRQ_BIT = 3;

// The start acts at Update-DR, after the rising TCK edge into Update-DR has
// passed the synchronizer and before the next rising edge would have. The
// first shift two cycles later must therefore fall in that window.
localparam int LB_UPDATE_MIN = 2;
localparam int LB_PRINTS = 20;

typedef struct {
  int unsigned seed;
  int length;  // L
  int patterns;  // N
  int window;
  logic [NUM_NODES-1:0] cores;
} lbist_setup_t;

typedef struct {
  bit busy;
  bit done;
  bit refused;
  logic [NUM_NODES-1:0] overrun;
  int loads;
} lbist_state_t;

lbist_setup_t lb_setup;
int lb_lengths[NUM_NODES][CHANNELS];

function automatic logic [SEG_MAX_BITS-1:0] lbist_config_value(lbist_setup_t setup); /*verilator no_inline_task*/
  logic [SEG_MAX_BITS-1:0] value;
  value = '0;
  value[31:0] = setup.seed;
  value[47:32] = 16'(setup.length - 1);
  value[63:48] = 16'(setup.patterns - 1);
  value[71:64] = 8'(setup.window);
  value[79:72] = setup.cores;
  return value;
endfunction

function automatic lbist_state_t lbist_decode(logic [SEG_MAX_BITS-1:0] value); /*verilator no_inline_task*/
  lbist_state_t state;
  state.busy = value[LB_BUSY];
  state.done = value[LB_DONE];
  state.refused = value[LB_REFUSED];
  state.overrun = value[11:4];
  state.loads = int'(value[28:12]);
  return state;
endfunction

function automatic string lbist_state_text(lbist_state_t state); /*verilator no_inline_task*/
  return $sformatf(
      "busy %b done %b refused %b overrun %b loads %0d",
      state.busy,
      state.done,
      state.refused,
      state.overrun,
      state.loads
  );
endfunction

// CORES
// The testbench cores, the stream model and the logic BIST model get the same
// chains, contents and timing.
int unsigned lb_fill[NUM_NODES];

task automatic lbist_core_load(int node, int lengths[CHANNELS], int unsigned seed, int ack_delay,
                               int drop_delay); /*verilator no_inline_task*/
  core_setup(node, lengths, seed, ack_delay, drop_delay);
  lb_fill[node] = seed;
  lbist_core_clear(node);
  foreach (lengths[ch]) begin
    lbist_core_length(node, ch, lengths[ch]);
    lb_lengths[node][ch] = lengths[ch];
  end
  lbist_core_fill(node, int'(seed));
  lbist_core_timing(node, ack_delay, drop_delay);
endtask

task automatic lbist_core_setup(int node, int min_length, int max_length, int ack_delay,
                                int drop_delay); /*verilator no_inline_task*/
  int lengths[CHANNELS];
  foreach (lengths[ch]) lengths[ch] = $urandom_range(max_length, min_length);
  lbist_core_load(node, lengths, $urandom(), ack_delay, drop_delay);
endtask

task automatic lbist_timing(int node, int ack_delay, int drop_delay); /*verilator no_inline_task*/
  core_timing(node, ack_delay, drop_delay);
  lbist_core_timing(node, ack_delay, drop_delay);
endtask

task automatic lbist_delay_at(int node, int capture, int delay); /*verilator no_inline_task*/
  core_delay_at(node, capture, delay);
  lbist_core_delay_at(node, capture, delay);
endtask

task automatic lbist_inject(int node, int capture, int channel, int position); /*verilator no_inline_task*/
  core_inject(node, capture, channel, position);
  lbist_core_inject(node, capture, channel, position);
endtask

task automatic lbist_ack_mode(int node, int mode); /*verilator no_inline_task*/
  case (node)
    0: g_core[0].u_core.set_ack_mode(mode);
    1: g_core[1].u_core.set_ack_mode(mode);
    2: g_core[2].u_core.set_ack_mode(mode);
    3: g_core[3].u_core.set_ack_mode(mode);
    4: g_core[4].u_core.set_ack_mode(mode);
    5: g_core[5].u_core.set_ack_mode(mode);
    6: g_core[6].u_core.set_ack_mode(mode);
    default: g_core[7].u_core.set_ack_mode(mode);
  endcase
  lbist_core_mode(node, mode);
endtask

function automatic bit lbist_chain_bit(int node, int channel, int position); /*verilator no_inline_task*/
  case (node)
    0: return g_core[0].u_core.chain_bit(channel, position);
    1: return g_core[1].u_core.chain_bit(channel, position);
    2: return g_core[2].u_core.chain_bit(channel, position);
    3: return g_core[3].u_core.chain_bit(channel, position);
    4: return g_core[4].u_core.chain_bit(channel, position);
    5: return g_core[5].u_core.chain_bit(channel, position);
    6: return g_core[6].u_core.chain_bit(channel, position);
    default: return g_core[7].u_core.chain_bit(channel, position);
  endcase
endfunction

// The cores after a run hold what the model's cores hold, so every shift
// and capture reached them.
function automatic void lbist_check_chains(logic [NUM_NODES-1:0] cores); /*verilator no_inline_task*/
  int errors;
  for (int n = 0; n < NUM_NODES; n++) begin
    if (!cores[n]) continue;
    if (core_captures(n) != lbist_core_captures(n)) begin
      tb_error($sformatf(
               "core %0d captured %0d times, expected %0d", n, core_captures(n),
               lbist_core_captures(n)));
    end
    if (core_collision(n)) tb_error($sformatf("core %0d shifted in a capture cycle", n));
    errors = 0;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      for (int p = 0; p < lb_lengths[n][ch]; p++) begin
        if (lbist_chain_bit(n, ch, p) != lbist_core_bit(n, ch, p)) errors++;
      end
    end
    if (errors != 0) tb_error($sformatf("core %0d: %0d chain bits differ from the model", n, errors));
  end
endfunction

// TAP FOLLOWER
// Tracks the TAP state from the pins and notes the cycle in which a rising
// TCK edge into Update-DR is first sampled.
localparam int TAP_TLR = 0;
localparam int TAP_EXIT1_DR = 5;
localparam int TAP_UPDATE_DR = 8;

int lb_tap_state = TAP_TLR;
logic lb_tck_before = 1'b0;
longint lb_update_edge = -1;

function automatic int tap_next_state(int state, bit tms); /*verilator no_inline_task*/
  case (state)
    0: return tms ? 0 : 1;
    1: return tms ? 2 : 1;
    2: return tms ? 9 : 3;
    3: return tms ? 5 : 4;
    4: return tms ? 5 : 4;
    5: return tms ? 8 : 6;
    6: return tms ? 7 : 6;
    7: return tms ? 8 : 4;
    8: return tms ? 2 : 1;
    9: return tms ? 0 : 10;
    10: return tms ? 12 : 11;
    11: return tms ? 12 : 11;
    12: return tms ? 15 : 13;
    13: return tms ? 14 : 13;
    14: return tms ? 15 : 11;
    default: return tms ? 2 : 1;
  endcase
endfunction

always @(posedge clk) begin : lbist_tap_follower
  if (i_trst_n !== 1'b1 || i_rst_n !== 1'b1) begin
    lb_tap_state = TAP_TLR;
  end else if (i_tck === 1'b1 && lb_tck_before !== 1'b1) begin
    lb_tap_state = tap_next_state(lb_tap_state, i_tms);
    if (lb_tap_state == TAP_UPDATE_DR) lb_update_edge = bus_cycle;
  end
  lb_tck_before = i_tck;
end

// PORT TRACE
core_sample_t lb_trace[$];
logic lb_irq_trace[$];
longint lb_trace_first;
bit lb_tracing = 1'b0;

always @(posedge clk) begin : lbist_trace
  if (lb_tracing) begin
    if (lb_trace.size() == 0) lb_trace_first = bus_cycle;
    lb_trace.push_back({o_core_scan_en, o_core_shift_en, o_core_capture_req, o_core_scan_in});
    lb_irq_trace.push_back(o_irq);
  end
end

// RUN STATE
logic [NUM_NODES-1:0] lb_check_mask = '1;  // cores whose ports the trace check compares
bit lb_expect_accept = 1'b1;
int lb_wait_limit = 400_000;  // cycles to wait for a first shift
int lb_apb_probe = -1;
bit lb_irq_check = 1'b0;  // lbist_done alone is enabled, so o_irq marks the end  // LBIST_STATUS read in the cycle before (0) or of (1) the end, or none
bit lb_by_tap = 1'b1;  // the start comes from a TAP scan, so its Update-DR edge is known
longint lb_start_edge;
longint lb_update;  // the start's Update-DR, from the first shift
longint lb_measured;  // run time measured at the ports
lbist_state_t lb_state;  // status as last read
lbist_state_t lb_state_before;  // status captured by the start scan
logic [NUM_NODES-1:0][31:0] lb_signatures;

// Predicts the run that the next start will begin.
function automatic void lbist_predict(); /*verilator no_inline_task*/
  int warnings;
  warnings = lbist_run(int'(lb_setup.seed), lb_setup.length, lb_setup.patterns, lb_setup.window,
                       int'(lb_setup.cores));
  if (warnings != 0) tb_error($sformatf("logic BIST model: %0d warnings", warnings));
  $display("logic BIST run: seed %h L %0d N %0d window %0d cores %b, model T %0d loads %0d overrun %b",
           lb_setup.seed, lb_setup.length, lb_setup.patterns, lb_setup.window, lb_setup.cores,
           lbist_run_end(), lbist_run_loads(), 8'(lbist_run_overrun()));
endfunction

task automatic lbist_wait_first_shift(); /*verilator no_inline_task*/
  int waited;
  waited = 0;
  while (lbist_first_shift() < 0 && waited < lb_wait_limit) begin
    @(negedge clk);
    waited++;
  end
endtask

// First traced cycle in which a selected core shifts, or -1
function automatic longint lbist_first_shift(); /*verilator no_inline_task*/
  foreach (lb_trace[i]) begin
    if ((lb_trace[i].shift_en & lb_setup.cores) != '0) return lb_trace_first + i;
  end
  return -1;
endfunction

// Compares every traced cycle of the checked cores with the model, taking
// the Update-DR as two cycles before the first shift.
function automatic void lbist_check_trace(); /*verilator no_inline_task*/
  longint first;
  longint last;
  longint expected;
  longint cycle;
  core_sample_t sample;
  int errors;
  logic [2:0] got;
  logic [2:0] want;

  first = lbist_first_shift();
  if (first < 0) begin
    tb_error("no shift of the logic BIST run was seen");
    return;
  end
  lb_update = first - 2;
  if (lb_by_tap && (lb_update - lb_start_edge < LB_UPDATE_MIN ||
                    lb_update - lb_start_edge > 2 * tck_half + LB_UPDATE_MIN + 1)) begin
    tb_error($sformatf(
             "first shift in cycle %0d, %0d cycles after the Update-DR edge in %0d",
             first, first - lb_start_edge, lb_start_edge));
  end

  errors = 0;
  last = -1;
  foreach (lb_trace[i]) begin
    cycle  = lb_trace_first + i;
    sample = lb_trace[i];
    for (int n = 0; n < NUM_NODES; n++) begin
      if (!lb_check_mask[n]) continue;
      expected = lb_setup.cores[n] ? lbist_expect_port(n, cycle - lb_update) : 0;
      if (lb_setup.cores[n] && sample.shift_en[n] === 1'b1) last = cycle;
      got  = {sample.request[n], sample.shift_en[n], sample.scan_en[n]};
      want = expected[2:0];
      if (got !== want || (want[1] && sample.scan_in[n] !== expected[18:3])) begin
        errors++;
        if (errors <= LB_PRINTS) begin
          tb_error($sformatf(
                   "cycle %0d (Update-DR + %0d): core %0d request %b shift %b scan_en %b scan_in %h, expected %b %b %b %h",
                   cycle, cycle - lb_update, n, got[2], got[1], got[0], sample.scan_in[n],
                   want[2], want[1], want[0], expected[18:3]));
        end
      end
    end
  end
  lb_measured = last + 1 - lb_update;
  if (lb_irq_check) lbist_check_irq(lb_update + lbist_run_end());
  $display("first shift %0d, last shift %0d: T measured %0d, model %0d, formula %0d, %0d port errors",
           first, last, lb_measured, lbist_run_end(), lbist_run_formula(), errors);
  if (lbist_run_overrun() == 0 && (lb_measured != lbist_run_formula() ||
                                   lb_measured != lbist_run_end())) begin
    tb_error($sformatf(
             "run time %0d cycles, the formula gives %0d", lb_measured, lbist_run_formula()));
  end
endfunction

// lbist_done is set in the cycle the run ends, and the interrupt output
// rises with it.
function automatic void lbist_check_irq(longint end_cycle); /*verilator no_inline_task*/
  longint rise;
  rise = -1;
  foreach (lb_irq_trace[i]) begin
    if (rise < 0 && lb_irq_trace[i] === 1'b1) rise = lb_trace_first + i;
  end
  if (rise != end_cycle) begin
    tb_error($sformatf("o_irq rose in cycle %0d, the run ends in %0d", rise, end_cycle));
  end
endfunction

// No checked core moved in the trace, for a refused or ignored start.
function automatic void lbist_check_quiet(); /*verilator no_inline_task*/
  int errors;
  errors = 0;
  foreach (lb_trace[i]) begin
    for (int n = 0; n < NUM_NODES; n++) begin
      if (!lb_check_mask[n]) continue;
      if (lb_trace[i].scan_en[n] !== 1'b0 || lb_trace[i].shift_en[n] !== 1'b0 ||
          lb_trace[i].request[n] !== 1'b0) begin
        errors++;
        if (errors <= LB_PRINTS) begin
          tb_error($sformatf("cycle %0d: core %0d control output high after a refused start",
                             lb_trace_first + i, n));
        end
      end
    end
  end
endfunction

// SETUP ACCESS
// The scans and checks run in this one process, because the simulators
// inline tasks at each call.
typedef enum int {
  LB_OP_CONFIGURE,
  LB_OP_START,
  LB_OP_FINISH,
  LB_OP_STATUS,
  LB_OP_SIGNATURES,
  LB_OP_POKE
} lbist_op_t;

bit lb_pending = 1'b0;
lbist_op_t lb_op;

task automatic lbist_do_configure(); /*verilator no_inline_task*/
  int slots[$];
  slots = '{LBIST_CONFIG_SLOT, LBIST_STATUS_SLOT};
  net_open(slots);
  seg_write(LBIST_CONFIG_SLOT, lbist_config_value(lb_setup));
  slots = '{LBIST_STATUS_SLOT};
  net_open(slots);
endtask

task automatic lbist_do_start(); /*verilator no_inline_task*/
  logic [1023:0] captured;
  int slots[$];
  if (!net_sib_open[LBIST_STATUS_SLOT] || net_sib_open[LBIST_CONFIG_SLOT]) begin
    slots = '{LBIST_STATUS_SLOT};
    net_open(slots);
  end
  if (lb_expect_accept) lbist_predict();
  lb_trace.delete();
  lb_irq_trace.delete();
  lb_tracing = 1'b1;
  seg_rw(LBIST_STATUS_SLOT, 1024'(1) << LB_START, captured);
  lb_start_edge = lb_update_edge;
  lb_state_before = lbist_decode(captured);
  if (lb_expect_accept) net_lbist_busy = 1'b1;
endtask

// Reads the status, and the signatures when the run is over, in two scans
// that end with every SIB closed.
task automatic lbist_do_signatures(); /*verilator no_inline_task*/
  int slots[$];
  seg_array_t wvalues;
  seg_array_t rvalues;
  slot_flags_t closed;
  slots = '{LBIST_STATUS_SLOT, LBIST_SIG_SLOT};
  net_open(slots);
  wvalues = net_shift_back_values();
  foreach (closed[s]) closed[s] = 1'b0;
  net_scan(wvalues, closed, rvalues);
  lb_state = lbist_decode(rvalues[LBIST_STATUS_SLOT]);
  for (int n = 0; n < NUM_NODES; n++) lb_signatures[n] = rvalues[LBIST_SIG_SLOT][32*n+:32];
endtask

// A start command that must be ignored, with the status it captured
task automatic lbist_do_poke(); /*verilator no_inline_task*/
  logic [1023:0] captured;
  seg_rw(LBIST_STATUS_SLOT, 1024'(1) << LB_START, captured);
  lb_state = lbist_decode(captured);
endtask

task automatic lbist_do_status(); /*verilator no_inline_task*/
  logic [1023:0] value;
  int slots[$];
  if (!net_sib_open[LBIST_STATUS_SLOT]) begin
    slots = '{LBIST_STATUS_SLOT};
    net_open(slots);
  end
  seg_read(LBIST_STATUS_SLOT, value);
  lb_state = lbist_decode(value);
endtask

// busy reads 1 in the last cycle of the run and 0 from the cycle it ends,
// when done is already 1.
task automatic lbist_probe_end(longint access); /*verilator no_inline_task*/
  logic [31:0] word;
  logic slverr;
  bit ended;
  ended = lb_apb_probe == 1;
  apb_transfer(1'b0, LB_STATUS_ADDR, '0, access, word, slverr);
  if (word[0] !== !ended || word[1] !== ended) begin
    tb_error($sformatf("LBIST_STATUS %h in cycle %0d, %0s the predicted end", word, access,
                       ended ? "the cycle of" : "the cycle before"));
  end
endtask

// Waits for the end of the run, then checks the ports, the status, the
// signatures and the cores against the model.
task automatic lbist_do_finish(); /*verilator no_inline_task*/
  longint first;
  longint stop;
  int waited;
  int expected_signature;
  waited = 0;
  first  = -1;
  while (first < 0 && waited < lb_wait_limit) begin
    @(negedge clk);
    waited++;
    first = lbist_first_shift();
  end
  if (first < 0) begin
    lb_tracing = 1'b0;
    tb_error($sformatf("no shift in %0d cycles after the start", waited));
    net_lbist_busy = 1'b0;
    return;
  end
  stop = first - 2 + lbist_run_end() + 8;
  if (lb_apb_probe >= 0) lbist_probe_end(first - 2 + lbist_run_end() - 1 + lb_apb_probe);
  wait_until_cycle(stop);
  lb_tracing = 1'b0;
  net_lbist_busy = 1'b0;
  lbist_check_trace();

  lbist_do_signatures();
  if (lb_state.busy !== 1'b0 || lb_state.done !== 1'b1 || lb_state.refused !== 1'b0 ||
      lb_state.overrun !== 8'(lbist_run_overrun()) || lb_state.loads != lbist_run_loads()) begin
    tb_error($sformatf(
             "status %s, expected done with overrun %b and %0d loads",
             lbist_state_text(lb_state), 8'(lbist_run_overrun()), lbist_run_loads()));
  end
  for (int n = 0; n < NUM_NODES; n++) begin
    expected_signature = lb_setup.cores[n] ? lbist_signature(n) : 0;
    if (lb_signatures[n] !== 32'(expected_signature)) begin
      tb_error($sformatf("core %0d signature %h, expected %h", n, lb_signatures[n],
                         32'(expected_signature)));
    end
  end
  lbist_check_chains(lb_setup.cores);
  if (lb_irq_check) lbist_irq_clear();
endtask

task automatic lbist_irq_clear(); /*verilator no_inline_task*/
  logic slverr;
  apb_write(LB_IRQ_STATUS_ADDR, 32'h1 << LB_IRQ_BIT, slverr);
endtask

initial begin : lbist_server
  forever begin
    wait (lb_pending);
    case (lb_op)
      LB_OP_CONFIGURE: lbist_do_configure();
      LB_OP_START: lbist_do_start();
      LB_OP_FINISH: lbist_do_finish();
      LB_OP_STATUS: lbist_do_status();
      LB_OP_POKE: lbist_do_poke();
      default: lbist_do_signatures();
    endcase
    lb_pending = 1'b0;
  end
end

task automatic lbist_call(lbist_op_t op); /*verilator no_inline_task*/
  lb_op = op;
  lb_pending = 1'b1;
  wait (!lb_pending);
endtask

task automatic lbist_configure(); /*verilator no_inline_task*/
  lbist_call(LB_OP_CONFIGURE);
endtask

task automatic lbist_start(bit accept = 1'b1); /*verilator no_inline_task*/
  lb_expect_accept = accept;
  lbist_call(LB_OP_START);
endtask

task automatic lbist_finish(); /*verilator no_inline_task*/
  lbist_call(LB_OP_FINISH);
endtask

// A whole run on the configured unit
task automatic lbist_run_checked(); /*verilator no_inline_task*/
  lbist_start(1'b1);
  lbist_finish();
endtask

task automatic lbist_read_status(); /*verilator no_inline_task*/
  lbist_call(LB_OP_STATUS);
endtask

task automatic lbist_read_signatures(); /*verilator no_inline_task*/
  lbist_call(LB_OP_SIGNATURES);
endtask

// A refused start: no core moves and only refused changes.
task automatic lbist_start_refused(string reason); /*verilator no_inline_task*/
  lbist_state_t previous;
  lbist_start(1'b0);
  wait_cycles(40);
  lb_tracing = 1'b0;
  lbist_check_quiet();
  previous = lb_state_before;
  lbist_read_status();
  if (lb_state.refused !== 1'b1 || lb_state.busy !== 1'b0 || lb_state.done !== previous.done ||
      lb_state.overrun !== previous.overrun || lb_state.loads != previous.loads) begin
    tb_error($sformatf("start with %s: status %s, before it %s", reason,
                       lbist_state_text(lb_state), lbist_state_text(previous)));
  end
endtask

// APB
task automatic lbist_irq_enable(bit enable); /*verilator no_inline_task*/
  logic slverr;
  lbist_irq_clear();
  apb_write(LB_IRQ_ENABLE_ADDR, 32'(enable) << LB_IRQ_BIT, slverr);
  lb_irq_check = enable;
endtask

task automatic lbist_apb_status(output lbist_state_t state); /*verilator no_inline_task*/
  logic [31:0] word;
  logic slverr;
  apb_read(LB_STATUS_ADDR, word, slverr);
  if (slverr !== 1'b0) tb_error($sformatf("LBIST_STATUS read: pslverr %b", slverr));
  if (word[31:16] !== '0 || word[7:3] !== '0) tb_error($sformatf("LBIST_STATUS %h: reserved bits set", word));
  state.busy = word[0];
  state.done = word[1];
  state.refused = word[2];
  state.overrun = word[15:8];
  state.loads = 0;
endtask
